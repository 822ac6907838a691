// =============================================================================
// sf_thr_if.sv : thread flush and release handshakes with recovery
// =============================================================================

interface sf_thr_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  // flush every op of the thread from its next unretired one
  logic [NUM_THREADS-1:0] flush_req;
  logic [NUM_THREADS-1:0] flush_report;
  logic [NUM_THREADS-1:0] flush_ack;

  // return the committed registers of the thread
  logic [NUM_THREADS-1:0] release_req;
  logic [NUM_THREADS-1:0] release_done;

  // no op of the thread in the reorder buffer or the walker
  logic [NUM_THREADS-1:0] idle;

  modport cfg (output flush_req, flush_report, release_req,
               input  flush_ack, release_done, idle);
  modport rob (input  flush_req, flush_report, release_req,
               output flush_ack, release_done, idle);

endinterface
