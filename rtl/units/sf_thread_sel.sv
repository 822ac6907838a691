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
  logic    [NUM_THREADS-1:0]               active;
  logic    [NUM_THREADS-1:0][   WIDTH-1:0] take_f;
  logic    [NUM_THREADS-1:0][ 2*WIDTH-1:0] ext_valid;
  op_dec_t [NUM_THREADS-1:0][ 2*WIDTH-1:0] ext_dec;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_stage
    assign active[t] = (ctl.state[t] == TS_ACTIVE);

    sf_thread_sel_stage u_stage (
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
        .take      (take_f[t]),
        .win_valid (win_valid[t]),
        .win_uop   (win_uop[t]),
        .win_dec   (win_dec[t]),
        .head_seq  (head_seq[t]),
        .staged    (staged[t]),
        .in_flight (in_flight[t]),
        .idle      (idle[t]),
        .ext_valid (ext_valid[t]),
        .ext_dec   (ext_dec[t])
    );
  end

  // ===========================================================================
  // Takes of the groups in flight
  // ===========================================================================
  // Takes of each thread, and of the whole group, for the groups picked one
  // and two cycles ago. The group sums and segment counts are registered at
  // the pick.
  num_t [NUM_THREADS-1:0][NUM_RES-1:0] lag_d;
  num_t [NUM_THREADS-1:0][NUM_RES-1:0] lag_q;
  num_t [NUM_THREADS-1:0][NUM_RES-1:0] lag_qq;
  num_t [    NUM_RES-1:0]              sum_d;
  num_t [    NUM_RES-1:0]              sum_q;
  num_t [    NUM_RES-1:0]              sum_qq;
  num_t                                segs_d;
  num_t                                segs_q;
  num_t                                segs_qq;

  // ===========================================================================
  // Registered room
  // ===========================================================================
  // The allowances cover the groups up to the one picked three cycles ago.
  // The room that they leave after the two groups picked since is
  // registered as thermometers, bit i set while the room exceeds i. In the
  // next cycle the fit of every thread is formed from them, shifted down by
  // the takes of the group picked meanwhile, by the thread's own takes of
  // the group being picked, and for the shared room by a guard band for the
  // rest of that group. The ROB reach and pool are in segments.
  localparam int OWN_SPAN = 3 * WIDTH;
  localparam int SHARE_SPAN = 4 * WIDTH;
  localparam int GAP_SPAN = 2 * WIDTH;
  localparam int SEG_SPAN = 2 * RANKS;

  typedef logic [OWN_SPAN-1:0] own_span_t;
  typedef logic [SHARE_SPAN-1:0] share_span_t;
  typedef logic [GAP_SPAN-1:0] gap_t;

  own_span_t   [NUM_THREADS-1:0][NUM_RES-1:0] own_base_d;
  own_span_t   [NUM_THREADS-1:0][NUM_RES-1:0] own_base_q;
  share_span_t [NUM_THREADS-1:0][NUM_RES-1:0] reach_base_d;
  share_span_t [NUM_THREADS-1:0][NUM_RES-1:0] reach_base_q;
  share_span_t [    NUM_RES-1:0]              pool_base_d;
  share_span_t [    NUM_RES-1:0]              pool_base_q;
  logic        [   SEG_SPAN-1:0]              segs_base_d;
  logic        [   SEG_SPAN-1:0]              segs_base_q;
  room_t       [NUM_THREADS-1:0]              tail_base_d;
  room_t       [NUM_THREADS-1:0]              tail_base_q;
  logic                                       int_b_first_q;

  // count less both lagging takes, compared with every bit position
  typedef logic signed [CNT_W+1:0] diff_t;

  function automatic share_span_t above_lag(cnt_t count, num_t older, num_t newer);
    diff_t       d;
    share_span_t above;
    d = diff_t'(count) - diff_t'(older) - diff_t'(newer);
    for (int i = 0; i < SHARE_SPAN; i++) above[i] = d > diff_t'(i);
    return above;
  endfunction

  always_comb begin
    for (int r = 0; r < NUM_RES; r++) begin
      pool_base_d[r] = above_lag(allow.pool[r], sum_qq[r], sum_q[r]);
    end
    segs_base_d = SEG_SPAN'(above_lag(allow.pool[RES_ROB], segs_qq, segs_q));

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        own_base_d[t][r] = OWN_SPAN'(above_lag(allow.allow[t][r], lag_qq[t][r], lag_q[t][r]));
        if (r == RES_ROB) begin
          reach_base_d[t][r] = SHARE_SPAN'(SEG_SPAN'(above_lag(allow.reach[t][r], segs_qq, segs_q)));
        end else begin
          reach_base_d[t][r] = above_lag(allow.reach[t][r], sum_qq[r], sum_q[r]);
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
      sum_q         <= '0;
      sum_qq        <= '0;
      segs_q        <= '0;
      segs_qq       <= '0;
      own_base_q    <= '0;
      reach_base_q  <= '0;
      pool_base_q   <= '0;
      segs_base_q   <= '0;
      tail_base_q   <= '0;
      int_b_first_q <= 1'b0;
    end else begin
      lag_q         <= lag_d;
      lag_qq        <= lag_q;
      sum_q         <= sum_d;
      sum_qq        <= sum_q;
      segs_q        <= segs_d;
      segs_qq       <= segs_q;
      own_base_q    <= own_base_d;
      reach_base_q  <= reach_base_d;
      pool_base_q   <= pool_base_d;
      segs_base_q   <= segs_base_d;
      tail_base_q   <= tail_base_d;
      int_b_first_q <= allow.int_b_first;
    end
  end

  // ===========================================================================
  // Shared room after the group in RN1
  // ===========================================================================
  // The reach and the pools less the group in RN1 are exact in this cycle.
  // The pick checks every thread's fit against them, and the fits of the
  // next cycle start from them.
  gap_t   [    NUM_RES-1:0]              pool_room;
  therm_t [NUM_THREADS-1:0][NUM_RES-1:0] reach_room;
  logic   [            1:0]              segs_room;
  logic   [      RANKS-1:0]              segs_free;
  logic   [NUM_THREADS-1:0][  RANKS-1:0] reach_segs;
  room_t  [NUM_THREADS-1:0]              tail;

  always_comb begin
    pool_room  = '0;
    reach_room = '0;
    for (int r = 0; r < NUM_RES; r++) begin
      for (int n = 0; n <= WIDTH; n++) begin
        if (sum_q[r] == num_t'(n)) begin
          pool_room[r] = pool_base_q[r][n+:GAP_SPAN];
          for (int t = 0; t < NUM_THREADS; t++) reach_room[t][r] = reach_base_q[t][r][n+:WIDTH];
        end
      end
    end
    segs_free  = '0;
    reach_segs = '0;
    for (int n = 0; n <= RANKS; n++) begin
      if (segs_q == num_t'(n)) begin
        segs_free = segs_base_q[n+:RANKS];
        for (int t = 0; t < NUM_THREADS; t++) reach_segs[t] = reach_base_q[t][RES_ROB][n+:RANKS];
      end
    end
    segs_room = segs_free[1:0];
    for (int t = 0; t < NUM_THREADS; t++) tail[t] = tail_after(tail_base_q[t], lag_q[t][RES_ROB]);
  end

  // ===========================================================================
  // Threads that may pick
  // ===========================================================================
  // Kill, hold and thread state arrive late, so they only gate a thread's
  // picks after the ranks are set, and a thread stopped in this cycle can
  // still cost the other thread of the group some room. The fits use the
  // same gates one cycle old. A fit starts from room registered one cycle
  // before it is formed, which is stale in the three cycles after a kill or
  // hold of its thread or a change of configuration, so no fit is kept for
  // a pick in them. A fence counts as a change, because dispatch halves the
  // INT_B limits while an INT_B port is fenced.
  logic          [NUM_THREADS-1:0]              go;
  logic          [NUM_THREADS-1:0]              open_next;
  logic          [NUM_THREADS-1:0]              open;
  logic          [NUM_THREADS-1:0]              recov_q;
  logic          [NUM_THREADS-1:0]              recov_qq;
  logic                                         stale_d;
  logic                                         stale_q;
  logic                                         stale_qq;
  thread_state_e [NUM_THREADS-1:0]              state_q;
  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] limit_q;
  logic          [  NUM_PORTS-1:0]              fence_q;
  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] reserve_q;

  always_comb begin
    stale_d = (ctl.state != state_q) || (ctl.limit != limit_q) || (ctl.reserve != reserve_q) ||
              (ctl.fence != fence_q) || (ctl.init != '0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      go[t]        = active[t] && !recov.hold[t] && !kill.valid[t];
      open_next[t] = go[t] && !recov_q[t] && !recov_qq[t] && !stale_d && !stale_q && !stale_qq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open      <= '0;
      recov_q   <= '0;
      recov_qq  <= '0;
      stale_q   <= 1'b1;
      stale_qq  <= 1'b1;
      state_q   <= {NUM_THREADS{TS_OFFLINE}};
      limit_q   <= '0;
      reserve_q <= '0;
    end else begin
      open      <= open_next;
      recov_q   <= recov.hold | kill.valid;
      recov_qq  <= recov_q;
      stale_q   <= stale_d;
      stale_qq  <= stale_q;
      state_q   <= ctl.state;
      limit_q   <= ctl.limit;
      reserve_q <= ctl.reserve;
    end
  end

  // ===========================================================================
  // Fits, one cycle ahead
  // ===========================================================================
  logic   [NUM_THREADS-1:0][WIDTH-1:0]              fit;
  num_t   [NUM_THREADS-1:0]                         fit_count;
  logic   [NUM_THREADS-1:0][WIDTH-1:0]              fit_to_b;
  logic   [NUM_THREADS-1:0][WIDTH-1:0]              fit_ckpt;
  logic   [NUM_THREADS-1:0][WIDTH-1:0]              fit_fallback;
  num_t   [NUM_THREADS-1:0][  WIDTH:0][NUM_RES-1:0] fit_pre_used;
  room_t  [NUM_THREADS-1:0][  WIDTH:0]              fit_pre_lanes;
  stall_e [NUM_THREADS-1:0]                         fit_reason;
  logic   [NUM_THREADS-1:0]                         fit_short;
  logic   [NUM_THREADS-1:0]                         fit_rest;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_fit
    sf_thread_sel_fit u_fit (
        .clk          (clk),
        .rst_n        (rst_n),
        .ext_valid    (ext_valid[t]),
        .ext_dec      (ext_dec[t]),
        .idle         (idle[t]),
        .own_base     (own_base_q[t]),
        .reach_base   (reach_base_q[t]),
        .lag_own      (lag_q[t]),
        .lag_all      (sum_q),
        .lag_segs     (segs_q),
        .pool_room    (pool_room),
        .segs_room    (segs_room),
        .tail         (tail[t]),
        .int_b_first  (int_b_first_q),
        .take         (take_f[t]),
        .open_next    (open_next[t]),
        .fit          (fit[t]),
        .fit_count    (fit_count[t]),
        .fit_to_b     (fit_to_b[t]),
        .fit_ckpt     (fit_ckpt[t]),
        .fit_fallback (fit_fallback[t]),
        .fit_pre_used (fit_pre_used[t]),
        .fit_pre_lanes(fit_pre_lanes[t]),
        .fit_reason   (fit_reason[t]),
        .fit_short    (fit_short[t]),
        .fit_rest     (fit_rest[t])
    );
  end

  // ===========================================================================
  // Shared room of each fit
  // ===========================================================================
  // Prefix k of a fit passes while the ops up to op k stay within the
  // thread's reach and the pools, and each op needing a new ROB segment
  // finds one. The use of every prefix is registered with the fit, so each
  // check is one thermometer bit picked by a registered count.
  logic   [NUM_THREADS-1:0][WIDTH-1:0] shared_ok;
  stall_e [NUM_THREADS-1:0][WIDTH-1:0] shared_why;

  function automatic logic holds(logic [GAP_SPAN-1:0] room, int need);
    logic [GAP_SPAN:0] above;
    above = {room, 1'b1};
    return (need <= GAP_SPAN) && above[need];
  endfunction

  function automatic stall_e res_reason(int r);
    if (r == RES_IREG) return STALL_IREG;
    if (r == RES_FREG) return STALL_FREG;
    if (r == RES_LDC) return STALL_LDQ;
    if (r == RES_STC) return STALL_STQ;
    if (r == RES_CKPT) return STALL_SLOTS;
    return STALL_IQ;
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < WIDTH; k++) begin
        shared_ok[t][k]  = 1'b1;
        shared_why[t][k] = STALL_NONE;
        for (int r = NUM_RES - 1; r > RES_ROB; r--) begin
          int need;
          need = int'(fit_pre_used[t][k+1][r]);
          if (!holds(pool_room[r], need) || !holds({{WIDTH{1'b0}}, reach_room[t][r]}, need)) begin
            shared_ok[t][k]  = 1'b0;
            shared_why[t][k] = res_reason(r);
          end
        end
        if (k >= int'(tail[t]) && !(segs_room[0] && reach_segs[t][0])) begin
          shared_ok[t][k]  = 1'b0;
          shared_why[t][k] = STALL_ROB;
        end
      end
    end
  end

  // oldest op short of room, read by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_THREADS-1:0] room_short;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++)
    room_short[t] = fit_short[t] || (fit[t][0] && !shared_ok[t][0]);
  end

  // ===========================================================================
  // Ranks
  // ===========================================================================
  // precede[t][j] is set when the run of thread j goes ahead of the run of
  // thread t in the group.
  logic [NUM_THREADS-1:0]                  eligible;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead;
  logic [NUM_THREADS-1:0]                  rank0;
  logic [NUM_THREADS-1:0]                  ranked;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] precede;

  // A thread holding the rest of a fit taken in part yields rank 0 to a
  // thread with a whole fit for one cycle, and can still take a later rank,
  // so that rank 0 starts from a whole window when one is there.
  logic [NUM_THREADS-1:0]                  lead;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) eligible[t] = fit[t][0] && shared_ok[t][0];
    lead = ((eligible & ~fit_rest) != '0) ? eligible & ~fit_rest : eligible;
    for (int t = 0; t < NUM_THREADS; t++) begin
      rank0[t] = lead[t];
      for (int j = 0; j < NUM_THREADS; j++) begin
        if (lead[j] && ahead[j][t]) rank0[t] = 1'b0;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      int places;
      places = 0;
      for (int j = 0; j < NUM_THREADS; j++) begin
        precede[t][j] = j != t && eligible[j] && !rank0[t] && (rank0[j] || ahead[j][t]);
        places += int'(precede[t][j]);
      end
      ranked[t] = eligible[t] && places < RANKS;
    end
  end

  // ===========================================================================
  // Later ranks
  // ===========================================================================
  // A thread behind rank 0 takes its fit as far as the slots, lanes,
  // checkpoints, queue inserts, pools, reach and ROB segments that the whole
  // fits of the threads ahead of it leave. For every set of threads that can
  // go ahead of a thread, what their fits leave is formed from registers as
  // thermometers over the use of the thread behind them, and each thread
  // selects the set of its own run before every prefix reads its bit. A
  // serializing op goes alone.
  localparam int USE_SPAN = 1 << NUM_W;
  localparam int LANE_SPAN = ROOM_MAX + 1;
  localparam int SETS = 1 << NUM_THREADS;
  localparam int SUM_W = NUM_W + 2;

  typedef logic [USE_SPAN-1:0] use_span_t;
  typedef logic [LANE_SPAN-1:0] lane_span_t;
  typedef logic [SUM_W-1:0] set_sum_t;

  // bit j set while j more fit within the cap
  function automatic use_span_t left_of(int used, int cap);
    use_span_t fits;
    for (int j = 0; j < USE_SPAN; j++) fits[j] = used + j <= cap;
    return fits;
  endfunction

  num_t       [NUM_THREADS-1:0][NUM_RES-1:0]              whole_used;
  room_t      [NUM_THREADS-1:0]                           whole_lanes;
  logic       [NUM_THREADS-1:0]                           whole_seg;
  use_span_t  [NUM_THREADS-1:0][   SETS-1:0][NUM_RES-1:0] left_d;
  lane_span_t [   SETS-1:0]                               lanes_left_d;
  logic       [   SETS-1:0][  WIDTH-1:0]                  slots_left_d;
  logic       [NUM_THREADS-1:0][   SETS-1:0]              seg_short_d;
  use_span_t  [NUM_THREADS-1:0][NUM_RES-1:0]              left;
  lane_span_t [NUM_THREADS-1:0]                           lanes_left;
  logic       [NUM_THREADS-1:0][  WIDTH-1:0]              slots_left;
  logic       [NUM_THREADS-1:0]                           seg_short;
  logic                                                   first_serial;

  always_comb begin
    for (int u = 0; u < NUM_THREADS; u++) begin
      whole_used[u]  = fit_pre_used[u][fit_count[u]];
      whole_lanes[u] = fit_pre_lanes[u][fit_count[u]];
      whole_seg[u]   = room_t'(fit_count[u]) > tail[u];
    end
  end

  // sets of up to RANKS - 1 threads, by their mask
  always_comb begin
    left_d       = '0;
    lanes_left_d = '0;
    slots_left_d = '0;
    seg_short_d  = '0;
    for (int m = 1; m < SETS; m++) begin
      set_sum_t [NUM_RES-1:0] used;
      int                     lanes;
      int                     count;
      int                     segs;
      used  = '0;
      lanes = 0;
      count = 0;
      segs  = 0;
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (m[u]) begin
          for (int r = 0; r < NUM_RES; r++) used[r] = used[r] + set_sum_t'(whole_used[u][r]);
          lanes += int'(whole_lanes[u]);
          count += int'(fit_count[u]);
          segs += int'(whole_seg[u]);
        end
      end
      for (int j = 0; j < LANE_SPAN; j++) lanes_left_d[m][j] = lanes + j <= WIDTH;
      for (int k = 0; k < WIDTH; k++) slots_left_d[m][k] = count + k < WIDTH;

      for (int t = 0; t < NUM_THREADS; t++) begin
        if (m[t]) continue;
        for (int r = RES_ROB + 1; r < NUM_RES; r++) begin
          logic [GAP_SPAN:0] above;
          above = {pool_room[r] & GAP_SPAN'(reach_room[t][r]), 1'b1};
          left_d[t][m][r] = use_span_t'(above >> used[r]);
        end
        left_d[t][m][RES_CKPT] = left_d[t][m][RES_CKPT] & left_of(int'(used[RES_CKPT]), CKPT_GROUP);
        for (int q = 0; q < NUM_QUEUES; q++) begin
          left_d[t][m][RES_Q0+q] = left_d[t][m][RES_Q0+q] & left_of(int'(used[RES_Q0+q]), INS_MAX);
        end
        seg_short_d[t][m] = 1'b1;
        for (int n = 0; n < RANKS; n++) begin
          if (segs == n) seg_short_d[t][m] = !(segs_free[n] && reach_segs[t][n]);
        end
      end
    end
  end

  // set select, AND-OR over the one-hot set of each thread
  always_comb begin
    left         = '0;
    lanes_left   = '0;
    slots_left   = '0;
    seg_short    = '0;
    first_serial = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int m = 1; m < SETS; m++) begin
        logic pick;
        pick          = precede[t] == NUM_THREADS'(m);
        left[t]       = left[t] | (left_d[t][m] & {$bits(left[t]) {pick}});
        lanes_left[t] = lanes_left[t] | (lanes_left_d[m] & {LANE_SPAN{pick}});
        slots_left[t] = slots_left[t] | (slots_left_d[m] & {WIDTH{pick}});
        seg_short[t]  = seg_short[t] | (seg_short_d[t][m] && pick);
      end
      first_serial = first_serial | (win_dec[t][0].serial && rank0[t]);
    end
  end

  logic [NUM_THREADS-1:0][WIDTH-1:0] take1;
  logic [NUM_THREADS-1:0][WIDTH-1:0] take2;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      take1[t] = fit[t] & shared_ok[t];
      for (int k = 0; k < WIDTH; k++) begin
        logic ok;
        ok = !first_serial && !win_dec[t][0].serial && slots_left[t][k] &&
             lanes_left[t][fit_pre_lanes[t][k+1]];
        for (int r = RES_ROB + 1; r < NUM_RES; r++) begin
          if (!left[t][r][fit_pre_used[t][k+1][r]]) ok = 1'b0;
        end
        if (k >= int'(tail[t]) && seg_short[t]) ok = 1'b0;
        take2[t][k] = ok && take1[t][k];
      end
    end
  end

  // ===========================================================================
  // Picks per thread
  // ===========================================================================
  logic [NUM_THREADS-1:0][WIDTH-1:0] to_b_f;
  logic [NUM_THREADS-1:0][WIDTH-1:0] ckpt_f;
  logic [NUM_THREADS-1:0]            fb_set;
  logic [NUM_THREADS-1:0]            seg_open;

  always_comb begin
    sum_d   = '0;
    segs_d  = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [WIDTH:0] stop;
      take_f[t] = '0;
      if (go[t] && rank0[t]) take_f[t] = take1[t];
      else if (go[t] && ranked[t]) take_f[t] = take2[t];

      // takes of the pick, selected by its end
      stop[0] = !take_f[t][0];
      for (int e = 1; e < WIDTH; e++) stop[e] = take_f[t][e-1] && !take_f[t][e];
      stop[WIDTH] = take_f[t][WIDTH-1];
      lag_d[t] = '0;
      for (int e = 0; e <= WIDTH; e++) begin
        if (stop[e]) lag_d[t] = lag_d[t] | fit_pre_used[t][e];
      end
      seg_open[t] = room_t'(lag_d[t][RES_ROB]) > tail[t];

      for (int r = 0; r < NUM_RES; r++) sum_d[r] = sum_d[r] + lag_d[t][r];
      segs_d = segs_d + num_t'(seg_open[t]);

      to_b_f[t] = fit_to_b[t];
      ckpt_f[t] = fit_ckpt[t] & take_f[t];
      fb_set[t] = |(fit_fallback[t] & take_f[t]);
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
  logic    [NUM_THREADS-1:0][NUM_THREADS-1:0] precede_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q    <= '0;
      precede_q <= '0;
      fence_q   <= '0;
    end else begin
      pick_q    <= take_f;
      precede_q <= precede;
      fence_q   <= ctl.fence;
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
  // Each thread's run starts after the runs taken by the threads ahead of it.
  // The runs are disjoint, so every slot ORs the ops that land on it.
  logic    [WIDTH-1:0] g_valid;
  tid_t    [WIDTH-1:0] g_tid;
  seq_t    [WIDTH-1:0] g_seq;
  uop_t    [WIDTH-1:0] g_uop;
  op_dec_t [WIDTH-1:0] g_dec;
  logic    [WIDTH-1:0] g_to_b;
  logic    [WIDTH-1:0] g_ckpt;

  logic    [NUM_THREADS-1:0][WIDTH-1:0] at;
  seq_t    [NUM_THREADS-1:0][WIDTH-1:0] run_seq;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      set_sum_t offset;
      offset = '0;
      for (int j = 0; j < NUM_THREADS; j++) begin
        if (precede_q[t][j]) offset = offset + set_sum_t'(lag_q[j][RES_ROB]);
      end
      for (int s = 0; s < WIDTH; s++) at[t][s] = offset == set_sum_t'(s);
      for (int k = 0; k < WIDTH; k++) run_seq[t][k] = pick_seq_q[t] + seq_t'(k);
    end
  end

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      g_valid[i] = 1'b0;
      g_tid[i]   = '0;
      g_seq[i]   = '0;
      g_uop[i]   = '0;
      g_dec[i]   = '0;
      g_to_b[i]  = '0;
      g_ckpt[i]  = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int s = 0; s <= i; s++) begin
          if (at[t][s] && pick_q[t][i-s]) begin
            g_valid[i] = 1'b1;
            g_tid[i]   = g_tid[i] | tid_t'(t);
            g_seq[i]   = g_seq[i] | run_seq[t][i-s];
            g_uop[i]   = g_uop[i] | pick_uop_q[t][i-s];
            g_dec[i]   = g_dec[i] | pick_dec_q[t][i-s];
            g_to_b[i]  = g_to_b[i] | pick_to_b_q[t][i-s];
            g_ckpt[i]  = g_ckpt[i] | pick_ckpt_q[t][i-s];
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
      waiting[t] = go[t] && win_valid[t][0] && !(win_dec[t][0].serial && !idle[t]);
      served[t]  = take_f[t][0];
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
  //
  // Staging empties in the cycle after its thread leaves ACTIVE, but the ops
  // it held stay in flight up to the kill that ends the stop. They are
  // counted as staged until that kill or an init pulse, so the thread reports
  // thread state for the whole stop.
  stall_e [NUM_THREADS-1:0]               why;
  stall_e [NUM_THREADS-1:0]               why_q;
  logic   [NUM_THREADS-1:0]               ranked_q;
  logic   [NUM_THREADS-1:0]               eligible_q;
  logic   [NUM_THREADS-1:0]               go_q;
  logic   [NUM_THREADS-1:0]               open_q;
  logic   [NUM_THREADS-1:0]               held_q;
  logic   [NUM_THREADS-1:0]               was_active_q;
  logic   [NUM_THREADS-1:0][STAGED_W-1:0] staged_q;
  logic   [NUM_THREADS-1:0]               stop_staged;
  logic   [NUM_THREADS-1:0]               stop_staged_q;
  logic   [NUM_THREADS-1:0]               fallback_q;
  stall_e [NUM_THREADS-1:0]               stall;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      why_q         <= {NUM_THREADS{STALL_NONE}};
      ranked_q      <= '0;
      eligible_q    <= '0;
      go_q          <= '0;
      open_q        <= '0;
      held_q        <= '0;
      was_active_q  <= '0;
      staged_q      <= '0;
      stop_staged   <= '0;
      stop_staged_q <= '0;
      fallback_q    <= '0;
    end else begin
      why_q         <= why;
      ranked_q      <= ranked;
      eligible_q    <= eligible;
      go_q          <= go;
      open_q        <= open;
      held_q        <= recov_q | recov_qq;
      was_active_q  <= active;
      staged_q      <= staged;
      stop_staged_q <= stop_staged;
      fallback_q    <= fb_set;
      for (int t = 0; t < NUM_THREADS; t++)
        stop_staged[t] <= !active[t] && !kill.valid[t] && !ctl.init[t] &&
                          (staged[t] != '0 || stop_staged[t]);
    end
  end

  // The first op not taken stops at the fit, at the shared room or at the
  // room that the rank 0 thread leaves.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [WIDTH-1:0] taken;
      taken  = (ranked[t] && !rank0[t]) ? take2[t] : take1[t];
      why[t] = fit_reason[t];
      for (int k = 0; k < WIDTH; k++) begin
        if ((k == 0 || taken[k-1]) && !taken[k] && fit[t][k]) begin
          why[t] = shared_ok[t][k] ? STALL_SLOTS : shared_why[t][k];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      stall_e reason;
      num_t   n;
      n = '0;
      for (int k = 0; k < WIDTH; k++) n = n + num_t'(pick_q[t][k]);

      reason = why_q[t];
      if (ranked_q[t] || !eligible_q[t]) begin
        reason = (reason == STALL_NONE) ? STALL_SLOTS : reason;
      end else begin
        reason = STALL_SLOTS;
      end
      if (!was_active_q[t] && (staged_q[t] != '0 || stop_staged_q[t])) stall[t] = STALL_STATE;
      else if (!was_active_q[t]) stall[t] = recov_q[t] ? STALL_RECOV : STALL_EMPTY;
      else if (!go_q[t]) stall[t] = STALL_RECOV;
      else if (staged_q[t] == '0) stall[t] = STALL_EMPTY;
      else if (STAGED_W'(n) == staged_q[t]) stall[t] = STALL_NONE;
      else if (!open_q[t] && held_q[t]) stall[t] = STALL_RECOV;
      else stall[t] = reason;
    end
  end

  assign stat.stall         = stall;
  assign stat.ckpt_fallback = fallback_q;

endmodule
