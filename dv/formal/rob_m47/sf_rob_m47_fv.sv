// =============================================================================
// sf_rob_m47_fv.sv : sf_rob_segs against its mutant m47, same inputs
// =============================================================================

module sf_rob_m47_fv
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic          [      WIDTH-1:0]          ds_valid,
    input tid_t          [      WIDTH-1:0]          ds_tid,
    input logic          [NUM_THREADS-1:0]          kill_valid,
    input seq_t          [NUM_THREADS-1:0]          kill_seq,
    input logic          [NUM_THREADS-1:0]          kill_branch,
    input seg_t          [NUM_THREADS-1:0]          kill_seg,
    input logic          [NUM_THREADS-1:0][OFF_W:0] kill_off,
    input logic          [NUM_THREADS-1:0][SLOT_W:0] rt_take,
    input logic          [NUM_THREADS-1:0]          walk_pend,
    input seg_t          [NUM_THREADS-1:0]          walk_seg,
    input logic          [            1:0]          wk_free_valid,
    input seg_t          [            1:0]          wk_free_seg,
    input tid_t                                     wk_free_tid,
    input thread_state_e [NUM_THREADS-1:0]          state,
    input logic          [NUM_THREADS-1:0]          init
);

  localparam int COPIES = 2;

  typedef logic [OFF_W:0] offs_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Unit and mutant
  // ---------------------------------------------------------------------------
  seg_t                               seg_next     [COPIES][ROB_SEGS];
  seg_t                               seg_prev     [COPIES][ROB_SEGS];
  tid_t                               seg_owner    [COPIES][ROB_SEGS];
  logic    [NUM_THREADS-1:0]          has_seg      [COPIES];
  seg_t    [NUM_THREADS-1:0]          head_seg     [COPIES];
  seg_t    [NUM_THREADS-1:0]          head_next    [COPIES];
  logic    [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols [COPIES];
  offs_t   [NUM_THREADS-1:0]          head_off     [COPIES];
  seg_t    [NUM_THREADS-1:0]          tail_seg     [COPIES];
  offs_t   [NUM_THREADS-1:0]          tail_off     [COPIES];
  seg_t    [NUM_THREADS-1:0]          candidates   [COPIES];
  seq_t    [NUM_THREADS-1:0]          tail_seq     [COPIES];
  logic    [NUM_THREADS-1:0]          has_seg_d    [COPIES];
  seg_t    [NUM_THREADS-1:0]          tail_seg_d   [COPIES];
  offs_t   [NUM_THREADS-1:0]          tail_off_d   [COPIES];
  seq_t    [NUM_THREADS-1:0]          tail_seq_d   [COPIES];
  logic    [NUM_THREADS-1:0]          region_valid [COPIES];
  seg_t    [NUM_THREADS-1:0]          region_seg   [COPIES];
  offs_t   [NUM_THREADS-1:0]          region_off   [COPIES];
  seg_t    [NUM_THREADS-1:0]          old_tail_seg [COPIES];
  offs_t   [NUM_THREADS-1:0]          old_tail_off [COPIES];
  cnt_t    [NUM_THREADS-1:0]          seg_occ      [COPIES];
  cnt_t                               seg_free     [COPIES];

  sf_rob_segs u_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .ds_valid     (ds_valid),
      .ds_tid       (ds_tid),
      .kill_valid   (kill_valid),
      .kill_seq     (kill_seq),
      .kill_branch  (kill_branch),
      .kill_seg     (kill_seg),
      .kill_off     (kill_off),
      .rt_take      (rt_take),
      .walk_pend    (walk_pend),
      .walk_seg     (walk_seg),
      .wk_free_valid(wk_free_valid),
      .wk_free_seg  (wk_free_seg),
      .wk_free_tid  (wk_free_tid),
      .state        (state),
      .init         (init),
      .seg_next     (seg_next[0]),
      .seg_prev     (seg_prev[0]),
      .seg_owner    (seg_owner[0]),
      .has_seg      (has_seg[0]),
      .head_seg     (head_seg[0]),
      .head_next    (head_next[0]),
      .head_off     (head_off[0]),
      .head_cols    (head_cols[0]),
      .tail_seg     (tail_seg[0]),
      .tail_off     (tail_off[0]),
      .candidates   (candidates[0]),
      .tail_seq     (tail_seq[0]),
      .has_seg_d    (has_seg_d[0]),
      .tail_seg_d   (tail_seg_d[0]),
      .tail_off_d   (tail_off_d[0]),
      .tail_seq_d   (tail_seq_d[0]),
      .region_valid (region_valid[0]),
      .region_seg   (region_seg[0]),
      .region_off   (region_off[0]),
      .old_tail_seg (old_tail_seg[0]),
      .old_tail_off (old_tail_off[0]),
      .seg_occ      (seg_occ[0]),
      .seg_free     (seg_free[0])
  );

  sf_rob_segs_mutant u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .ds_valid     (ds_valid),
      .ds_tid       (ds_tid),
      .kill_valid   (kill_valid),
      .kill_seq     (kill_seq),
      .kill_branch  (kill_branch),
      .kill_seg     (kill_seg),
      .kill_off     (kill_off),
      .rt_take      (rt_take),
      .walk_pend    (walk_pend),
      .walk_seg     (walk_seg),
      .wk_free_valid(wk_free_valid),
      .wk_free_seg  (wk_free_seg),
      .wk_free_tid  (wk_free_tid),
      .state        (state),
      .init         (init),
      .seg_next     (seg_next[1]),
      .seg_prev     (seg_prev[1]),
      .seg_owner    (seg_owner[1]),
      .has_seg      (has_seg[1]),
      .head_seg     (head_seg[1]),
      .head_next    (head_next[1]),
      .head_off     (head_off[1]),
      .head_cols    (head_cols[1]),
      .tail_seg     (tail_seg[1]),
      .tail_off     (tail_off[1]),
      .candidates   (candidates[1]),
      .tail_seq     (tail_seq[1]),
      .has_seg_d    (has_seg_d[1]),
      .tail_seg_d   (tail_seg_d[1]),
      .tail_off_d   (tail_off_d[1]),
      .tail_seq_d   (tail_seq_d[1]),
      .region_valid (region_valid[1]),
      .region_seg   (region_seg[1]),
      .region_off   (region_off[1]),
      .old_tail_seg (old_tail_seg[1]),
      .old_tail_off (old_tail_off[1]),
      .seg_occ      (seg_occ[1]),
      .seg_free     (seg_free[1])
  );

  // ---------------------------------------------------------------------------
  // Environment of the lists inside sf_rob
  // ---------------------------------------------------------------------------
  // A branch kill follows the only resolution of a live branch, and that
  // resolution is what completes the branch. The branch has not retired, so
  // its thread still holds a segment in the kill cycle. The ROB unit test
  // checks this. No other input is constrained.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill_valid[t] && kill_branch[t]) assume (has_seg[0][t]);
    end
  end

  // ---------------------------------------------------------------------------
  // Every output equal in every cycle
  // ---------------------------------------------------------------------------
  // The head offset of a thread without a segment is left out. Within sf_rob
  // only retire reads it, and the retire task shows that retire and recovery
  // give the same outputs whatever its value.
  logic same;
  logic same_heads;

  assign same = (seg_next[0] == seg_next[1]) &&
                (seg_prev[0] == seg_prev[1]) &&
                (seg_owner[0] == seg_owner[1]) &&
                (has_seg[0] == has_seg[1]) &&
                (head_seg[0] == head_seg[1]) &&
                (head_next[0] == head_next[1]) &&
                (tail_seg[0] == tail_seg[1]) &&
                (tail_off[0] == tail_off[1]) &&
                (candidates[0] == candidates[1]) &&
                (tail_seq[0] == tail_seq[1]) &&
                (has_seg_d[0] == has_seg_d[1]) &&
                (tail_seg_d[0] == tail_seg_d[1]) &&
                (tail_off_d[0] == tail_off_d[1]) &&
                (tail_seq_d[0] == tail_seq_d[1]) &&
                (region_valid[0] == region_valid[1]) &&
                (region_seg[0] == region_seg[1]) &&
                (region_off[0] == region_off[1]) &&
                (old_tail_seg[0] == old_tail_seg[1]) &&
                (old_tail_off[0] == old_tail_off[1]) &&
                (seg_occ[0] == seg_occ[1]) &&
                (seg_free[0] == seg_free[1]);

  always_comb begin
    same_heads = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (has_seg[0][t] && head_off[0][t] != head_off[1][t]) same_heads = 1'b0;
      if (has_seg[0][t] && head_cols[0][t] != head_cols[1][t]) same_heads = 1'b0;
    end
  end

  always_comb begin
    if (!first_q) begin
      assert (same);
      assert (same_heads);
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // The two copies hold the same state except the head offset of a thread
  // without a segment. These are proven with the outputs, so the induction
  // stays sound. They name every register of the unit, so a register added
  // later fails the proof until it is listed here.
  logic same_state;
  logic same_offsets;

  assign same_state = (u_unit.next_q == u_mutant.next_q) &&
                      (u_unit.prev_q == u_mutant.prev_q) &&
                      (u_unit.owner_q == u_mutant.owner_q) &&
                      (u_unit.pool_q == u_mutant.pool_q) &&
                      (u_unit.pool_rd_q == u_mutant.pool_rd_q) &&
                      (u_unit.pool_cnt_q == u_mutant.pool_cnt_q) &&
                      (u_unit.has_q == u_mutant.has_q) &&
                      (u_unit.head_seg_q == u_mutant.head_seg_q) &&
                      (u_unit.head_next_q == u_mutant.head_next_q) &&
                      (u_unit.tail_seg_q == u_mutant.tail_seg_q) &&
                      (u_unit.tail_off_q == u_mutant.tail_off_q) &&
                      (u_unit.tail_seq_q == u_mutant.tail_seq_q) &&
                      (u_unit.occ_q == u_mutant.occ_q) &&
                      (u_unit.free_valid_q == u_mutant.free_valid_q) &&
                      (u_unit.free_seg_q == u_mutant.free_seg_q) &&
                      (u_unit.free_tid_q == u_mutant.free_tid_q);

  always_comb begin
    same_offsets = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (u_unit.has_q[t] && u_unit.head_off_q[t] != u_mutant.head_off_q[t]) begin
        same_offsets = 1'b0;
      end
      if (u_unit.has_q[t] && u_unit.head_cols_q[t] != u_mutant.head_cols_q[t]) begin
        same_offsets = 1'b0;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      assert (same_state);
      assert (same_offsets);
    end
  end

  // The links and the free sources have no reset, and the reset cycle writes
  // them from the state it starts in. Both copies power up in the same state,
  // because the fault is in the next-state logic only.
  always_comb begin
    if (first_q) begin
      assume (same_state);
      assume (u_unit.head_off_q == u_mutant.head_off_q);
      assume (u_unit.head_cols_q == u_mutant.head_cols_q);
    end
  end

endmodule
