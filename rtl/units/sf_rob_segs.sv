// =============================================================================
// sf_rob_segs.sv : reorder buffer segment lists and segment pool
// =============================================================================

module sf_rob_segs
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int FREE_SRCS = 2 * NUM_THREADS + 2
) (
    input logic clk,
    input logic rst_n,

    // dispatch
    input  logic [WIDTH-1:0] ds_valid,
    input  tid_t [WIDTH-1:0] ds_tid,

    // kill, retire and walker
    input logic          [NUM_THREADS-1:0]           kill_valid,
    input seq_t          [NUM_THREADS-1:0]           kill_seq,
    input logic          [NUM_THREADS-1:0]           kill_branch,
    input seg_t          [NUM_THREADS-1:0]           kill_seg,
    input logic          [NUM_THREADS-1:0][ OFF_W:0] kill_off,
    input logic          [NUM_THREADS-1:0][SLOT_W:0] rt_take,
    input logic          [NUM_THREADS-1:0]           walk_pend,
    input seg_t          [NUM_THREADS-1:0]           walk_seg,
    input logic          [            1:0]           wk_free_valid,
    input seg_t          [            1:0]           wk_free_seg,
    input tid_t                                      wk_free_tid,
    input thread_state_e [NUM_THREADS-1:0]           state,
    input logic          [NUM_THREADS-1:0]           init,

    // segment lists
    output seg_t                            seg_next  [ROB_SEGS],
    output seg_t                            seg_prev  [ROB_SEGS],
    output tid_t                            seg_owner [ROB_SEGS],
    output logic [NUM_THREADS-1:0]          has_seg,
    output seg_t [NUM_THREADS-1:0]          head_seg,
    output seg_t [NUM_THREADS-1:0]          head_next,
    output logic [NUM_THREADS-1:0][OFF_W:0] head_off,
    output logic [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols,
    output seg_t [NUM_THREADS-1:0]          tail_seg,
    output logic [NUM_THREADS-1:0][OFF_W:0] tail_off,
    output seq_t [NUM_THREADS-1:0]          tail_seq,
    output seg_t [NUM_THREADS-1:0]          candidates,
    output logic [NUM_THREADS-1:0]          has_seg_d,
    output seg_t [NUM_THREADS-1:0]          tail_seg_d,
    output logic [NUM_THREADS-1:0][OFF_W:0] tail_off_d,
    output seq_t [NUM_THREADS-1:0]          tail_seq_d,

    // killed range handed to the walker in the kill cycle
    output logic [NUM_THREADS-1:0]          region_valid,
    output seg_t [NUM_THREADS-1:0]          region_seg,
    output logic [NUM_THREADS-1:0][OFF_W:0] region_off,
    output seg_t [NUM_THREADS-1:0]          old_tail_seg,
    output logic [NUM_THREADS-1:0][OFF_W:0] old_tail_off,

    // counts
    output cnt_t [NUM_THREADS-1:0] seg_occ,
    output cnt_t                   seg_free
);

  typedef logic [OFF_W:0] offs_t;
  typedef logic [OFF_W+1:0] span_t;

  localparam offs_t SEG_FULL = offs_t'(SEG_ENTRIES);

  function automatic seg_t pool_index(seg_t base, int unsigned step);
    int unsigned sum;
    sum = int'(base) + step;
    if (sum >= ROB_SEGS) sum = sum - ROB_SEGS;
    return seg_t'(sum);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  seg_t                                next_q         [ROB_SEGS];
  seg_t                                prev_q         [ROB_SEGS];
  tid_t                                owner_q        [ROB_SEGS];
  seg_t                                pool_q         [ROB_SEGS];
  seg_t                                pool_rd_q;
  cnt_t                                pool_cnt_q;
  logic  [  NUM_THREADS-1:0]           has_q;
  seg_t  [  NUM_THREADS-1:0]           head_seg_q;
  seg_t  [  NUM_THREADS-1:0]           head_next_q;
  offs_t [  NUM_THREADS-1:0]           head_off_q;
  seg_t  [  NUM_THREADS-1:0]           tail_seg_q;
  offs_t [  NUM_THREADS-1:0]           tail_off_q;
  seq_t  [  NUM_THREADS-1:0]           tail_seq_q;
  cnt_t  [  NUM_THREADS-1:0]           occ_q;
  logic  [    FREE_SRCS-1:0]           free_valid_q;
  seg_t  [    FREE_SRCS-1:0]           free_seg_q;
  tid_t  [    FREE_SRCS-1:0]           free_tid_q;

  seg_t                                next_d         [ROB_SEGS];
  seg_t                                prev_d         [ROB_SEGS];
  tid_t                                owner_d        [ROB_SEGS];
  seg_t                                pool_d         [ROB_SEGS];
  seg_t                                pool_rd_d;
  cnt_t                                pool_cnt_d;
  logic  [  NUM_THREADS-1:0]           has_d;
  seg_t  [  NUM_THREADS-1:0]           head_seg_d;
  seg_t  [  NUM_THREADS-1:0]           head_next_d;
  logic  [  NUM_THREADS-1:0]           head_step;
  offs_t [  NUM_THREADS-1:0]           head_off_d;
  seg_t  [  NUM_THREADS-1:0]           tail_seg_n;
  offs_t [  NUM_THREADS-1:0]           tail_off_n;
  seq_t  [  NUM_THREADS-1:0]           tail_seq_n;
  cnt_t  [  NUM_THREADS-1:0]           occ_d;
  logic  [    FREE_SRCS-1:0]           free_valid_d;
  seg_t  [    FREE_SRCS-1:0]           free_seg_d;
  tid_t  [    FREE_SRCS-1:0]           free_tid_d;
  logic  [2*NUM_THREADS-1:0]           own_free_valid;
  seg_t  [2*NUM_THREADS-1:0]           own_free_seg;
  tid_t  [2*NUM_THREADS-1:0]           own_free_tid;

  // ---------------------------------------------------------------------------
  // Runs per thread and new segments
  // ---------------------------------------------------------------------------
  logic  [  NUM_THREADS-1:0][SLOT_W:0] run;
  logic  [  NUM_THREADS-1:0]           crossing;
  seg_t  [  NUM_THREADS-1:0]           new_seg;
  seg_t  [  NUM_THREADS-1:0]           candidate;
  logic  [         SLOT_W:0]           pops;

  // Runs are counted from the lane compares side by side, which keeps the
  // dispatch pins off a chain through the lanes.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      run[t] = '0;
      for (int k = 0; k < WIDTH; k++) begin
        run[t] = run[t] + (SLOT_W + 1)'(ds_valid[k] && ds_tid[k] == tid_t'(t));
      end
    end
  end

  // Entries left in each thread's tail segment, none without a segment
  offs_t [NUM_THREADS-1:0] room;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      room[t] = has_q[t] ? SEG_FULL - tail_off_q[t] : '0;
    end
  end

  always_comb begin
    int unsigned rank;
    rank = 0;
    for (int j = 0; j < NUM_THREADS; j++) begin
      candidate[j] = pool_q[pool_index(pool_rd_q, j)];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      crossing[t] = span_t'(run[t]) > span_t'(room[t]);
      new_seg[t]  = candidate[rank];
      if (crossing[t]) rank = rank + 1;
    end
    pops = (SLOT_W + 1)'(rank);
  end

  // ---------------------------------------------------------------------------
  // Tails, kills, heads and frees
  // ---------------------------------------------------------------------------
  always_comb begin
    next_d         = next_q;
    prev_d         = prev_q;
    owner_d        = owner_q;
    has_d          = has_q;
    head_seg_d     = head_seg_q;
    head_off_d     = head_off_q;
    head_step      = '0;
    tail_seg_n     = tail_seg_q;
    tail_off_n     = tail_off_q;
    tail_seq_n     = tail_seq_q;
    own_free_valid = '0;
    own_free_seg   = '0;
    own_free_tid   = '0;
    region_valid   = '0;
    region_seg     = '0;
    region_off     = '0;
    old_tail_seg   = '0;
    old_tail_off   = '0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      seg_t  start_seg;
      offs_t start_off;
      logic  start_valid;
      seg_t  limit_seg;
      span_t head_spot;

      // Dispatch run
      if (crossing[t]) begin
        owner_d[new_seg[t]] = tid_t'(t);
        if (has_q[t]) begin
          next_d[tail_seg_q[t]] = new_seg[t];
          prev_d[new_seg[t]] = tail_seg_q[t];
          tail_off_n[t] = offs_t'(span_t'(tail_off_q[t]) + span_t'(run[t]) - span_t'(SEG_ENTRIES));
        end else begin
          head_seg_d[t] = new_seg[t];
          head_off_d[t] = '0;
          tail_off_n[t] = offs_t'(run[t]);
        end
        tail_seg_n[t] = new_seg[t];
        has_d[t]      = 1'b1;
      end else begin
        tail_off_n[t] = tail_off_q[t] + offs_t'(run[t]);
      end
      tail_seq_n[t] = init[t] ? '0 : tail_seq_q[t] + seq_t'(run[t]);

      // Tail back to the first killed entry
      start_valid = 1'b0;
      start_seg = '0;
      start_off = '0;
      if (kill_valid[t]) begin
        if (kill_branch[t]) begin
          start_valid = 1'b1;
          start_seg   = kill_seg[t];
          start_off   = kill_off[t];
        end else if (has_q[t]) begin
          start_valid = 1'b1;
          start_seg   = head_seg_q[t];
          start_off   = head_off_q[t];
        end else if (crossing[t]) begin
          start_valid = 1'b1;
          start_seg   = new_seg[t];
          start_off   = '0;
        end
        old_tail_seg[t] = tail_seg_n[t];
        old_tail_off[t] = tail_off_n[t];
        region_valid[t] = start_valid;
        region_seg[t]   = start_seg;
        region_off[t]   = start_off;
        tail_seq_n[t]   = kill_seq[t];
        if (start_valid) begin
          // Link the new tail to the pending walk so that one pass covers both
          if (walk_pend[t] && walk_seg[t] != tail_seg_n[t]) begin
            next_d[tail_seg_n[t]] = walk_seg[t];
          end
          tail_seg_n[t] = start_seg;
          tail_off_n[t] = start_off;
          has_d[t]      = 1'b1;
        end
      end

      // Retire frees every segment the head leaves, except the tail segment
      limit_seg = (kill_valid[t] && start_valid) ? start_seg : tail_seg_q[t];
      head_spot = span_t'(head_off_q[t]) + span_t'(rt_take[t]);
      if (has_q[t]) begin
        if (head_spot >= span_t'(SEG_ENTRIES) && head_seg_q[t] != limit_seg) begin
          head_step[t] = 1'b1;
          head_seg_d[t] = head_next_q[t];
          head_off_d[t] = offs_t'(head_spot - span_t'(SEG_ENTRIES));
          own_free_valid[t] = 1'b1;
          own_free_seg[t] = head_seg_q[t];
          own_free_tid[t] = tid_t'(t);
        end else begin
          head_off_d[t] = offs_t'(head_spot);
        end
      end

      // An empty thread gives back a full tail segment, or any once it stops
      if (has_q[t] && !kill_valid[t] && run[t] == '0 && !walk_pend[t] &&
          head_seg_q[t] == tail_seg_q[t] && head_off_q[t] == tail_off_q[t] &&
          (tail_off_q[t] == SEG_FULL || !(state[t] inside {TS_ACTIVE, TS_STOPPING}))) begin
        has_d[t] = 1'b0;
        own_free_valid[NUM_THREADS+t] = 1'b1;
        own_free_seg[NUM_THREADS+t] = tail_seg_q[t];
        own_free_tid[NUM_THREADS+t] = tid_t'(t);
      end
    end
  end

  // Successor of the head segment, kept in a register so that retire reads
  // its window without a list read. Only the thread's own tail links change
  // the links that this reads, and both reads below see them through next_d.
  // A thread that takes its first segment gets no valid successor, which
  // retire never reads before the tail moves on and links one through next_d.
  // The step picks between the two reads as an AND-OR, because a mux would
  // let synthesis share one read behind a muxed index, after the step.
  seg_t [NUM_THREADS-1:0] stay_next;
  seg_t [NUM_THREADS-1:0] step_next;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      stay_next[t]   = next_d[head_seg_q[t]];
      step_next[t]   = next_d[head_next_q[t]];
      head_next_d[t] = (step_next[t] & {SEG_W{head_step[t]}}) |
                       (stay_next[t] & {SEG_W{!head_step[t]}});
    end
  end

  // Columns of the retire window that lie in the head segment, kept decoded
  // so that retire's column reads select on a flop. Like the links they need
  // no reset, because retire reads them only for a thread that holds a
  // segment, and its first segment sets them.
  logic [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols_q;
  logic [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c < SEG_ENTRIES; c++) begin
        head_cols_d[t][c] = offs_t'(c) >= head_off_d[t];
      end
    end
  end

  // Walker frees
  assign free_valid_d = {wk_free_valid, own_free_valid};
  assign free_seg_d   = {wk_free_seg, own_free_seg};
  assign free_tid_d   = {{2{wk_free_tid}}, own_free_tid};

  // ---------------------------------------------------------------------------
  // Segment pool. Freed segments are pushed one cycle late, which keeps the
  // frees off the dispatch path.
  // ---------------------------------------------------------------------------
  always_comb begin
    int unsigned pushed;
    seg_t        write_base;
    pool_d     = pool_q;
    occ_d      = occ_q;
    pushed     = 0;
    write_base = pool_index(pool_rd_q, int'(pool_cnt_q));
    for (int f = 0; f < FREE_SRCS; f++) begin
      if (free_valid_q[f]) begin
        pool_d[pool_index(write_base, pushed)] = free_seg_q[f];
        occ_d[free_tid_q[f]] = occ_d[free_tid_q[f]] - 1'b1;
        pushed = pushed + 1;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (crossing[t]) occ_d[t] = occ_d[t] + 1'b1;
    end
    pool_rd_d  = pool_index(pool_rd_q, int'(pops));
    pool_cnt_d = pool_cnt_q - cnt_t'(pops) + cnt_t'(pushed);
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < ROB_SEGS; s++) begin
        pool_q[s]  <= seg_t'(s);
        owner_q[s] <= '0;
      end
      pool_rd_q    <= '0;
      pool_cnt_q   <= cnt_t'(ROB_SEGS);
      has_q        <= '0;
      head_seg_q   <= '0;
      head_off_q   <= '0;
      tail_seg_q   <= '0;
      tail_off_q   <= '0;
      tail_seq_q   <= '0;
      occ_q        <= '0;
      free_valid_q <= '0;
    end else begin
      pool_q       <= pool_d;
      owner_q      <= owner_d;
      pool_rd_q    <= pool_rd_d;
      pool_cnt_q   <= pool_cnt_d;
      has_q        <= has_d;
      head_seg_q   <= head_seg_d;
      head_off_q   <= head_off_d;
      tail_seg_q   <= tail_seg_n;
      tail_off_q   <= tail_off_n;
      tail_seq_q   <= tail_seq_n;
      occ_q        <= occ_d;
      free_valid_q <= free_valid_d;
    end
  end

  // Links are only read inside a list, so they need no reset.
  always_ff @(posedge clk) begin
    next_q      <= next_d;
    prev_q      <= prev_d;
    head_next_q <= head_next_d;
    head_cols_q <= head_cols_d;
    free_seg_q  <= free_seg_d;
    free_tid_q  <= free_tid_d;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign seg_next   = next_q;
  assign seg_prev   = prev_q;
  assign seg_owner  = owner_q;
  assign has_seg    = has_q;
  assign head_seg   = head_seg_q;
  assign head_next  = head_next_q;
  assign head_off   = head_off_q;
  assign head_cols  = head_cols_q;
  assign tail_seg   = tail_seg_q;
  assign tail_off   = tail_off_q;
  assign candidates = candidate;
  assign tail_seq   = tail_seq_q;
  assign has_seg_d  = has_d;
  assign tail_seg_d = tail_seg_n;
  assign tail_off_d = tail_off_n;
  assign tail_seq_d = tail_seq_n;
  assign seg_occ    = occ_q;
  assign seg_free   = pool_cnt_q;

endmodule
