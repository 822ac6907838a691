// =============================================================================
// sf_drain_chk.sv : register counts of drained threads
// =============================================================================

module sf_drain_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int SETTLE = 12
) (
    input logic clk,
    input logic rst_n,

    // threads with nothing in the reorder buffer, the walker or retire
    input logic [NUM_THREADS-1:0] idle,

    // group in RN1
    input logic [WIDTH-1:0] ts_valid,
    input tid_t [WIDTH-1:0] ts_tid,

    // counts of the free lists and the occupancy registers
    input cnt_t [NUM_THREADS-1:0]              int_occ,
    input cnt_t [NUM_THREADS-1:0]              fp_occ,
    input cnt_t                                int_free,
    input cnt_t                                fp_free,
    input cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] occ_reg,

    // speculative alias tables and thread states
    input preg_t         map  [NUM_THREADS][MAP_ENTRIES],
    input thread_state_e [NUM_THREADS-1:0] state,
    input logic          [NUM_THREADS-1:0] init
);

  localparam int FP_BASE = MAP_ENTRIES / 2;
  localparam int QUIET_W = $clog2(SETTLE + 1);

  typedef logic [QUIET_W-1:0] quiet_t;

  // ---------------------------------------------------------------------------
  // Cycles each thread has been drained
  // ---------------------------------------------------------------------------
  // A thread counts as drained once it has been idle with no group in RN1,
  // outside RELEASING and its init cycle, for SETTLE cycles. That covers
  // RN2, DS, the late ROB write, the registered release lanes and the push.
  quiet_t [NUM_THREADS-1:0] quiet_q;
  logic   [NUM_THREADS-1:0] drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic picked;
        picked = 1'b0;
        for (int i = 0; i < WIDTH; i++) begin
          if (ts_valid[i] && ts_tid[i] == tid_t'(t)) picked = 1'b1;
        end
        if (!idle[t] || picked || init[t] || state[t] == TS_RELEASING) quiet_q[t] <= '0;
        else if (quiet_q[t] != quiet_t'(SETTLE)) quiet_q[t] <= quiet_q[t] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) drained[t] = quiet_q[t] == quiet_t'(SETTLE);
  end

  // ---------------------------------------------------------------------------
  // Occupancy of a drained thread
  // ---------------------------------------------------------------------------
  logic occ_ok;
  int   bad_tid;

  always_comb begin
    occ_ok  = 1'b1;
    bad_tid = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (drained[t] && (int_occ[t] != '0 || fp_occ[t] != '0 ||
                         occ_reg[t][RES_IREG] != '0 || occ_reg[t][RES_FREG] != '0)) begin
        occ_ok  = 1'b0;
        bad_tid = t;
      end
    end
  end

  a_drained_occ :
  assert property (@(posedge clk) disable iff (!rst_n) occ_ok)
  else
    $error(
        "thread %0d drained with integer occupancy %0d (register %0d), FP %0d (register %0d)",
        bad_tid,
        int_occ[bad_tid],
        occ_reg[bad_tid][RES_IREG],
        fp_occ[bad_tid],
        occ_reg[bad_tid][RES_FREG]
    );

  // ---------------------------------------------------------------------------
  // Free counts with every thread drained
  // ---------------------------------------------------------------------------
  // The registers named by the tables of the online threads and the free
  // ones make up each file less p0. An offline thread's table is stale.
  logic all_drained;
  int   int_named;
  int   fp_named;

  always_comb begin
    logic [INT_PREGS-1:0] int_seen;
    logic [ FP_PREGS-1:0] fp_seen;
    int_seen    = '0;
    fp_seen     = '0;
    all_drained = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!drained[t]) all_drained = 1'b0;
      if (state[t] != TS_OFFLINE) begin
        for (int e = 1; e < FP_BASE; e++) int_seen[int'(map[t][e])] = 1'b1;
        for (int e = FP_BASE; e < MAP_ENTRIES; e++) fp_seen[int'(map[t][e])] = 1'b1;
      end
    end
    int_seen[0] = 1'b0;
    fp_seen[0]  = 1'b0;
    int_named   = $countones(int_seen);
    fp_named    = $countones(fp_seen);
  end

  a_drained_int_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   all_drained |-> int'(int_free) + int_named == INT_PREGS - 1)
  else $error("drained: integer free count %0d with %0d registers named", int_free, int_named);

  a_drained_fp_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   all_drained |-> int'(fp_free) + fp_named == FP_PREGS - 1)
  else $error("drained: FP free count %0d with %0d registers named", fp_free, fp_named);

endmodule
