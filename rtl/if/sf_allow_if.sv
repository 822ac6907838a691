// =============================================================================
// sf_allow_if.sv : registered allowances and counts for thread select
// =============================================================================

interface sf_allow_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  // per thread and resource, units of the resource under the limit
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] allow;
  // per thread and resource, unmet reserve plus the shared part (ROB in
  // segments)
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] reach;
  // ROB entries still free in each thread's tail segment
  logic [NUM_THREADS-1:0][OFF_W:0]     tail_room;
  // less occupied integer queue, for steering at TS
  logic                                int_b_first;
  // free units of each resource (ROB in segments) after the same groups
  cnt_t [NUM_RES-1:0]                  pool;

  modport src (output allow, reach, tail_room, int_b_first, pool);
  modport dst (input  allow, reach, tail_room, int_b_first, pool);

endinterface
