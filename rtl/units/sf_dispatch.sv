// =============================================================================
// sf_dispatch.sv : resource accounting, allowances and dispatch
// =============================================================================

module sf_dispatch
  import sf_build_pkg::*, sf_pkg::*, sf_thread_sel_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          sf_ts_if.dst             ts,
          sf_rn_if.ds              rn,
          sf_ckpt_if.disp          ckpt,
          sf_regcnt_if.disp        regcnt,
          sf_allow_if.src          allow,
          sf_rob_ds_if.disp        rob_ds,
          sf_iq_ds_if.disp         iq_ds,
          sf_busy_ds_if.disp       busy_ds,
          sf_kill_if.dst           kill,
          sf_ctl_if.unit           ctl,
          sf_stat_if.disp          stat,
    input logic              [1:0] ld_grant,
    input logic              [1:0] st_grant
);

  localparam int SUM_W = CNT_W + $clog2(NUM_THREADS) + 2;
  localparam int CNT_MAX = (1 << CNT_W) - 1;
  localparam int ROOM_W8 = OFF_W + 1;

  typedef logic [NUM_RES-1:0] takes_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [ROOM_W8-1:0] seg_room_t;

  // largest take of one resource by one group
  function automatic int group_take(int r);
    if (r == RES_ROB) return RANKS;
    if (r == RES_CKPT) return CKPT_GROUP;
    if (r >= RES_Q0) return INS_MAX;
    return WIDTH;
  endfunction

  function automatic cnt_t clamp_cnt(sum_t v);
    if (v[SUM_W-1]) return '0;
    if (v > sum_t'(CNT_MAX)) return cnt_t'(CNT_MAX);
    return cnt_t'(v);
  endfunction

  function automatic logic killed(tid_t tid, seq_t seq);
    return kill.valid[tid] && seq_at_or_after(seq, kill.seq[tid]);
  endfunction

  // ===========================================================================
  // Rename pipeline copies
  // ===========================================================================
  // RN1 is the thread select register itself. RN2 and DS keep the takes and
  // steering of their group and drop killed slots as the group advances.
  logic     [WIDTH-1:0] rn1_live;
  takes_t   [WIDTH-1:0] rn1_takes;

  logic     [WIDTH-1:0] rn2_valid_q;
  tid_t     [WIDTH-1:0] rn2_tid_q;
  seq_t     [WIDTH-1:0] rn2_seq_q;
  takes_t   [WIDTH-1:0] rn2_takes_q;
  queue_t   [WIDTH-1:0] rn2_queue_q;
  port_t    [WIDTH-1:0] rn2_port_q;
  logic     [WIDTH-1:0] rn2_live;

  logic     [WIDTH-1:0] ds_valid_q;
  tid_t     [WIDTH-1:0] ds_tid_q;
  seq_t     [WIDTH-1:0] ds_seq_q;
  takes_t   [WIDTH-1:0] ds_takes_q;
  queue_t   [WIDTH-1:0] ds_queue_q;
  port_t    [WIDTH-1:0] ds_port_q;
  logic     [WIDTH-1:0] ds_ckpt_valid_q;
  ckpt_id_t [WIDTH-1:0] ds_ckpt_q;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      rn1_live[i]  = ts.valid[i] && !killed(ts.tid[i], ts.seq[i]);
      rn1_takes[i] = op_takes(op_decode(ts.uop[i]), ts.ckpt[i], ts.queue[i]);
      rn2_live[i]  = rn2_valid_q[i] && !killed(rn2_tid_q[i], rn2_seq_q[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rn2_valid_q <= '0;
      ds_valid_q  <= '0;
    end else begin
      rn2_valid_q <= rn1_live;
      ds_valid_q  <= rn2_live;
    end
  end

  always_ff @(posedge clk) begin
    rn2_tid_q       <= ts.tid;
    rn2_seq_q       <= ts.seq;
    rn2_takes_q     <= rn1_takes;
    rn2_queue_q     <= ts.queue;
    rn2_port_q      <= ts.port;
    ds_tid_q        <= rn2_tid_q;
    ds_seq_q        <= rn2_seq_q;
    ds_takes_q      <= rn2_takes_q;
    ds_queue_q      <= rn2_queue_q;
    ds_port_q       <= rn2_port_q;
    ds_ckpt_valid_q <= ckpt.rn2_valid & rn2_live;
    ds_ckpt_q       <= ckpt.rn2_id;
  end

  // ===========================================================================
  // DS writes
  // ===========================================================================
  logic [WIDTH-1:0] ds_live;

  sf_dispatch_ds u_ds (
      .rn        (rn),
      .rob_ds    (rob_ds),
      .iq_ds     (iq_ds),
      .busy_ds   (busy_ds),
      .kill_valid(kill.valid),
      .kill_seq  (kill.seq),
      .queue     (ds_queue_q),
      .port      (ds_port_q),
      .ckpt_valid(ds_ckpt_valid_q),
      .ckpt      (ds_ckpt_q),
      .live      (ds_live)
  );

  // ===========================================================================
  // Takes not yet in the registered counts
  // ===========================================================================
  num_t [NUM_THREADS-1:0][NUM_RES-1:0] rn1_cnt;
  num_t [NUM_THREADS-1:0][NUM_RES-1:0] rn2_cnt;
  num_t [NUM_THREADS-1:0][NUM_RES-1:0] ds_cnt;
  num_t [NUM_THREADS-1:0]              ds_ops;
  num_t [    NUM_RES-1:0]              rn1_all;

  // The kill of this cycle is left out of the counts, so an op that it hits
  // in RN1, RN2 or DS is counted as held for one more cycle. The stage
  // registers drop it at the end of the cycle, which keeps the kill compare
  // off the headroom path and errs on the safe side. The DS group is counted
  // from this unit's own DS copy rather than from the lanes written, because
  // the lanes come too late for the sums. An eliminated move is then counted
  // in its queue for the one cycle it spends in DS.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [WIDTH-1:0] ds_mine;
      for (int r = 0; r < NUM_RES; r++) begin
        logic [WIDTH-1:0] rn1_mine;
        logic [WIDTH-1:0] rn2_mine;
        for (int i = 0; i < WIDTH; i++) begin
          rn1_mine[i] = ts.valid[i] && ts.tid[i] == tid_t'(t) && rn1_takes[i][r];
          rn2_mine[i] = rn2_valid_q[i] && rn2_tid_q[i] == tid_t'(t) && rn2_takes_q[i][r];
          ds_mine[i]  = ds_valid_q[i] && ds_tid_q[i] == tid_t'(t) && ds_takes_q[i][r];
        end
        rn1_cnt[t][r] = num_t'($countones(rn1_mine));
        rn2_cnt[t][r] = num_t'($countones(rn2_mine));

        // queue entries and credits in DS
        ds_cnt[t][r]  = (r >= RES_LDC) ? num_t'($countones(ds_mine)) : '0;
      end
      for (int i = 0; i < WIDTH; i++) ds_mine[i] = ds_valid_q[i] && ds_tid_q[i] == tid_t'(t);
      ds_ops[t] = num_t'($countones(ds_mine));
    end
    for (int r = 0; r < NUM_RES; r++) begin
      logic [WIDTH-1:0] taken;
      for (int i = 0; i < WIDTH; i++) taken[i] = ts.valid[i] && rn1_takes[i][r];
      rn1_all[r] = num_t'($countones(taken));
    end
  end

  // ===========================================================================
  // Segments
  // ===========================================================================
  // A thread's run takes a new segment when it outgrows the tail segment.
  // The ROB counts cover DS writes of earlier cycles, so the segments of the
  // DS, RN2 and RN1 groups are added here in order.
  seg_room_t [NUM_THREADS-1:0] tail_room;
  cnt_t      [NUM_THREADS-1:0] seg_new_of;
  sum_t                        seg_new;

  always_comb begin
    seg_new = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      seg_room_t room;
      num_t      n;
      cnt_t      segs;
      room = rob_ds.tail_room[t];
      segs = '0;
      for (int g = 0; g < 3; g++) begin
        n = (g == 0) ? ds_ops[t] : (g == 1) ? rn2_cnt[t][RES_ROB] : rn1_cnt[t][RES_ROB];
        if (seg_room_t'(n) > room) begin
          room = room + seg_room_t'(SEG_ENTRIES) - seg_room_t'(n);
          segs = segs + 1'b1;
        end else begin
          room = room - seg_room_t'(n);
        end
      end
      tail_room[t] = room;
      seg_new_of[t] = segs;
      seg_new      = seg_new + sum_t'(segs);
    end
  end

  // ===========================================================================
  // Credit pools
  // ===========================================================================
  // A credit leaves the pool as its op enters RN1 and comes back with a
  // grant, with the queues' returns, or in the cycle after its slot is
  // killed in RN1, RN2 or DS. The kill compare is registered per slot, so
  // that no kill reaches the pool register in its own cycle.
  localparam int STAGES = 3;

  logic [1:0]                   ld_grant_q;
  logic [1:0]                   st_grant_q;
  cnt_t                         ld_free_q;
  cnt_t                         st_free_q;
  cnt_t                         ld_free_d;
  cnt_t                         st_free_d;
  sum_t                         ld_total;
  sum_t                         st_total;
  logic [STAGES-1:0][WIDTH-1:0] ld_back_d;
  logic [STAGES-1:0][WIDTH-1:0] st_back_d;
  logic [STAGES-1:0][WIDTH-1:0] ld_back_q;
  logic [STAGES-1:0][WIDTH-1:0] st_back_q;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      ld_back_d[0][i] = ts.valid[i] && !rn1_live[i] && rn1_takes[i][RES_LDC];
      st_back_d[0][i] = ts.valid[i] && !rn1_live[i] && rn1_takes[i][RES_STC];
      ld_back_d[1][i] = rn2_valid_q[i] && !rn2_live[i] && rn2_takes_q[i][RES_LDC];
      st_back_d[1][i] = rn2_valid_q[i] && !rn2_live[i] && rn2_takes_q[i][RES_STC];
      ld_back_d[2][i] = ds_valid_q[i] && killed(ds_tid_q[i], ds_seq_q[i]) &&
          ds_takes_q[i][RES_LDC];
      st_back_d[2][i] = ds_valid_q[i] && killed(ds_tid_q[i], ds_seq_q[i]) &&
          ds_takes_q[i][RES_STC];
    end
  end

  always_comb begin
    ld_total = sum_t'(ld_free_q) + sum_t'(ld_grant_q[0]) + sum_t'(ld_grant_q[1]) +
         sum_t'(iq_ds.ld_credit_ret) + sum_t'($countones(ld_back_q));
    st_total = sum_t'(st_free_q) + sum_t'(st_grant_q[0]) + sum_t'(st_grant_q[1]) +
         sum_t'(iq_ds.st_credit_ret) + sum_t'($countones(st_back_q));
    ld_total  = ld_total - sum_t'(rn1_all[RES_LDC]);
    st_total  = st_total - sum_t'(rn1_all[RES_STC]);
    ld_free_d = clamp_cnt(ld_total);
    st_free_d = clamp_cnt(st_total);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ld_grant_q <= '0;
      st_grant_q <= '0;
      ld_free_q  <= '0;
      st_free_q  <= '0;
      ld_back_q  <= '0;
      st_back_q  <= '0;
    end else begin
      ld_grant_q <= ld_grant;
      st_grant_q <= st_grant;
      ld_free_q  <= ld_free_d;
      st_free_q  <= st_free_d;
      ld_back_q  <= ld_back_d;
      st_back_q  <= st_back_d;
    end
  end

  // ===========================================================================
  // Occupancy and free units after every group up to RN1
  // ===========================================================================
  // Each occupancy is kept as the unit's count and the small count of takes
  // still in the rename pipeline, and the pools subtract the sum of the
  // small counts, so that no wide adder waits for the pipeline counts.
  localparam int PEND_W = $clog2(3 * WIDTH + 1);
  localparam int PEND_ALL_W = PEND_W + $clog2(NUM_THREADS);

  typedef logic [PEND_W-1:0] pend_t;
  typedef logic [PEND_ALL_W-1:0] pend_all_t;

  cnt_t      [    NUM_RES-1:0][NUM_THREADS-1:0] occ;
  cnt_t      [    NUM_RES-1:0][NUM_THREADS-1:0] occ_base;
  pend_t     [    NUM_RES-1:0][NUM_THREADS-1:0] pend;
  pend_all_t [    NUM_RES-1:0]                  pend_all;
  cnt_t      [    NUM_RES-1:0]                  free;
  logic      [NUM_THREADS-1:0]                  counting;
  logic      [NUM_THREADS-1:0]                  active;

  // units taken in RN1 and RN2, and in DS where the unit count misses them
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pend[RES_ROB][t]  = pend_t'(seg_new_of[t]);
      pend[RES_CKPT][t] = pend_t'(rn1_cnt[t][RES_CKPT]);
      for (int r = RES_IREG; r < NUM_RES; r++) begin
        if (r != RES_CKPT) begin
          pend[r][t] = pend_t'(rn1_cnt[t][r]) + pend_t'(rn2_cnt[t][r]) +
                       ((r >= RES_LDC) ? pend_t'(ds_cnt[t][r]) : '0);
        end
      end
    end

    // The pool sums count the slots directly, without the thread decode.
    pend_all[RES_ROB] = '0;
    for (int r = RES_IREG; r < NUM_RES; r++) begin
      logic [3*WIDTH-1:0] taken;
      taken = '0;
      for (int i = 0; i < WIDTH; i++) begin
        taken[i] = ts.valid[i] && rn1_takes[i][r];
        if (r != RES_CKPT) taken[WIDTH+i] = rn2_valid_q[i] && rn2_takes_q[i][r];
        if (r >= RES_LDC) taken[2*WIDTH+i] = ds_valid_q[i] && ds_takes_q[i][r];
      end
      pend_all[r] = pend_all_t'($countones(taken));
    end
  end

  always_comb begin
    sum_t holding;
    sum_t int_held;
    sum_t fp_held;
    sum_t int_spec;
    sum_t fp_spec;
    sum_t int_real;
    sum_t fp_real;

    holding  = '0;
    int_held = '0;
    fp_held  = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      counting[t] = (ctl.state[t] == TS_ACTIVE) || (ctl.state[t] == TS_STOPPING);
      active[t]   = (ctl.state[t] == TS_ACTIVE);
      holding     = holding + sum_t'(ctl.state[t] != TS_OFFLINE);
      int_held    = int_held + sum_t'(regcnt.int_occ[t]);
      fp_held     = fp_held + sum_t'(regcnt.fp_occ[t]);

      occ_base[RES_ROB][t]  = rob_ds.seg_occ[t];
      occ_base[RES_IREG][t] = regcnt.int_occ[t];
      occ_base[RES_FREG][t] = regcnt.fp_occ[t];
      occ_base[RES_CKPT][t] = ckpt.occ[t];
      occ_base[RES_LDC][t]  = rob_ds.ld_occ[t];
      occ_base[RES_STC][t]  = rob_ds.st_occ[t];
      for (int q = 0; q < NUM_QUEUES; q++) occ_base[RES_Q0+q][t] = iq_ds.occ[q][t];
      for (int r = 0; r < NUM_RES; r++) begin
        occ[r][t] = clamp_cnt(sum_t'(occ_base[r][t]) + sum_t'(pend[r][t]));
      end
    end

    // The speculative pools leave room for every online or parked thread's
    // committed mappings at their largest. Eliminated moves can keep
    // registers out of the free lists after their counts are given back, so
    // the real free count less the pops still owed caps the pool as well.
    // The smaller pool is chosen from registered counts, and the pops still
    // owed come off it last.
    int_spec = sum_t'(INT_PREGS - 1) - holding * sum_t'(NUM_AREGS - 1) - int_held;
    fp_spec  = sum_t'(FP_PREGS - 1) - holding * sum_t'(NUM_AREGS) - fp_held;
    int_real = sum_t'(regcnt.int_free);
    fp_real  = sum_t'(regcnt.fp_free);

    free[RES_ROB]  = clamp_cnt(sum_t'(rob_ds.seg_free) - seg_new);
    free[RES_IREG] = clamp_cnt(((int_spec < int_real) ? int_spec : int_real) -
                               sum_t'(pend_all[RES_IREG]));
    free[RES_FREG] = clamp_cnt(((fp_spec < fp_real) ? fp_spec : fp_real) -
                               sum_t'(pend_all[RES_FREG]));
    free[RES_CKPT] = clamp_cnt(sum_t'(ckpt.free_cnt) - sum_t'(pend_all[RES_CKPT]));
    free[RES_LDC]  = clamp_cnt(sum_t'(ld_free_q) - sum_t'(rn1_all[RES_LDC]));
    free[RES_STC]  = clamp_cnt(sum_t'(st_free_q) - sum_t'(rn1_all[RES_STC]));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      free[RES_Q0+q] = clamp_cnt(sum_t'(iq_ds.free_cnt[q]) - sum_t'(pend_all[RES_Q0+q]));
    end
  end

  // ===========================================================================
  // Integer queues under a fence
  // ===========================================================================
  // A fenced ALU port leaves its queue one port, and the ops already steered
  // there would swamp it while the two ports of the other queue had room.
  // While the other queue keeps two open ports, each thread's limit in the
  // fenced queue is therefore halved, no lower than its reserve, and ALU ops
  // go to the other queue first.
  logic [NUM_QUEUES-1:0] one_open;
  logic [NUM_QUEUES-1:0] halved;

  always_comb begin
    one_open = '0;
    halved   = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q == Q_INT_A || q == Q_INT_B) begin
        one_open[q] = (Q_PORTS[q] == 1);
        if (Q_PORTS[q] == 2) one_open[q] = ctl.fence[Q_PORT0[q]] || ctl.fence[Q_PORT0[q]+1];
      end
    end
    halved[Q_INT_A] = (Q_PORTS[Q_INT_A] == 2) && one_open[Q_INT_A] && !one_open[Q_INT_B];
    halved[Q_INT_B] = (Q_PORTS[Q_INT_B] == 2) && one_open[Q_INT_B] && !one_open[Q_INT_A];
  end

  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] room_limit;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        room_limit[t][r] = ctl.limit[t][r];
        if (r >= RES_Q0 && halved[r-RES_Q0]) begin
          room_limit[t][r] = ctl.limit[t][r] >> 1;
          if (room_limit[t][r] < ctl.reserve[t][r]) room_limit[t][r] = ctl.reserve[t][r];
        end
      end
    end
  end

  // ===========================================================================
  // Partitions
  // ===========================================================================
  cnt_t [NUM_RES-1:0][NUM_THREADS-1:0] part;
  cnt_t [NUM_RES-1:0][NUM_THREADS-1:0] part_reach;

  for (genvar r = 0; r < NUM_RES; r++) begin : g_part
    cnt_t [NUM_THREADS-1:0] limit;
    cnt_t [NUM_THREADS-1:0] reserve;

    always_comb begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        limit[t]   = room_limit[t][r];
        reserve[t] = ctl.reserve[t][r];
      end
    end

    sf_partition #(
        .GUARD(group_take(r))
    ) u_part (
        .clk     (clk),
        .rst_n   (rst_n),
        .occ_base(occ_base[r]),
        .pend    (pend[r]),
        .free    (free[r]),
        .limit   (limit),
        .reserve (reserve),
        .counting(counting),
        .active  (active),
        .head    (part[r]),
        .reach   (part_reach[r])
    );
  end

  // ===========================================================================
  // Allowance register
  // ===========================================================================
  // The partitions take a cycle behind the occupancy sums, so the tail room
  // and the pools are delayed by as much to go out with the allowances. The
  // ROB headroom goes out in entries (the tail room plus whole segments),
  // and the ROB reach in segments.
  cnt_t      [NUM_THREADS-1:0][NUM_RES-1:0] allow_d;
  cnt_t      [NUM_THREADS-1:0][NUM_RES-1:0] allow_q;
  cnt_t      [NUM_THREADS-1:0][NUM_RES-1:0] reach_d;
  cnt_t      [NUM_THREADS-1:0][NUM_RES-1:0] reach_q;
  seg_room_t [NUM_THREADS-1:0]              tail_sum_q;
  seg_room_t [NUM_THREADS-1:0]              tail_q;
  cnt_t      [    NUM_RES-1:0]              pool_sum_q;
  cnt_t      [    NUM_RES-1:0]              pool_q;
  logic                                     int_b_first_q;
  cnt_t      [NUM_THREADS-1:0][NUM_RES-1:0] occ_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        allow_d[t][r] = part[r][t];
        reach_d[t][r] = part_reach[r][t];
      end
      allow_d[t][RES_ROB] = active[t] ?
          clamp_cnt(sum_t'(tail_sum_q[t]) + sum_t'(part[RES_ROB][t]) * sum_t'(SEG_ENTRIES)) : '0;
      reach_d[t][RES_ROB] = active[t] ? part_reach[RES_ROB][t] : '0;
    end
  end

  // Integer queue with fewer entries in use per port, INT_A on a tie. A
  // queue with halved limits counts one port. The queues have one or two
  // ports, so the cross products are shifts.
  sum_t int_a_used;
  sum_t int_b_used;
  logic int_b_first;

  always_comb begin
    int_a_used = sum_t'(Q_ENTRIES[Q_INT_A]) - sum_t'(free[RES_Q0+Q_INT_A]);
    int_b_used = sum_t'(Q_ENTRIES[Q_INT_B]) - sum_t'(free[RES_Q0+Q_INT_B]);
    if (Q_PORTS[Q_INT_B] == 2 && !halved[Q_INT_B]) int_a_used = int_a_used <<< 1;
    if (Q_PORTS[Q_INT_A] == 2 && !halved[Q_INT_A]) int_b_used = int_b_used <<< 1;
    int_b_first = int_b_used < int_a_used;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allow_q       <= '0;
      reach_q       <= '0;
      tail_sum_q    <= '0;
      tail_q        <= '0;
      pool_sum_q    <= '0;
      pool_q        <= '0;
      int_b_first_q <= 1'b0;
      occ_q         <= '0;
    end else begin
      allow_q       <= allow_d;
      reach_q       <= reach_d;
      tail_sum_q    <= tail_room;
      tail_q        <= tail_sum_q;
      pool_sum_q    <= free;
      pool_q        <= pool_sum_q;
      int_b_first_q <= int_b_first;
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int r = 0; r < NUM_RES; r++) occ_q[t][r] <= occ[r][t];
      end
    end
  end

  assign allow.allow       = allow_q;
  assign allow.reach       = reach_q;
  assign allow.tail_room   = tail_q;
  assign allow.pool        = pool_q;
  assign allow.int_b_first = int_b_first_q;

  // ===========================================================================
  // Status
  // ===========================================================================
  logic [NUM_THREADS-1:0][SLOT_W:0] renamed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      renamed_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic [SLOT_W:0] n;
        n = '0;
        for (int i = 0; i < WIDTH; i++) begin
          if (ds_live[i] && rn.tid[i] == tid_t'(t)) n = n + 1'b1;
        end
        renamed_q[t] <= n;
      end
    end
  end

  assign stat.renamed = renamed_q;
  assign stat.occ     = occ_q;
  assign stat.int_free = regcnt.int_free;
  assign stat.fp_free  = regcnt.fp_free;

endmodule
