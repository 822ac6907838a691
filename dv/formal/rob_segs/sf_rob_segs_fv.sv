// =============================================================================
// sf_rob_segs_fv.sv : segment pool and list bounds harness
// =============================================================================

module sf_rob_segs_fv
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic          [      WIDTH-1:0]           ds_valid,
    input tid_t          [      WIDTH-1:0]           ds_tid,
    input logic          [NUM_THREADS-1:0]           kill_valid,
    input seq_t          [NUM_THREADS-1:0]           kill_seq,
    input seg_t          [NUM_THREADS-1:0]           kill_seg,
    input logic          [NUM_THREADS-1:0][ OFF_W:0] kill_off,
    input logic          [NUM_THREADS-1:0][SLOT_W:0] rt_take,
    input seg_t          [NUM_THREADS-1:0]           walk_seg,
    input seg_t          [            1:0]           wk_free_seg,
    input tid_t                                      wk_free_tid,
    input thread_state_e [NUM_THREADS-1:0]           state,
    input logic          [NUM_THREADS-1:0]           init
);

  localparam int FREE_SRCS = 2 * NUM_THREADS + 2;

  typedef logic [OFF_W:0] offs_t;
  typedef logic [SLOT_W:0] count_t;
  typedef logic [$clog2(ROB_SEGS * SEG_ENTRIES + 1)-1:0] entries_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  seg_t                               seg_next     [ROB_SEGS];
  seg_t                               seg_prev     [ROB_SEGS];
  tid_t                               seg_owner    [ROB_SEGS];
  logic    [NUM_THREADS-1:0]          has_seg;
  seg_t    [NUM_THREADS-1:0]          head_seg;
  seg_t    [NUM_THREADS-1:0]          head_next;
  logic    [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols;
  offs_t   [NUM_THREADS-1:0]          head_off;
  seg_t    [NUM_THREADS-1:0]          tail_seg;
  offs_t   [NUM_THREADS-1:0]          tail_off;
  seg_t    [NUM_THREADS-1:0]          candidates;
  seq_t    [NUM_THREADS-1:0]          tail_seq;
  logic    [NUM_THREADS-1:0]          has_seg_d;
  seg_t    [NUM_THREADS-1:0]          tail_seg_d;
  offs_t   [NUM_THREADS-1:0]          tail_off_d;
  seq_t    [NUM_THREADS-1:0]          tail_seq_d;
  logic    [NUM_THREADS-1:0]          region_valid;
  seg_t    [NUM_THREADS-1:0]          region_seg;
  offs_t   [NUM_THREADS-1:0]          region_off;
  seg_t    [NUM_THREADS-1:0]          old_tail_seg;
  offs_t   [NUM_THREADS-1:0]          old_tail_off;
  cnt_t    [NUM_THREADS-1:0]          seg_occ;
  cnt_t                               seg_free;

  // No walker in this harness: kills start at the head and nothing is handed
  // back by a walk.
  sf_rob_segs u_segs (
      .clk          (clk),
      .rst_n        (rst_n),
      .ds_valid     (ds_valid),
      .ds_tid       (ds_tid),
      .kill_valid   (kill_valid),
      .kill_seq     (kill_seq),
      .kill_branch  ('0),
      .kill_seg     (kill_seg),
      .kill_off     (kill_off),
      .rt_take      (rt_take),
      .walk_pend    ('0),
      .walk_seg     (walk_seg),
      .wk_free_valid('0),
      .wk_free_seg  (wk_free_seg),
      .wk_free_tid  (wk_free_tid),
      .state        (state),
      .init         (init),
      .seg_next     (seg_next),
      .seg_prev     (seg_prev),
      .seg_owner    (seg_owner),
      .has_seg      (has_seg),
      .head_seg     (head_seg),
      .head_next    (head_next),
      .head_off     (head_off),
      .head_cols    (head_cols),
      .tail_seg     (tail_seg),
      .tail_off     (tail_off),
      .candidates   (candidates),
      .tail_seq     (tail_seq),
      .has_seg_d    (has_seg_d),
      .tail_seg_d   (tail_seg_d),
      .tail_off_d   (tail_off_d),
      .tail_seq_d   (tail_seq_d),
      .region_valid (region_valid),
      .region_seg   (region_seg),
      .region_off   (region_off),
      .old_tail_seg (old_tail_seg),
      .old_tail_off (old_tail_off),
      .seg_occ      (seg_occ),
      .seg_free     (seg_free)
  );

  // ---------------------------------------------------------------------------
  // Entries of each thread between head and tail
  // ---------------------------------------------------------------------------
  entries_t [NUM_THREADS-1:0] held_entries_q;
  count_t   [NUM_THREADS-1:0] run;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      run[t] = '0;
      for (int i = 0; i < WIDTH; i++) begin
        if (ds_valid[i] && ds_tid[i] == tid_t'(t)) run[t] = run[t] + 1'b1;
      end
    end
  end

  // A kill from the head removes every entry, the slots of that cycle too.
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!rst_n || kill_valid[t]) held_entries_q[t] <= '0;
      else held_entries_q[t] <= held_entries_q[t] + entries_t'(run[t]) - entries_t'(rt_take[t]);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment inside sf_rob
  // ---------------------------------------------------------------------------
  // Dispatch takes no more new segments than the pool holds, because the
  // dispatch side counts seg_free. Retire fills at most WIDTH lanes, takes
  // only entries that were written, and stops short of a kill. Every kill
  // starts at the head, as a flush or an exception does, because a branch
  // kill needs the walker.
  logic [SLOT_W+TID_W:0] lanes;

  always_comb begin
    lanes = '0;
    for (int t = 0; t < NUM_THREADS; t++) lanes = lanes + (SLOT_W + TID_W + 1)'(rt_take[t]);
  end

  always_comb begin
    if (!first_q) begin
      assume (cnt_t'(u_segs.pops) <= seg_free);
      assume (lanes <= (SLOT_W + TID_W + 1)'(WIDTH));
      for (int t = 0; t < NUM_THREADS; t++) begin
        assume (entries_t'(rt_take[t]) <= held_entries_q[t]);
        if (kill_valid[t]) assume (rt_take[t] == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of the segments held by threads
  // ---------------------------------------------------------------------------
  // A segment is held from the cycle it is handed out until the cycle it is
  // given back. Its push into the pool follows one cycle later.
  logic [ROB_SEGS-1:0] held_q;
  logic [ROB_SEGS-1:0] held_d;

  always_comb begin
    held_d = held_q;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (u_segs.crossing[t]) held_d[u_segs.new_seg[t]] = 1'b1;
    end
    for (int f = 0; f < 2 * NUM_THREADS; f++) begin
      if (u_segs.own_free_valid[f]) held_d[u_segs.own_free_seg[f]] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) held_q <= '0;
    else held_q <= held_d;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic granted_free;
  logic granted_once;
  logic freed_held;
  logic pool_clear;
  logic pool_once;
  logic total;
  logic lists_owned;
  logic offsets;

  typedef logic [SEG_W+1:0] segs_t;

  function automatic seg_t pool_slot(seg_t base, segs_t step);
    segs_t sum;
    sum = segs_t'(base) + step;
    if (sum >= segs_t'(ROB_SEGS)) sum = sum - segs_t'(ROB_SEGS);
    return seg_t'(sum);
  endfunction

  always_comb begin
    segs_t occupied;
    segs_t counted;
    granted_free = 1'b1;
    granted_once = 1'b1;
    freed_held   = 1'b1;
    pool_clear   = 1'b1;
    pool_once    = 1'b1;
    lists_owned  = 1'b1;
    offsets      = 1'b1;

    // Grants: a free segment, never one segment to two threads
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (u_segs.crossing[t]) begin
        if (held_q[u_segs.new_seg[t]]) granted_free = 1'b0;
        for (int o = 0; o < t; o++) begin
          if (u_segs.crossing[o] && u_segs.new_seg[o] == u_segs.new_seg[t]) granted_once = 1'b0;
        end
      end
    end

    // Frees: a segment held by the thread that gives it back, once
    for (int f = 0; f < 2 * NUM_THREADS; f++) begin
      if (u_segs.own_free_valid[f]) begin
        if (!held_q[u_segs.own_free_seg[f]]) freed_held = 1'b0;
        if (seg_owner[u_segs.own_free_seg[f]] != u_segs.own_free_tid[f]) freed_held = 1'b0;
        for (int o = 0; o < f; o++) begin
          if (u_segs.own_free_valid[o] && u_segs.own_free_seg[o] == u_segs.own_free_seg[f]) begin
            freed_held = 1'b0;
          end
        end
      end
    end

    // Pool: no held segment, none twice
    for (int i = 0; i < ROB_SEGS; i++) begin
      if (segs_t'(i) < segs_t'(seg_free)) begin
        if (held_q[u_segs.pool_q[pool_slot(u_segs.pool_rd_q, segs_t'(i))]]) pool_clear = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (u_segs.pool_q[pool_slot(u_segs.pool_rd_q, segs_t'(j))] ==
              u_segs.pool_q[pool_slot(u_segs.pool_rd_q, segs_t'(i))]) begin
            pool_once = 1'b0;
          end
        end
      end
    end

    // Every segment is held, on its way back or in the pool
    occupied = segs_t'(seg_free);
    for (int f = 0; f < FREE_SRCS; f++) occupied = occupied + segs_t'(u_segs.free_valid_q[f]);
    for (int s = 0; s < ROB_SEGS; s++) occupied = occupied + segs_t'(held_q[s]);
    counted = segs_t'(seg_free);
    for (int t = 0; t < NUM_THREADS; t++) counted = counted + segs_t'(seg_occ[t]);
    total = (seg_free <= cnt_t'(ROB_SEGS)) && (occupied == segs_t'(ROB_SEGS)) &&
            (counted == segs_t'(ROB_SEGS));

    // Head and tail of a list: held segments of the thread, offsets in range
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (has_seg[t]) begin
        if (!held_q[head_seg[t]] || seg_owner[head_seg[t]] != tid_t'(t)) lists_owned = 1'b0;
        if (!held_q[tail_seg[t]] || seg_owner[tail_seg[t]] != tid_t'(t)) lists_owned = 1'b0;
        if (head_off[t] > offs_t'(SEG_ENTRIES)) offsets = 1'b0;
        if (u_segs.tail_off_q[t] > offs_t'(SEG_ENTRIES)) offsets = 1'b0;
        if (head_seg[t] == tail_seg[t] && head_off[t] > u_segs.tail_off_q[t]) offsets = 1'b0;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      assert (granted_free);
      assert (granted_once);
      assert (freed_held);
      assert (pool_clear);
      assert (pool_once);
      assert (total);
      assert (lists_owned);
      assert (offsets);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // The pool runs dry, a thread gives back its last segment and takes a new
  // one, and a kill lands on a thread that spans two segments.
  logic [NUM_THREADS-1:0] gave_back_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!rst_n) gave_back_q[t] <= 1'b0;
      else if (u_segs.own_free_valid[NUM_THREADS+t]) gave_back_q[t] <= 1'b1;
    end
  end

  always_comb begin
    if (!first_q && rst_n) begin
      cover (seg_free == '0);
      cover (gave_back_q[0] && u_segs.crossing[0] && !has_seg[0]);
      cover (kill_valid[1] && has_seg[1] && head_seg[1] != tail_seg[1]);
    end
  end

endmodule
