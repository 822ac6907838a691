// =============================================================================
// sf_rob_order_fv.sv : retire order and thread isolation of sf_rob
// =============================================================================

module sf_rob_order_fv
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES
) (
    input logic                                 clk,
    input logic                                 rst_n,

    // dispatch lanes
    input logic      [      WIDTH-1:0]          ds_valid,
    input tid_t      [      WIDTH-1:0]          ds_tid,
    input logic      [      WIDTH-1:0]          ds_branch,
    input areg_t     [      WIDTH-1:0]          ds_adst,
    input ptag_t     [      WIDTH-1:0]          ds_pdst,
    input preg_t     [      WIDTH-1:0]          ds_pold,
    input logic      [      WIDTH-1:0]          ds_alloc,
    input logic      [      WIDTH-1:0]          ds_done,
    input logic      [      WIDTH-1:0]          ds_serial,
    input brtag_t    [      WIDTH-1:0]          ds_br_tag,

    // completions
    input logic      [  NUM_PORTS-1:0]          wb_valid,
    input rob_id_t   [  NUM_PORTS-1:0]          wb_rob,
    input logic      [  NUM_PORTS-1:0]          wb_exc,
    input cause_t    [  NUM_PORTS-1:0]          wb_cause,
    input logic      [NUM_BR_PORTS-1:0]         br_valid,
    input rob_id_t   [NUM_BR_PORTS-1:0]         br_rob,
    input logic      [NUM_BR_PORTS-1:0]         br_mispredict,

    // thread control
    input logic      [NUM_THREADS-1:0]          irq_req,
    input logic      [NUM_THREADS-1:0]          mode_allows,
    input logic      [NUM_THREADS-1:0]          room,
    input logic      [NUM_THREADS-1:0]          park_req,
    input logic      [NUM_THREADS-1:0]          offline_req,
    input logic      [NUM_THREADS-1:0]          flush_mode,
    input logic      [NUM_THREADS-1:0][1:0]     drain_bound
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Buses
  // ---------------------------------------------------------------------------
  sf_rob_ds_if  rob_ds ();
  sf_release_if release_bus ();
  sf_recov_if   recov ();
  sf_kill_if    kill ();
  sf_thr_if     thr ();
  sf_ctl_if     ctl ();
  sf_stat_if    stat ();

  logic       [      WIDTH-1:0] rt_valid;
  retire_t    [      WIDTH-1:0] rt;
  logic       [NUM_THREADS-1:0] trap_valid;
  trap_kind_e [NUM_THREADS-1:0] trap_kind;
  cause_t     [NUM_THREADS-1:0] trap_cause;
  seq_t       [NUM_THREADS-1:0] trap_seq;
  brtag_t     [NUM_THREADS-1:0] trap_brtag;
  logic       [NUM_THREADS-1:0] irq_ack;

  // ---------------------------------------------------------------------------
  // Thread control as the configuration unit runs it
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    logic stable;

    sf_cfg_thread #(
        .BOUND_W     (2),
        .RESET_ACTIVE(t == 0)
    ) u_thread (
        .clk         (clk),
        .rst_n       (rst_n),
        .mode_allows (mode_allows[t]),
        .room        (room[t]),
        .park_req    (park_req[t]),
        .offline_req (offline_req[t]),
        .flush_mode  (flush_mode[t]),
        .drain_bound (drain_bound[t]),
        .idle        (thr.idle[t]),
        .flush_ack   (thr.flush_ack[t]),
        .release_done(thr.release_done[t]),
        .flush_req   (thr.flush_req[t]),
        .flush_report(thr.flush_report[t]),
        .release_req (thr.release_req[t]),
        .state       (ctl.state[t]),
        .init        (ctl.init[t]),
        .stable      (stable)
    );
  end

  assign ctl.weight        = '0;
  assign ctl.starve_bound  = '0;
  assign ctl.limit         = '0;
  assign ctl.reserve       = '0;
  assign ctl.fence         = '0;
  assign ctl.replay_thresh = '0;

  // ---------------------------------------------------------------------------
  // Numbering of the dispatched ops
  // ---------------------------------------------------------------------------
  // Ops are numbered as they dispatch, which is the front end's numbering
  // with the ops dropped before DS left out. A kill renumbers from its
  // sequence number and an init from zero.
  seq_t [NUM_THREADS-1:0] next_q;
  seq_t [NUM_THREADS-1:0] oldest_q;
  seq_t [      WIDTH-1:0] ds_seq;
  int                     ds_count [NUM_THREADS];

  always_comb begin
    seq_t next [NUM_THREADS];
    for (int t = 0; t < NUM_THREADS; t++) begin
      next[t]     = next_q[t];
      ds_count[t] = 0;
    end
    for (int i = 0; i < WIDTH; i++) begin
      ds_seq[i] = next[ds_tid[i]];
      if (ds_valid[i]) begin
        next[ds_tid[i]]     = next[ds_tid[i]] + 1'b1;
        ds_count[ds_tid[i]] = ds_count[ds_tid[i]] + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q   <= '0;
      oldest_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        next_q[t] <= next_q[t] + seq_t'(ds_count[t]);
        if (kill.valid[t]) next_q[t] <= kill.seq[t];
        if (ctl.init[t]) begin
          next_q[t]   <= '0;
          oldest_q[t] <= '0;
        end
      end
      for (int i = 0; i < WIDTH; i++) begin
        if (rt_valid[i] && !ctl.init[rt[i].tid]) oldest_q[rt[i].tid] <= rt[i].seq + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch contract
  // ---------------------------------------------------------------------------
  // An op dispatches three cycles after thread select picked it, which it
  // does only for an active thread that is not held. A kill in between drops
  // it before DS, and one in the DS cycle lets it in killed. Dispatch takes
  // no more room than the registered tail room and free segments give, and
  // keeps a thread's ops within half the sequence space.
  logic [NUM_THREADS-1:0] pickable;
  logic [NUM_THREADS-1:0] pick_q1;
  logic [NUM_THREADS-1:0] pick_q2;
  logic [NUM_THREADS-1:0] pick_q3;
  logic [NUM_THREADS-1:0] kill_q1;
  logic [NUM_THREADS-1:0] kill_q2;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_pick
    assign pickable[t] = ctl.state[t] == TS_ACTIVE && !recov.hold[t] && !kill.valid[t];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q1 <= '0;
      pick_q2 <= '0;
      pick_q3 <= '0;
      kill_q1 <= '0;
      kill_q2 <= '0;
    end else begin
      pick_q1 <= pickable;
      pick_q2 <= pick_q1;
      pick_q3 <= pick_q2;
      kill_q1 <= kill.valid;
      kill_q2 <= kill_q1;
    end
  end

  always_comb begin
    int fresh;
    fresh = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (ds_count[t] != 0) begin
        assume (pick_q3[t] && !kill_q1[t] && !kill_q2[t]);
        assume (ds_count[t] <= int'(rob_ds.tail_room[t]) + SEG_ENTRIES);
        assume (int'(seq_t'(next_q[t] - oldest_q[t])) + ds_count[t] < 2 ** (SEQ_W - 1) - 1);
        if (ds_count[t] > int'(rob_ds.tail_room[t])) fresh++;
      end
    end
    assume (fresh <= int'(rob_ds.seg_free));
    if (!rst_n) assume (ds_valid == '0);
  end

  // Branches complete only through their resolution
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      rob_ds.valid[i]      = ds_valid[i];
      rob_ds.tid[i]        = ds_tid[i];
      rob_ds.seq[i]        = ds_seq[i];
      rob_ds.cls[i]        = ds_branch[i] ? OC_BRANCH : OC_ALU;
      rob_ds.adst[i]       = ds_adst[i];
      rob_ds.pdst[i]       = ds_pdst[i];
      rob_ds.pold[i]       = ds_pold[i];
      rob_ds.alloc[i]      = ds_alloc[i];
      rob_ds.done[i]       = ds_done[i] && !ds_branch[i];
      rob_ds.two_halves[i] = 1'b0;
      rob_ds.ckpt_valid[i] = 1'b0;
      rob_ds.ckpt[i]       = '0;
      rob_ds.br_tag[i]     = ds_br_tag[i];
      rob_ds.serial[i]     = ds_serial[i] && !ds_branch[i];
    end
  end

  // Lanes are accepted as they dispatch, except in a kill or init cycle
  logic   [NUM_THREADS-1:0][WIDTH-1:0] acc_valid;
  brtag_t [NUM_THREADS-1:0][WIDTH-1:0] acc_br_tag;

  always_comb begin
    acc_valid  = '0;
    acc_br_tag = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int lane;
      lane = 0;
      for (int i = 0; i < WIDTH; i++) begin
        if (ds_valid[i] && ds_tid[i] == tid_t'(t) && !kill.valid[t] && !ctl.init[t]) begin
          acc_valid[t][lane]  = 1'b1;
          acc_br_tag[t][lane] = ds_br_tag[i];
          lane++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion contract
  // ---------------------------------------------------------------------------
  // A shadow of the entries lets completions name only ops that were
  // dispatched in an earlier cycle, are neither killed nor retired, and have
  // not completed yet. A branch completes through its resolution only.
  logic [ENTRIES-1:0] live_q;
  logic [ENTRIES-1:0] done_q;
  logic [ENTRIES-1:0] branch_q;
  tid_t [ENTRIES-1:0] tid_q;
  seq_t [ENTRIES-1:0] seq_q;
  logic [ENTRIES-1:0] live_d;
  logic [ENTRIES-1:0] done_d;

  function automatic logic killed(tid_t t, seq_t s);
    return kill.valid[t] && seq_at_or_after(s, kill.seq[t]);
  endfunction

  always_comb begin
    live_d = live_q;
    done_d = done_q;
    for (int e = 0; e < ENTRIES; e++) begin
      if (killed(tid_q[e], seq_q[e]) || ctl.init[tid_q[e]]) live_d[e] = 1'b0;
      for (int i = 0; i < WIDTH; i++) begin
        if (rt_valid[i] && rt[i].tid == tid_q[e] && rt[i].seq == seq_q[e]) live_d[e] = 1'b0;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wb_valid[p]) done_d[wb_rob[p]] = 1'b1;
    end
    for (int q = 0; q < NUM_BR_PORTS; q++) begin
      if (br_valid[q]) done_d[br_rob[q]] = 1'b1;
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_valid[i]) begin
        live_d[rob_ds.rob_id[i]] = !killed(ds_tid[i], ds_seq[i]);
        done_d[rob_ds.rob_id[i]] = rob_ds.done[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      done_q <= '0;
    end else begin
      live_q <= live_d;
      done_q <= done_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_valid[i]) begin
        branch_q[rob_ds.rob_id[i]] <= ds_branch[i];
        tid_q[rob_ds.rob_id[i]]    <= ds_tid[i];
        seq_q[rob_ds.rob_id[i]]    <= ds_seq[i];
      end
    end
  end

  // Two writeback lanes are enough to complete two ops a cycle, and the
  // others are held low to keep the proof small.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p >= 2) assume (!wb_valid[p]);
      if (wb_valid[p]) begin
        assume (live_q[wb_rob[p]] && !done_q[wb_rob[p]] && !branch_q[wb_rob[p]]);
        assume (!killed(tid_q[wb_rob[p]], seq_q[wb_rob[p]]));
        for (int r = 0; r < p; r++) assume (!wb_valid[r] || wb_rob[r] != wb_rob[p]);
      end
    end
    for (int q = 0; q < NUM_BR_PORTS; q++) begin
      if (br_valid[q]) begin
        assume (live_q[br_rob[q]] && !done_q[br_rob[q]] && branch_q[br_rob[q]]);
        assume (!killed(tid_q[br_rob[q]], seq_q[br_rob[q]]));
        for (int r = 0; r < q; r++) assume (!br_valid[r] || br_rob[r] != br_rob[q]);
      end
    end
  end

  tid_t    [  NUM_PORTS-1:0] wb_tid;
  tid_t    [NUM_BR_PORTS-1:0] br_tid;
  seq_t    [NUM_BR_PORTS-1:0] br_seq;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) wb_tid[p] = tid_q[wb_rob[p]];
    for (int q = 0; q < NUM_BR_PORTS; q++) begin
      br_tid[q] = tid_q[br_rob[q]];
      br_seq[q] = seq_q[br_rob[q]];
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------
  sf_rob u_rob (
      .clk          (clk),
      .rst_n        (rst_n),
      .rob_ds       (rob_ds.rob),
      .release_bus  (release_bus.rob),
      .recov        (recov.rob),
      .kill         (kill.src),
      .thr          (thr.rob),
      .ctl          (ctl.unit),
      .stat         (stat.rob),
      .acc_valid    (acc_valid),
      .acc_br_tag   (acc_br_tag),
      .wb_valid     (wb_valid),
      .wb_tid       (wb_tid),
      .wb_rob       (wb_rob),
      .wb_exc       (wb_exc),
      .wb_cause     (wb_cause),
      .wb_fflags    ('0),
      .ld_resp_valid('0),
      .ld_resp_kind ({NUM_LD_PORTS{LR_HIT}}),
      .ld_resp_tid  ('0),
      .ld_resp_rob  ('0),
      .ld_resp_exc  ('0),
      .ld_resp_cause('0),
      .refill_valid ('0),
      .refill_tid   ('0),
      .refill_rob   ('0),
      .refill_exc   ('0),
      .refill_cause ('0),
      .br_valid     (br_valid),
      .br_tid       (br_tid),
      .br_seq       (br_seq),
      .br_rob       (br_rob),
      .br_ckpt_valid('0),
      .br_ckpt      ('0),
      .br_mispredict(br_mispredict),
      .rt_valid     (rt_valid),
      .rt           (rt),
      .trap_valid   (trap_valid),
      .trap_kind    (trap_kind),
      .trap_cause   (trap_cause),
      .trap_seq     (trap_seq),
      .trap_brtag   (trap_brtag),
      .irq_req      (irq_req),
      .irq_ack      (irq_ack)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  sf_rob_prop_chk u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .rt_valid  (rt_valid),
      .rt        (rt),
      .init      (ctl.init),
      .kill_valid(kill.valid),
      .kill_seq  (kill.seq)
  );

  sf_rob_thread_prop_chk u_thread_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .ds_valid   (rob_ds.valid),
      .ds_tid     (rob_ds.tid),
      .ds_seq     (rob_ds.seq),
      .ds_cls     (rob_ds.cls),
      .ds_adst    (rob_ds.adst),
      .ds_pdst    (rob_ds.pdst),
      .ds_br_tag  (rob_ds.br_tag),
      .ds_rob     (rob_ds.rob_id),
      .kill_valid (kill.valid),
      .kill_seq   (kill.seq),
      .init       (ctl.init),
      .hold       (recov.hold),
      .release_req(thr.release_req),
      .state      (ctl.state),
      .idle       (thr.idle),
      .rt_valid   (rt_valid),
      .rt         (rt),
      .seg_occ    (rob_ds.seg_occ),
      .tail_room  (rob_ds.tail_room),
      .ld_occ     (rob_ds.ld_occ),
      .st_occ     (rob_ds.st_occ)
  );

  // ---------------------------------------------------------------------------
  // Reach of the proof
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] killed_q;
  logic [NUM_THREADS-1:0] restarted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      killed_q    <= '0;
      restarted_q <= '0;
    end else begin
      killed_q    <= killed_q | kill.valid;
      restarted_q <= restarted_q | ctl.init;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (rt_valid[0] && killed_q[rt[0].tid]);
      cover (rt_valid[0] && kill.valid[tid_t'(~rt[0].tid)]);
      cover (rt_valid[0] && restarted_q[rt[0].tid]);
      cover (rt_valid[0] && rt_valid[1] && rt[0].tid != rt[1].tid);
      cover (!u_thread_prop.active[1] && u_thread_prop.active_q[1] == '0 && kill.valid[0]);
    end
  end

endmodule
