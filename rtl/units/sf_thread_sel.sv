// =============================================================================
// sf_thread_sel.sv : input staging and rename slot assignment
// =============================================================================

module sf_thread_sel
  import sf_build_pkg::*, sf_pkg::*, sf_thread_sel_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic           [NUM_THREADS-1:0][WIDTH-1:0] in_valid,
    input  uop_t           [NUM_THREADS-1:0][WIDTH-1:0] in_uop,
    output logic           [NUM_THREADS-1:0]            in_ready,
           sf_ts_if.src                                 ts,
           sf_allow_if.dst                              allow,
           sf_recov_if.ts                               recov,
           sf_kill_if.dst                               kill,
           sf_ctl_if.unit                               ctl,
           sf_stat_if.ts                                stat
);

  localparam int STAGED_W = $clog2(STG_DEPTH + 1);

  typedef logic [NUM_RES-1:0] takes_t;

  // ===========================================================================
  // Staging
  // ===========================================================================
  logic    [NUM_THREADS-1:0][   WIDTH-1:0] win_valid;
  uop_t    [NUM_THREADS-1:0][   WIDTH-1:0] win_uop;
  op_dec_t [NUM_THREADS-1:0][   WIDTH-1:0] win_dec;
  seq_t    [NUM_THREADS-1:0]               head_seq;
  logic    [NUM_THREADS-1:0][STAGED_W-1:0] staged;
  seq_t    [NUM_THREADS-1:0]               in_flight;
  logic    [NUM_THREADS-1:0]               idle;
  logic    [NUM_THREADS-1:0]               fb_open;
  num_t    [NUM_THREADS-1:0]               br_room;
  logic    [NUM_THREADS-1:0]               active;
  logic    [NUM_THREADS-1:0][   WIDTH-1:0] take_f;
  logic    [NUM_THREADS-1:0]               fb_set;
  seq_t    [NUM_THREADS-1:0]               fb_set_seq;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_stage
    assign active[t] = (ctl.state[t] == TS_ACTIVE);

    sf_thread_sel_stage #(
        .TID(t)
    ) u_stage (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid[t]),
        .in_uop    (in_uop[t]),
        .in_ready  (in_ready[t]),
        .active    (active[t]),
        .init      (ctl.init[t]),
        .kill_valid(kill.valid[t]),
        .kill_seq  (kill.seq[t]),
        .retired   (stat.retired[t]),
        .res_valid (recov.res_valid),
        .res_tid   (recov.res_tid),
        .res_seq   (recov.res_seq),
        .take      (take_f[t]),
        .fb_set    (fb_set[t]),
        .fb_set_seq(fb_set_seq[t]),
        .win_valid (win_valid[t]),
        .win_uop   (win_uop[t]),
        .win_dec   (win_dec[t]),
        .head_seq  (head_seq[t]),
        .staged    (staged[t]),
        .in_flight (in_flight[t]),
        .idle      (idle[t]),
        .fb_open   (fb_open[t]),
        .br_room   (br_room[t])
    );
  end

  // ===========================================================================
  // Group ahead
  // ===========================================================================
  // Takes of each thread in the group picked last cycle, now in RN1
  num_t  [NUM_THREADS-1:0][NUM_RES-1:0] lag_q;
  num_t  [NUM_THREADS-1:0][NUM_RES-1:0] lag_d;
  num_t  [    NUM_RES-1:0]              lag_all;
  logic  [NUM_THREADS-1:0]              lag_seg;
  num_t                                 lag_segs;
  room_t [NUM_THREADS-1:0]              tail_base_q;

  always_comb begin
    lag_all  = '0;
    lag_segs = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) lag_all[r] = lag_all[r] + lag_q[t][r];
      lag_seg[t] = room_t'(lag_q[t][RES_ROB]) > tail_base_q[t];
      lag_segs   = lag_segs + num_t'(lag_seg[t]);
    end
  end

  // ===========================================================================
  // Registered room
  // ===========================================================================
  // The allowances cover the groups up to the one picked three cycles ago.
  // The room that they leave after the two groups picked since is
  // registered as thermometers and used in the next cycle, shifted down by
  // the takes of the group picked meanwhile. A thread's own takes come off
  // its headroom, and the takes of every thread come off its reach and the
  // pools, whose reach into the shared part other threads' takes reduce.
  // The pools reach one group further than the own room, because the second
  // pass shifts them again by the use of the first thread. The ROB reach is
  // in segments, like the ROB pool.
  localparam int SPAN = 2 * WIDTH;
  localparam int POOL_SPAN = 3 * WIDTH;
  localparam int SEG_SPAN = RANKS + 2;

  typedef logic [SPAN-1:0] span_t;
  typedef logic [POOL_SPAN-1:0] pool_span_t;

  num_t       [NUM_THREADS-1:0][NUM_RES-1:0] lag_qq;
  num_t       [    NUM_RES-1:0]              lag_all_q;
  num_t                                      lag_segs_q;
  span_t      [NUM_THREADS-1:0][NUM_RES-1:0] own_base_d;
  span_t      [NUM_THREADS-1:0][NUM_RES-1:0] own_base_q;
  span_t      [NUM_THREADS-1:0][NUM_RES-1:0] reach_base_d;
  span_t      [NUM_THREADS-1:0][NUM_RES-1:0] reach_base_q;
  pool_span_t [    NUM_RES-1:0]              pool_base_d;
  pool_span_t [    NUM_RES-1:0]              pool_base_q;
  logic       [   SEG_SPAN-1:0]              segs_base_d;
  logic       [   SEG_SPAN-1:0]              segs_base_q;
  room_t      [NUM_THREADS-1:0]              tail_base_d;
  logic                                      int_b_first_q;

  // count exceeds the lagging takes plus v
  function automatic logic exceeds(cnt_t count, num_t older, num_t newer, int v);
    return int'(count) > int'(older) + int'(newer) + v;
  endfunction

  // tail segment room after n more entries, a group never passing one segment
  function automatic room_t tail_after(room_t room, num_t n);
    return (room_t'(n) <= room) ? room - room_t'(n) : room + room_t'(SEG_ENTRIES) - room_t'(n);
  endfunction

  always_comb begin
    for (int r = 0; r < NUM_RES; r++) begin
      for (int i = 0; i < POOL_SPAN; i++) begin
        pool_base_d[r][i] = exceeds(allow.pool[r], lag_all_q[r], lag_all[r], i);
      end
    end
    for (int s = 0; s < SEG_SPAN; s++) begin
      segs_base_d[s] = exceeds(allow.pool[RES_ROB], lag_segs_q, lag_segs, s);
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        for (int i = 0; i < SPAN; i++) begin
          own_base_d[t][r][i] = exceeds(allow.allow[t][r], lag_qq[t][r], lag_q[t][r], i);
          if (r == RES_ROB) begin
            reach_base_d[t][r][i] = exceeds(allow.reach[t][r], lag_segs_q, lag_segs, i);
          end else begin
            reach_base_d[t][r][i] = exceeds(allow.reach[t][r], lag_all_q[r], lag_all[r], i);
          end
        end
      end
      tail_base_d[t] = tail_after(tail_after(room_t'(allow.tail_room[t]), lag_qq[t][RES_ROB]),
                                  lag_q[t][RES_ROB]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_q         <= '0;
      lag_qq        <= '0;
      lag_all_q     <= '0;
      lag_segs_q    <= '0;
      own_base_q    <= '0;
      reach_base_q  <= '0;
      pool_base_q   <= '0;
      segs_base_q   <= '0;
      tail_base_q   <= '0;
      int_b_first_q <= 1'b0;
    end else begin
      lag_q         <= lag_d;
      lag_qq        <= lag_q;
      lag_all_q     <= lag_all;
      lag_segs_q    <= lag_segs;
      own_base_q    <= own_base_d;
      reach_base_q  <= reach_base_d;
      pool_base_q   <= pool_base_d;
      segs_base_q   <= segs_base_d;
      tail_base_q   <= tail_base_d;
      int_b_first_q <= allow.int_b_first;
    end
  end

  // ===========================================================================
  // Room for this group
  // ===========================================================================
  // Room reaches the slot runs as thermometers, bit v set while the room
  // exceeds v, so the minimum of two rooms is an AND.
  therm_t [NUM_THREADS-1:0][NUM_RES-1:0] own;
  span_t  [    NUM_RES-1:0]              pool;
  logic   [            1:0]              pool_segs;
  room_t  [NUM_THREADS-1:0]              tail;
  therm_t [NUM_THREADS-1:0]              tail_above;
  logic   [NUM_THREADS-1:0]              new_seg;
  logic   [NUM_THREADS-1:0]              reach_seg;
  logic   [NUM_THREADS-1:0]              pref_b;

  always_comb begin
    for (int r = 0; r < NUM_RES; r++) begin
      pool[r] = '0;
      for (int n = 0; n <= WIDTH; n++) begin
        if (lag_all[r] == num_t'(n)) pool[r] = pool_base_q[r][n+:SPAN];
      end
    end
    pool_segs = '0;
    for (int n = 0; n <= RANKS; n++) begin
      if (lag_segs == num_t'(n)) pool_segs = segs_base_q[n+:2];
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        therm_t head_room;
        therm_t reach_room;
        head_room  = '0;
        reach_room = '0;
        for (int n = 0; n <= WIDTH; n++) begin
          if (lag_q[t][r] == num_t'(n)) head_room = own_base_q[t][r][n+:WIDTH];
          if (lag_all[r] == num_t'(n)) reach_room = reach_base_q[t][r][n+:WIDTH];
        end
        own[t][r] = (r == RES_ROB) ? head_room : head_room & reach_room;
      end

      // a new ROB segment from the pool and from the thread's reach
      reach_seg[t] = 1'b0;
      for (int n = 0; n <= RANKS; n++) begin
        if (lag_segs == num_t'(n)) reach_seg[t] = reach_base_q[t][RES_ROB][n];
      end
      new_seg[t] = pool_segs[0] && reach_seg[t];

      tail[t] = tail_after(tail_base_q[t], lag_q[t][RES_ROB]);
      for (int v = 0; v < WIDTH; v++) tail_above[t][v] = int'(tail[t]) > v;

      // less occupied integer queue, unless the thread has no room in it
      if (int_b_first_q) begin
        pref_b[t] = own[t][RES_Q0+Q_INT_B][0] || !own[t][RES_Q0+Q_INT_A][0];
      end else begin
        pref_b[t] = !own[t][RES_Q0+Q_INT_A][0] && own[t][RES_Q0+Q_INT_B][0];
      end
    end
  end

  // ===========================================================================
  // Threads that may pick
  // ===========================================================================
  // Kill, hold and thread state arrive late, so they only gate a thread's
  // picks after the ranks are set, and a thread stopped in this cycle can
  // still cost the other thread of the group some room. The ranks use the
  // same gates one cycle old. The registered room of a thread is stale in
  // the two cycles after its kill or hold, and every room is stale in the
  // two cycles after a change of configuration, so no thread picks in them.
  logic          [NUM_THREADS-1:0]              go;
  logic          [NUM_THREADS-1:0]              open;
  logic          [NUM_THREADS-1:0]              active_q;
  logic          [NUM_THREADS-1:0]              recov_q;
  logic          [NUM_THREADS-1:0]              recov_qq;
  logic                                         stale_q;
  logic                                         stale_qq;
  thread_state_e [NUM_THREADS-1:0]              state_q;
  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] limit_q;
  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] reserve_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      go[t]   = active[t] && !recov.hold[t] && !kill.valid[t];
      open[t] = active_q[t] && !recov_q[t] && !recov_qq[t] && !stale_q && !stale_qq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q  <= '0;
      recov_q   <= '0;
      recov_qq  <= '0;
      stale_q   <= 1'b1;
      stale_qq  <= 1'b1;
      state_q   <= {NUM_THREADS{TS_OFFLINE}};
      limit_q   <= '0;
      reserve_q <= '0;
    end else begin
      active_q  <= active;
      recov_q   <= recov.hold | kill.valid;
      recov_qq  <= recov_q;
      stale_qq  <= stale_q;
      stale_q   <= (ctl.state != state_q) || (ctl.limit != limit_q) ||
                   (ctl.reserve != reserve_q) || (ctl.init != '0);
      state_q   <= ctl.state;
      limit_q   <= ctl.limit;
      reserve_q <= ctl.reserve;
    end
  end

  // ===========================================================================
  // First pass: every thread as if first in the group
  // ===========================================================================
  logic   [NUM_THREADS-1:0][  WIDTH-1:0] take1;
  logic   [NUM_THREADS-1:0][  WIDTH-1:0] to_b1;
  logic   [NUM_THREADS-1:0][  WIDTH-1:0] ckpt1;
  logic   [NUM_THREADS-1:0][  WIDTH-1:0] fb1;
  num_t   [NUM_THREADS-1:0][NUM_RES-1:0] used1;
  stall_e [NUM_THREADS-1:0]              why1;
  logic   [NUM_THREADS-1:0]              eligible;

  num_t   [NUM_THREADS-1:0][WIDTH:0][NUM_RES-1:0] pre1;
  room_t  [NUM_THREADS-1:0][WIDTH:0]              pre_lanes1;
  logic   [NUM_THREADS-1:0][WIDTH:0]              stop1;

  function automatic therm_t below(int limit);
    therm_t t;
    for (int v = 0; v < WIDTH; v++) t[v] = v < limit;
    return t;
  endfunction

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_first
    therm_t [NUM_QUEUES-1:0] cap_q;
    therm_t                  cap_rob;
    therm_t                  br_above;
    room_t                   lanes_used;

    always_comb begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cap_q[q] = own[t][RES_Q0+q] & pool[RES_Q0+q][WIDTH-1:0] & below(INS_MAX);
      end
      for (int v = 0; v < WIDTH; v++) begin
        cap_rob[v]  = own[t][RES_ROB][v] && (new_seg[t] || tail_above[t][v]);
        br_above[v] = v < int'(br_room[t]);
      end
    end

    sf_thread_sel_run u_run (
        .op_valid  (win_valid[t] & {WIDTH{open[t]}}),
        .op_dec    (win_dec[t]),
        .slots     ('1),
        .lanes     ('1),
        .cap_rob   (cap_rob),
        .cap_ireg  (own[t][RES_IREG] & pool[RES_IREG][WIDTH-1:0]),
        .cap_freg  (own[t][RES_FREG] & pool[RES_FREG][WIDTH-1:0]),
        .cap_ldc   (own[t][RES_LDC] & pool[RES_LDC][WIDTH-1:0]),
        .cap_stc   (own[t][RES_STC] & pool[RES_STC][WIDTH-1:0]),
        .cap_q     (cap_q),
        .ckpt_own  (own[t][RES_CKPT] & pool[RES_CKPT][WIDTH-1:0]),
        .ckpt_group(below(CKPT_GROUP)),
        .pref_b    (pref_b[t]),
        .first     (1'b1),
        .idle      (idle[t]),
        .fb_free   (!fb_open[t]),
        .br_room   (br_above),
        .take      (take1[t]),
        .to_b      (to_b1[t]),
        .ckpt      (ckpt1[t]),
        .fallback  (fb1[t]),
        .used      (used1[t]),
        .lanes_used(lanes_used),
        .reason    (why1[t]),
        .pre_used  (pre1[t]),
        .pre_lanes (pre_lanes1[t]),
        .stop      (stop1[t])
    );

    assign eligible[t] = take1[t][0];
  end

  // ===========================================================================
  // Ranks
  // ===========================================================================
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead;
  logic [NUM_THREADS-1:0]                  rank0;
  logic [NUM_THREADS-1:0]                  rank1;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rank0[t] = eligible[t];
      for (int j = 0; j < NUM_THREADS; j++) begin
        if (eligible[j] && ahead[j][t]) rank0[t] = 1'b0;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      rank1[t] = eligible[t] && !rank0[t];
      for (int j = 0; j < NUM_THREADS; j++) begin
        if (eligible[j] && !rank0[j] && ahead[j][t]) rank1[t] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Second pass: room left after the first thread
  // ===========================================================================
  num_t [NUM_RES-1:0] used0;
  logic               serial0;

  always_comb begin
    used0   = '0;
    serial0 = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (rank0[t]) begin
        used0   = used0 | used1[t];
        serial0 = serial0 | win_dec[t][0].serial;
      end
    end
  end

  logic   [NUM_THREADS-1:0][WIDTH-1:0] take2;
  logic   [NUM_THREADS-1:0][WIDTH-1:0] to_b2;
  logic   [NUM_THREADS-1:0][WIDTH-1:0] ckpt2;
  logic   [NUM_THREADS-1:0][WIDTH-1:0] fb2;
  stall_e [NUM_THREADS-1:0]            why2;
  num_t   [NUM_THREADS-1:0][NUM_RES-1:0] used2;

  // The room behind every thread that can take rank 0 is formed for every
  // length of its pick, from counts ready before the pick ends, and the end
  // of the pick and the rank select it. The pools are shifted down by the
  // use of the first thread.
  therm_t [NUM_THREADS-1:0][   NUM_RES-1:0] pool_after;
  therm_t [NUM_THREADS-1:0]                 slots_after;
  therm_t [NUM_THREADS-1:0]                 lanes_after;
  therm_t [NUM_THREADS-1:0][NUM_QUEUES-1:0] ins_after;
  therm_t [NUM_THREADS-1:0]                 ckpt_after;
  logic   [NUM_THREADS-1:0]                 seg_after;
  logic   [NUM_THREADS-1:0]                 first_after;

  always_comb begin
    pool_after  = '0;
    slots_after = '0;
    lanes_after = '0;
    ins_after   = '0;
    ckpt_after  = '0;
    seg_after   = '0;
    for (int u = 0; u < NUM_THREADS; u++) begin
      first_after[u] = stop1[u][0];
      for (int e = 0; e <= WIDTH; e++) begin
        if (stop1[u][e]) begin
          for (int v = 0; v < WIDTH; v++) begin
            for (int r = 0; r < NUM_RES; r++) begin
              pool_after[u][r][v] = pool_after[u][r][v] | pool[r][int'(pre1[u][e][r])+v];
            end
            slots_after[u][v] = slots_after[u][v] | (e + v < WIDTH);
            lanes_after[u][v] = lanes_after[u][v] | (int'(pre_lanes1[u][e]) + v < WIDTH);
            ckpt_after[u][v]  = ckpt_after[u][v] | (int'(pre1[u][e][RES_CKPT]) + v < CKPT_GROUP);
            for (int q = 0; q < NUM_QUEUES; q++) begin
              ins_after[u][q][v] = ins_after[u][q][v] | (int'(pre1[u][e][RES_Q0+q]) + v < INS_MAX);
            end
          end
          seg_after[u] = seg_after[u] | (e > int'(tail[u]));
        end
      end
    end
  end

  therm_t [    NUM_RES-1:0]            pool2;
  logic                                pool2_segs;
  therm_t                              slots2;
  therm_t                              lanes2;
  therm_t [ NUM_QUEUES-1:0]            ins2;
  therm_t                              ckpt_group2;
  logic                                first2;

  always_comb begin
    logic seg0;
    pool2       = '0;
    slots2      = '0;
    lanes2      = '0;
    ins2        = '0;
    ckpt_group2 = '0;
    first2      = 1'b0;
    seg0        = 1'b0;
    for (int u = 0; u < NUM_THREADS; u++) begin
      if (rank0[u]) begin
        pool2       = pool2 | pool_after[u];
        slots2      = slots2 | slots_after[u];
        lanes2      = lanes2 | lanes_after[u];
        ins2        = ins2 | ins_after[u];
        ckpt_group2 = ckpt_group2 | ckpt_after[u];
        first2      = first2 | first_after[u];
        seg0        = seg0 | seg_after[u];
      end
    end
    if (serial0) slots2 = '0;
    pool2_segs = seg0 ? pool_segs[1] : pool_segs[0];
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_second
    therm_t [NUM_QUEUES-1:0] cap_q;
    therm_t                  cap_rob;
    therm_t                  br_above;
    room_t                   lanes_used;
    // verilator lint_off UNUSEDSIGNAL
    num_t   [WIDTH:0][NUM_RES-1:0] used_pre;
    room_t  [WIDTH:0]              lanes_pre;
    logic   [WIDTH:0]              stop;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      for (int q = 0; q < NUM_QUEUES; q++) cap_q[q] = own[t][RES_Q0+q] & pool2[RES_Q0+q] & ins2[q];
      for (int v = 0; v < WIDTH; v++) begin
        cap_rob[v]  = own[t][RES_ROB][v] && ((pool2_segs && reach_seg[t]) || tail_above[t][v]);
        br_above[v] = v < int'(br_room[t]);
      end
    end

    sf_thread_sel_run u_run (
        .op_valid  (win_valid[t] & {WIDTH{open[t]}}),
        .op_dec    (win_dec[t]),
        .slots     (slots2),
        .lanes     (lanes2),
        .cap_rob   (cap_rob),
        .cap_ireg  (own[t][RES_IREG] & pool2[RES_IREG]),
        .cap_freg  (own[t][RES_FREG] & pool2[RES_FREG]),
        .cap_ldc   (own[t][RES_LDC] & pool2[RES_LDC]),
        .cap_stc   (own[t][RES_STC] & pool2[RES_STC]),
        .cap_q     (cap_q),
        .ckpt_own  (own[t][RES_CKPT] & pool2[RES_CKPT]),
        .ckpt_group(ckpt_group2),
        .pref_b    (pref_b[t]),
        .first     (first2),
        .idle      (idle[t]),
        .fb_free   (!fb_open[t]),
        .br_room   (br_above),
        .take      (take2[t]),
        .to_b      (to_b2[t]),
        .ckpt      (ckpt2[t]),
        .fallback  (fb2[t]),
        .used      (used2[t]),
        .lanes_used(lanes_used),
        .reason    (why2[t]),
        .pre_used  (used_pre),
        .pre_lanes (lanes_pre),
        .stop      (stop)
    );
  end

  // ===========================================================================
  // Picks per thread
  // ===========================================================================
  logic [NUM_THREADS-1:0][WIDTH-1:0] to_b_f;
  logic [NUM_THREADS-1:0][WIDTH-1:0] ckpt_f;
  logic [NUM_THREADS-1:0][WIDTH-1:0] fb_f;
  num_t                              shift_d;

  always_comb begin
    shift_d = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      take_f[t] = '0;
      lag_d[t]  = '0;
      if (go[t] && rank0[t]) begin
        take_f[t] = take1[t];
        lag_d[t]  = used1[t];
        shift_d   = used1[t][RES_ROB];
      end else if (go[t] && rank1[t]) begin
        take_f[t] = take2[t];
        lag_d[t]  = used2[t];
      end
      to_b_f[t] = rank0[t] ? to_b1[t] : to_b2[t];
      ckpt_f[t] = (rank0[t] ? ckpt1[t] : ckpt2[t]) & take_f[t];
      fb_f[t]   = (rank0[t] ? fb1[t] : fb2[t]) & take_f[t];

      // at most one branch of a pick goes without a checkpoint
      fb_set[t]     = |fb_f[t];
      fb_set_seq[t] = '0;
      for (int k = 0; k < WIDTH; k++) begin
        if (fb_f[t][k]) fb_set_seq[t] = fb_set_seq[t] | (head_seq[t] + seq_t'(k));
      end
    end
  end

  // ===========================================================================
  // Group register, RN1
  // ===========================================================================
  // The windows and picks are registered per thread, and the group is
  // assembled from them in RN1, so that the rank select drives no data.
  uop_t    [NUM_THREADS-1:0][WIDTH-1:0] pick_uop_q;
  op_dec_t [NUM_THREADS-1:0][WIDTH-1:0] pick_dec_q;
  seq_t    [NUM_THREADS-1:0]            pick_seq_q;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] pick_q;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] pick_to_b_q;
  logic    [NUM_THREADS-1:0][WIDTH-1:0] pick_ckpt_q;
  logic    [NUM_THREADS-1:0]            first_q;
  logic    [NUM_THREADS-1:0]            second_q;
  num_t                                 shift_q;
  logic    [  NUM_PORTS-1:0]            fence_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q   <= '0;
      first_q  <= '0;
      second_q <= '0;
      shift_q  <= '0;
      fence_q  <= '0;
    end else begin
      pick_q   <= take_f;
      first_q  <= rank0 & go;
      second_q <= rank1 & go;
      shift_q  <= shift_d;
      fence_q  <= ctl.fence;
    end
  end

  always_ff @(posedge clk) begin
    pick_uop_q  <= win_uop;
    pick_dec_q  <= win_dec;
    pick_seq_q  <= head_seq;
    pick_to_b_q <= to_b_f;
    pick_ckpt_q <= ckpt_f;
  end

  // ===========================================================================
  // Group assembly
  // ===========================================================================
  // The first thread fills slots from zero and the second follows it.
  logic    [WIDTH-1:0] g_valid;
  tid_t    [WIDTH-1:0] g_tid;
  seq_t    [WIDTH-1:0] g_seq;
  uop_t    [WIDTH-1:0] g_uop;
  op_dec_t [WIDTH-1:0] g_dec;
  logic    [WIDTH-1:0] g_to_b;
  logic    [WIDTH-1:0] g_ckpt;

  logic    [WIDTH-1:0] r0_take;
  uop_t    [WIDTH-1:0] r0_uop;
  op_dec_t [WIDTH-1:0] r0_dec;
  logic    [WIDTH-1:0] r0_to_b;
  logic    [WIDTH-1:0] r0_ckpt;
  seq_t                r0_seq;
  tid_t                r0_tid;
  logic    [WIDTH-1:0] r1_take;
  uop_t    [WIDTH-1:0] r1_uop;
  op_dec_t [WIDTH-1:0] r1_dec;
  logic    [WIDTH-1:0] r1_to_b;
  logic    [WIDTH-1:0] r1_ckpt;
  seq_t                r1_seq;
  tid_t                r1_tid;

  always_comb begin
    r0_take = '0;
    r0_uop  = '0;
    r0_dec  = '0;
    r0_to_b = '0;
    r0_ckpt = '0;
    r0_seq  = '0;
    r0_tid  = '0;
    r1_take = '0;
    r1_uop  = '0;
    r1_dec  = '0;
    r1_to_b = '0;
    r1_ckpt = '0;
    r1_seq  = '0;
    r1_tid  = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (first_q[t]) begin
        r0_take = r0_take | pick_q[t];
        r0_uop  = r0_uop | pick_uop_q[t];
        r0_dec  = r0_dec | pick_dec_q[t];
        r0_to_b = r0_to_b | pick_to_b_q[t];
        r0_ckpt = r0_ckpt | pick_ckpt_q[t];
        r0_seq  = r0_seq | pick_seq_q[t];
        r0_tid  = r0_tid | tid_t'(t);
      end
      if (second_q[t]) begin
        r1_take = r1_take | pick_q[t];
        r1_uop  = r1_uop | pick_uop_q[t];
        r1_dec  = r1_dec | pick_dec_q[t];
        r1_to_b = r1_to_b | pick_to_b_q[t];
        r1_ckpt = r1_ckpt | pick_ckpt_q[t];
        r1_seq  = r1_seq | pick_seq_q[t];
        r1_tid  = r1_tid | tid_t'(t);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      g_valid[i] = r0_take[i];
      g_tid[i]   = r0_tid;
      g_seq[i]   = r0_seq + seq_t'(i);
      g_uop[i]   = r0_uop[i];
      g_dec[i]   = r0_dec[i];
      g_to_b[i]  = r0_to_b[i];
      g_ckpt[i]  = r0_ckpt[i];
      if (!r0_take[i]) begin
        for (int s = 0; s <= i; s++) begin
          if (shift_q == num_t'(s)) begin
            g_valid[i] = r1_take[i-s];
            g_tid[i]   = r1_tid;
            g_seq[i]   = r1_seq + seq_t'(i - s);
            g_uop[i]   = r1_uop[i-s];
            g_dec[i]   = r1_dec[i-s];
            g_to_b[i]  = r1_to_b[i-s];
            g_ckpt[i]  = r1_ckpt[i-s];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Steering
  // ===========================================================================
  // The slot carries the queue and port of the op's first entry. A store or
  // atomic of the main build also takes a data entry in STD, which dispatch
  // derives from the class with the same ROB entry.
  localparam int ALT_A = 0;
  localparam int ALT_B = 1;
  localparam int ALT_LD = 2;
  localparam int ALT_FP = 3;
  localparam int ALTS = 4;

  logic   [ ALTS-1:0]           alt_q;
  logic   [WIDTH-1:0][ALTS-1:0] alt_of;
  queue_t [WIDTH-1:0]           g_queue;
  port_t  [WIDTH-1:0]           g_port;
  logic   [ ALTS-1:0]           alt_d;

  localparam port_t PORT_A = port_t'(Q_PORT0[Q_INT_A]);
  localparam port_t PORT_B = port_t'(Q_PORT0[Q_INT_B]);
  localparam port_t PORT_FP = port_t'(Q_PORT0[Q_FP]);
  localparam bit PAIR_A = Q_PORTS[Q_INT_A] > 1;
  localparam bit PAIR_B = Q_PORTS[Q_INT_B] > 1;
  localparam bit PAIR_FP = Q_PORTS[Q_FP] > 1;

  typedef int port_list_t[NUM_PORTS];

  // sibling of each port, the port itself where it has none
  function automatic port_list_t sibling_list();
    port_list_t list;
    for (int k = 0; k < NUM_PORTS; k++) list[k] = (PORT_SIBLING[k] >= 0) ? PORT_SIBLING[k] : k;
    return list;
  endfunction

  localparam port_list_t SIBLING = sibling_list();

  // a fenced port sends its ops to an unfenced sibling
  function automatic port_t unfenced(port_t p, logic [NUM_PORTS-1:0] fence);
    port_t r;
    r = p;
    for (int k = 0; k < NUM_PORTS; k++) begin
      if (p == port_t'(k) && SIBLING[k] != k && fence[k] && !fence[SIBLING[k]]) begin
        r = port_t'(SIBLING[k]);
      end
    end
    return r;
  endfunction

  // A slot's port alternates with every op ahead of it in the group. The
  // valid slots are a prefix, so the ops ahead are counted whether or not
  // they are valid, and only the next state waits for the valid bits.
  always_comb begin
    logic [ALTS-1:0] flip;
    logic [ALTS-1:0] kept;
    flip = '0;
    kept = '0;
    for (int i = 0; i < WIDTH; i++) begin
      op_class_e            c;
      logic      [ALTS-1:0] turn;
      port_t                p;
      c                 = g_uop[i].cls;
      g_queue[i]        = op_queue(g_dec[i], g_to_b[i]);
      turn              = alt_q ^ flip;

      alt_of[i]         = '0;
      alt_of[i][ALT_A]  = g_dec[i].alu && !g_to_b[i];
      alt_of[i][ALT_B]  = g_dec[i].int_b || (g_dec[i].alu && g_to_b[i]);
      alt_of[i][ALT_LD] = (c == OC_LOAD);
      alt_of[i][ALT_FP] = (c == OC_FPU);

      if (g_dec[i].zero) p = '0;
      else if (c == OC_MUL) p = port_t'(P_MUL);
      else if (c == OC_DIV) p = port_t'(P_DIV);
      else if (c == OC_SYS) p = port_t'(P_ALU0);
      else if (c == OC_FDIV) p = port_t'(P_FDIV);
      else if (c == OC_AMO) p = port_t'(LD_PORT[0]);
      else if (cls_is_store(c)) p = port_t'(P_STA);
      else if (c == OC_LOAD) p = turn[ALT_LD] ? port_t'(LD_PORT[1]) : port_t'(LD_PORT[0]);
      else if (c == OC_FPU) p = PORT_FP + port_t'(PAIR_FP && turn[ALT_FP]);
      else if (alt_of[i][ALT_B]) p = PORT_B + port_t'(PAIR_B && turn[ALT_B]);
      else p = PORT_A + port_t'(PAIR_A && turn[ALT_A]);
      g_port[i] = unfenced(p, fence_q);

      flip = flip ^ alt_of[i];
      if (g_valid[i]) kept = kept ^ alt_of[i];
    end
    alt_d = alt_q ^ kept;
  end

  // ===========================================================================
  // Group outputs
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) alt_q <= '0;
    else alt_q <= alt_d;
  end

  assign ts.valid = g_valid;
  assign ts.tid   = g_tid;
  assign ts.seq   = g_seq;
  assign ts.uop   = g_uop;
  assign ts.ckpt  = g_ckpt & g_valid;
  assign ts.queue = g_queue;
  assign ts.port  = g_port;

  // ===========================================================================
  // Thread order and starvation
  // ===========================================================================
  // A thread counts as waiting when it could rename but for slots or room.
  logic [NUM_THREADS-1:0] waiting;
  logic [NUM_THREADS-1:0] served;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      waiting[t] = go[t] && win_valid[t][0] && !(win_dec[t][0].serial && !idle[t]) &&
                   !(fb_open[t] && br_room[t] == '0);
      served[t] = take_f[t][0];
    end
  end

  sf_thread_sel_prio u_prio (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (waiting),
      .served      (served),
      .in_flight   (in_flight),
      .weight      (ctl.weight),
      .starve_bound(ctl.starve_bound),
      .init        (ctl.init),
      .ahead       (ahead)
  );

  // ===========================================================================
  // Status
  // ===========================================================================
  // The stall reason of a pick is formed from registers in the next cycle,
  // while its group is in RN1, so it leaves the picks out of the worst path.
  stall_e [NUM_THREADS-1:0]               why1_q;
  stall_e [NUM_THREADS-1:0]               why2_q;
  logic   [NUM_THREADS-1:0]               rank0_q;
  logic   [NUM_THREADS-1:0]               rank1_q;
  logic   [NUM_THREADS-1:0]               eligible_q;
  logic   [NUM_THREADS-1:0]               go_q;
  logic   [NUM_THREADS-1:0]               open_q;
  logic   [NUM_THREADS-1:0]               held_q;
  logic   [NUM_THREADS-1:0]               was_active_q;
  logic   [NUM_THREADS-1:0][STAGED_W-1:0] staged_q;
  logic   [NUM_THREADS-1:0]               fallback_q;
  stall_e [NUM_THREADS-1:0]               stall;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      why1_q       <= {NUM_THREADS{STALL_NONE}};
      why2_q       <= {NUM_THREADS{STALL_NONE}};
      rank0_q      <= '0;
      rank1_q      <= '0;
      eligible_q   <= '0;
      go_q         <= '0;
      open_q       <= '0;
      held_q       <= '0;
      was_active_q <= '0;
      staged_q     <= '0;
      fallback_q   <= '0;
    end else begin
      why1_q       <= why1;
      why2_q       <= why2;
      rank0_q      <= rank0;
      rank1_q      <= rank1;
      eligible_q   <= eligible;
      go_q         <= go;
      open_q       <= open;
      held_q       <= recov_q | recov_qq;
      was_active_q <= active;
      staged_q     <= staged;
      fallback_q   <= fb_set;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      stall_e why;
      num_t   n;
      n = '0;
      for (int k = 0; k < WIDTH; k++) n = n + num_t'(pick_q[t][k]);

      why = rank1_q[t] ? why2_q[t] : why1_q[t];
      if (rank0_q[t] || rank1_q[t] || !eligible_q[t]) begin
        why = (why == STALL_NONE) ? STALL_SLOTS : why;
      end else begin
        why = STALL_SLOTS;
      end
      if (!was_active_q[t]) stall[t] = (staged_q[t] != '0) ? STALL_STATE : STALL_NONE;
      else if (!go_q[t]) stall[t] = STALL_RECOV;
      else if (staged_q[t] == '0) stall[t] = STALL_EMPTY;
      else if (STAGED_W'(n) == staged_q[t]) stall[t] = STALL_NONE;
      else if (!open_q[t] && held_q[t]) stall[t] = STALL_RECOV;
      else stall[t] = why;
    end
  end

  assign stat.stall         = stall;
  assign stat.ckpt_fallback = fallback_q;

endmodule
