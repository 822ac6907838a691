// =============================================================================
// sf_thread_sel_chk.sv : thread select group and allowance invariants
// =============================================================================

module sf_thread_sel_chk
  import sf_build_pkg::*, sf_pkg::*, sf_thread_sel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---------------------------------------------------------------------------
    // Group in RN1, picked in the cycle before
    // ---------------------------------------------------------------------------
    input logic    [WIDTH-1:0] g_valid,
    input tid_t    [WIDTH-1:0] g_tid,
    input seq_t    [WIDTH-1:0] g_seq,
    input op_dec_t [WIDTH-1:0] g_dec,
    input logic    [WIDTH-1:0] g_ckpt,
    input queue_t  [WIDTH-1:0] g_queue,
    input port_t   [WIDTH-1:0] g_port,

    // ---------------------------------------------------------------------------
    // Pick cycle: ranks and thread state
    // ---------------------------------------------------------------------------
    input logic [NUM_THREADS-1:0]                          rank0,
    input logic [NUM_THREADS-1:0]                          ranked,
    input logic [NUM_THREADS-1:0]                          active,
    input logic [NUM_THREADS-1:0]                          hold,
    input logic [NUM_THREADS-1:0]                          kill_valid,
    input logic [NUM_THREADS-1:0]                          idle,
    input logic [NUM_THREADS-1:0]                          in_ready,
    input logic [NUM_THREADS-1:0][$clog2(STG_DEPTH+1)-1:0] staged,
    input logic [  NUM_PORTS-1:0]                          fence,
    input logic [            5:0]                          starve_bound,

    // ---------------------------------------------------------------------------
    // Oldest ops of each thread
    // ---------------------------------------------------------------------------
    input logic    [NUM_THREADS-1:0][WIDTH-1:0] win_valid,
    input op_dec_t [NUM_THREADS-1:0][WIDTH-1:0] win_dec,
    input uop_t    [NUM_THREADS-1:0][WIDTH-1:0] win_uop,

    // ---------------------------------------------------------------------------
    // Pick cycle: allowances, each thread's oldest op short of the room that
    // thread select saw, and fits left over from a partial pick
    // ---------------------------------------------------------------------------
    input cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] allow,
    input cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] reach,
    input cnt_t [    NUM_RES-1:0]              pool,
    input logic [NUM_THREADS-1:0]              room_short,
    input logic [NUM_THREADS-1:0]              fit_open,
    input logic [NUM_THREADS-1:0]              fit_rest
);

  // ===========================================================================
  // Pick cycle state, one cycle old
  // ===========================================================================
  // The group reaches RN1 one cycle after its pick, so everything it is
  // checked against is delayed by one cycle here.
  logic [NUM_THREADS-1:0]              active_q;
  logic [NUM_THREADS-1:0]              hold_q;
  logic [NUM_THREADS-1:0]              kill_q;
  logic [NUM_THREADS-1:0]              idle_q;
  logic [  NUM_PORTS-1:0]              fence_q;
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] allow_q;
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] allow_qq;
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] allow_qqq;
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] reach_q;
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] reach_qq;
  cnt_t [    NUM_RES-1:0]              pool_q;
  logic [NUM_THREADS-1:0]              ready_q;
  logic [NUM_THREADS-1:0]              rest_q;

  always_ff @(posedge clk) begin
    active_q  <= active;
    hold_q    <= hold;
    kill_q    <= kill_valid;
    idle_q    <= idle;
    fence_q   <= fence;
    allow_q   <= allow;
    allow_qq  <= allow_q;
    allow_qqq <= allow_qq;
    reach_q   <= reach;
    reach_qq  <= reach_q;
    pool_q    <= pool;
    rest_q    <= fit_rest;
  end

  typedef logic [NUM_RES-1:0] takes_t;

  takes_t [      WIDTH-1:0]              takes;
  num_t   [NUM_THREADS-1:0][NUM_RES-1:0] own;
  num_t   [    NUM_RES-1:0]              total;
  num_t                                  ckpts;
  num_t                                  lanes;
  num_t                                  switches;
  logic   [      WIDTH-1:0]              steer_ok;

  always_comb begin
    own      = '0;
    total    = '0;
    ckpts    = '0;
    lanes    = '0;
    switches = '0;
    for (int i = 0; i < WIDTH; i++) begin
      takes[i] = op_takes(g_dec[i], g_ckpt[i], g_queue[i]);
      if (g_valid[i]) begin
        for (int r = 0; r < NUM_RES; r++) begin
          own[g_tid[i]][r] = own[g_tid[i]][r] + num_t'(takes[i][r]);
          total[r]         = total[r] + num_t'(takes[i][r]);
        end
        ckpts = ckpts + num_t'(g_ckpt[i]);
        lanes = lanes + (g_dec[i].zero ? num_t'(0) : num_t'(1));
        if (i > 0 && g_tid[i] != g_tid[i-1]) switches = switches + 1'b1;
      end
    end
  end

  // queue matches the port, and no fenced port while its sibling is open
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      steer_ok[i] = 1'b1;
      if (g_valid[i] && !g_dec[i].zero) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (g_port[i] == port_t'(p)) begin
            if (PORT_QUEUE[p] != int'(g_queue[i])) steer_ok[i] = 1'b0;
            if (PORT_SIBLING[p] >= 0 && fence_q[p] && !fence_q[(PORT_SIBLING[p] >= 0) ? PORT_SIBLING[p] : p]) begin
              steer_ok[i] = 1'b0;
            end
          end
        end
        if (int'(g_port[i]) >= NUM_PORTS) steer_ok[i] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Ranks and order
  // ===========================================================================
  a_rank_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rank0) && ((rank0 & ~ranked) == '0));

  a_at_most_ranks :
  assert property (@(posedge clk) disable iff (!rst_n) switches < num_t'(RANKS));

  // every thread fills one run of slots
  for (genvar i = 2; i < WIDTH; i++) begin : g_run
    for (genvar k = 0; k + 1 < i; k++) begin : g_earlier
      a_one_run :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(g_valid[i] && g_tid[i] != g_tid[i-1] && g_tid[k] == g_tid[i]));
    end
  end

  for (genvar i = 1; i < WIDTH; i++) begin : g_order
    a_prefix :
    assert property (@(posedge clk) disable iff (!rst_n) !g_valid[i] || g_valid[i-1]);

    a_program_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(g_valid[i] && g_tid[i] == g_tid[i-1]) || (g_seq[i] == g_seq[i-1] + 1'b1));
  end

  // ===========================================================================
  // Group rules
  // ===========================================================================
  for (genvar i = 0; i < WIDTH; i++) begin : g_slot
    a_no_held_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
      !g_valid[i] || (active_q[g_tid[i]] && !hold_q[g_tid[i]] && !kill_q[g_tid[i]]));

    a_serial_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(g_valid[i] && g_dec[i].serial) ||
      (i == 0 && g_valid[WIDTH-1:1] == '0 && idle_q[g_tid[i]]));

    a_ckpt_branch :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(g_valid[i] && g_ckpt[i]) || g_dec[i].cbr);

    a_steering :
    assert property (@(posedge clk) disable iff (!rst_n) steer_ok[i]);
  end

  // registered window against the staging buffer
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_window
    for (genvar k = 0; k < WIDTH; k++) begin : g_op
      a_window_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
        win_valid[t][k] == (k < int'(staged[t])));

      a_window_decode :
      assert property (@(posedge clk) disable iff (!rst_n)
        !win_valid[t][k] || win_dec[t][k] == op_decode(
          win_uop[t][k]
      ));
    end
  end

  a_ckpt_per_group :
  assert property (@(posedge clk) disable iff (!rst_n) ckpts <= num_t'(CKPT_GROUP));

  a_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) lanes <= num_t'(WIDTH));

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_ins
    a_inserts :
    assert property (@(posedge clk) disable iff (!rst_n) total[RES_Q0+q] <= num_t'(INS_MAX));
  end

  // ===========================================================================
  // No pick beyond the allowance or the pool
  // ===========================================================================
  // A fit is formed in the cycle before its pick from the allowance of the
  // cycle before that, which covers the groups up to the fifth before the
  // pick. A thread's take must fit that allowance less its own takes in the
  // four groups since. The rest of a fit taken in part is picked a cycle
  // later with no new allowance, so it must fit what the first part left.
  // The allowance of the cycle before the pick is never compared, because
  // the ROB allowance of a thread reads zero for one cycle after its kill.
  //
  // The reach of the cycle before the pick covers the groups up to the
  // fourth before it, and a take must fit it less every thread's takes in
  // the three groups since. The pool of the pick cycle less the takes of the
  // two groups ahead must hold the whole group.
  typedef logic signed [CNT_W+2:0] left_t;

  num_t  [NUM_THREADS-1:0][NUM_RES-1:0] own_1_q;
  num_t  [NUM_THREADS-1:0][NUM_RES-1:0] own_2_q;
  num_t  [NUM_THREADS-1:0][NUM_RES-1:0] own_3_q;
  num_t  [NUM_THREADS-1:0][NUM_RES-1:0] own_4_q;
  num_t  [    NUM_RES-1:0]              total_1_q;
  num_t  [    NUM_RES-1:0]              total_2_q;
  num_t  [    NUM_RES-1:0]              total_3_q;
  left_t [NUM_THREADS-1:0][NUM_RES-1:0] room;
  left_t [NUM_THREADS-1:0][NUM_RES-1:0] left_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        if (rest_q[t]) begin
          room[t][r] = left_q[t][r];
        end else begin
          room[t][r] = left_t'(allow_qqq[t][r]) - left_t'(own_1_q[t][r]) - left_t'(own_2_q[t][r]) -
                       left_t'(own_3_q[t][r]) - left_t'(own_4_q[t][r]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_1_q   <= '0;
      own_2_q   <= '0;
      own_3_q   <= '0;
      own_4_q   <= '0;
      total_1_q <= '0;
      total_2_q <= '0;
      total_3_q <= '0;
      left_q    <= '0;
    end else begin
      own_1_q   <= own;
      own_2_q   <= own_1_q;
      own_3_q   <= own_2_q;
      own_4_q   <= own_3_q;
      total_1_q <= total;
      total_2_q <= total_1_q;
      total_3_q <= total_2_q;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int r = 0; r < NUM_RES; r++) left_q[t][r] <= room[t][r] - left_t'(own[t][r]);
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar r = 0; r < NUM_RES; r++) begin : g_res
      a_within_allowance :
      assert property (@(posedge clk) disable iff (!rst_n)
        own[t][r] == '0 || left_t'(own[t][r]) <= room[t][r]);
    end

    for (genvar r = 1; r < NUM_RES; r++) begin : g_reach
      a_within_reach :
      assert property (@(posedge clk) disable iff (!rst_n)
        own[t][r] == '0 ||
        (int'(own[t][r]) + int'(total_1_q[r]) + int'(total_2_q[r]) + int'(total_3_q[r]) <=
         int'(reach_qq[t][r])));
    end

    a_in_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      !in_ready[t] || (active[t] && !kill_valid[t] && staged[t] <= ($clog2(
        STG_DEPTH + 1
    ))'(WIDTH)));
  end

  for (genvar r = 1; r < NUM_RES; r++) begin : g_pool
    a_within_pool :
    assert property (@(posedge clk) disable iff (!rst_n)
      total[r] == '0 ||
      (int'(total[r]) + int'(total_1_q[r]) + int'(total_2_q[r]) <= int'(pool_q[r])));
  end

  // ===========================================================================
  // Starvation bound
  // ===========================================================================
  // A thread is ready when it is active, not held or killed, and its oldest
  // op is not held by its own serialization and fits the room that thread
  // select derived from its allowance and the free pools. A pool held empty
  // outside the engine (credits not yet granted) is no wait of thread
  // select. A bound below the thread count is met as the thread count,
  // because every thread may fill a group in turn. Readiness is taken in the
  // pick cycle and service from the group in RN1.
  //
  // A pick cycle with no fit kept for the thread, after its own kill or hold
  // or after a change of state, limit, reserve or fence, neither counts nor
  // clears the wait, because no order can serve the thread in it. A closed
  // run after a hold followed by one after an apply lasts six cycles, past
  // a bound of 4 or 5.
  logic [NUM_THREADS-1:0]      ready;
  logic [NUM_THREADS-1:0]      served;
  logic [NUM_THREADS-1:0]      open_q;
  logic [NUM_THREADS-1:0][6:0] wait_q;
  logic [            6:0]      bound;

  assign bound = (int'(starve_bound) < NUM_THREADS) ? 7'(NUM_THREADS) : 7'(starve_bound);

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ready[t] = active[t] && !hold[t] && !kill_valid[t] && win_valid[t][0] && !room_short[t] &&
                 !(win_dec[t][0].serial && !idle[t]);
      served[t] = 1'b0;
      for (int i = 0; i < WIDTH; i++) begin
        if (g_valid[i] && g_tid[i] == tid_t'(t)) served[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
      open_q  <= '0;
      wait_q  <= '0;
    end else begin
      ready_q <= ready;
      open_q  <= fit_open;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!ready_q[t] || served[t]) wait_q[t] <= '0;
        else if (open_q[t] && wait_q[t] != '1) wait_q[t] <= wait_q[t] + 1'b1;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_starve
    a_starvation_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[t] <= bound);
  end

endmodule
