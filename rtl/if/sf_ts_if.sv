// =============================================================================
// sf_ts_if.sv : group picked by thread select, held in RN1
// =============================================================================

interface sf_ts_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  logic [WIDTH-1:0] valid;
  tid_t [WIDTH-1:0] tid;
  seq_t [WIDTH-1:0] seq;
  uop_t [WIDTH-1:0] uop;
  logic [WIDTH-1:0] ckpt;
  queue_t [WIDTH-1:0] queue;
  port_t  [WIDTH-1:0] port;

  modport src (output valid, tid, seq, uop, ckpt, queue, port);
  modport dst (input  valid, tid, seq, uop, ckpt, queue, port);

endinterface
