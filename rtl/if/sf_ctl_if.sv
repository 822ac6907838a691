// =============================================================================
// sf_ctl_if.sv : configuration state driven to the units
// =============================================================================

interface sf_ctl_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  thread_state_e [NUM_THREADS-1:0]              state;
  logic          [NUM_THREADS-1:0]              init;
  logic          [NUM_THREADS-1:0][3:0]         weight;
  logic          [5:0]                          starve_bound;
  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] limit;
  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] reserve;
  logic          [NUM_PORTS-1:0]                fence;
  logic          [7:0]                          replay_thresh;

  modport cfg  (output state, init, weight, starve_bound, limit, reserve, fence, replay_thresh);
  modport unit (input  state, init, weight, starve_bound, limit, reserve, fence, replay_thresh);

endinterface
