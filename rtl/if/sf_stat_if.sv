// =============================================================================
// sf_stat_if.sv : status and event counts into the configuration unit
// =============================================================================

interface sf_stat_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  // per cycle events
  logic   [NUM_THREADS-1:0][SLOT_W:0]    renamed;
  logic   [NUM_THREADS-1:0][SLOT_W:0]    retired;
  logic   [NUM_THREADS-1:0][REPLAY_W-1:0] replayed;
  stall_e [NUM_THREADS-1:0]              stall;
  logic   [NUM_THREADS-1:0]              ckpt_fallback;

  // occupancy per thread and resource
  cnt_t   [NUM_THREADS-1:0][NUM_RES-1:0] occ;

  // registers in each free list
  cnt_t                                  int_free;
  cnt_t                                  fp_free;

  // something issued to the port is still in flight or kept
  logic   [NUM_PORTS-1:0]                port_busy;

  modport ts     (output stall, ckpt_fallback, input retired);
  modport disp   (output renamed, occ, int_free, fp_free);
  modport rob    (output retired);
  modport replay (output replayed);
  modport iq     (output port_busy);
  modport cfg    (input  renamed, retired, replayed, stall, ckpt_fallback, occ, int_free, fp_free,
                  port_busy);

endinterface
