// =============================================================================
// tb_rob.sv : reorder buffer unit testbench with its own reference model
// =============================================================================

module tb_rob;
  import sf_build_pkg::*;
  import sf_pkg::*;
  import rob_tb_pkg::*;

  localparam int T_N = NUM_THREADS;
  localparam int W = WIDTH;
  localparam int NB = NUM_BR_PORTS;
  localparam int NL = NUM_LD_PORTS;
  localparam int NP = NUM_PORTS;
  localparam int HIST = 16;
  localparam int BR_CAP = 32;
  localparam int LANE_TURN = 4;
  localparam int RELEASE_LAG = 2;
  localparam int DS_TO_RT1 = 2;
  localparam int RETIRE_BOUND = 16;
  localparam int KILL_TO_WALK = 2;
  localparam int NPREG = (INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  sf_rob_ds_if rob_ds ();
  sf_release_if release_bus ();
  sf_recov_if recov ();
  sf_kill_if kill ();
  sf_thr_if thr ();
  sf_ctl_if ctl ();
  sf_stat_if stat ();

  logic       [ NP-1:0]            wb_valid;
  tid_t       [ NP-1:0]            wb_tid;
  rob_id_t    [ NP-1:0]            wb_rob;
  logic       [ NP-1:0]            wb_exc;
  cause_t     [ NP-1:0]            wb_cause;
  fflags_t    [ NP-1:0]            wb_fflags;
  logic       [ NL-1:0]            ld_resp_valid;
  ld_resp_e   [ NL-1:0]            ld_resp_kind;
  tid_t       [ NL-1:0]            ld_resp_tid;
  rob_id_t    [ NL-1:0]            ld_resp_rob;
  logic       [ NL-1:0]            ld_resp_exc;
  cause_t     [ NL-1:0]            ld_resp_cause;
  logic       [ NL-1:0]            refill_valid;
  tid_t       [ NL-1:0]            refill_tid;
  rob_id_t    [ NL-1:0]            refill_rob;
  logic       [ NL-1:0]            refill_exc;
  cause_t     [ NL-1:0]            refill_cause;
  logic       [ NB-1:0]            br_valid;
  tid_t       [ NB-1:0]            br_tid;
  seq_t       [ NB-1:0]            br_seq;
  rob_id_t    [ NB-1:0]            br_rob;
  logic       [ NB-1:0]            br_ckpt_valid;
  ckpt_id_t   [ NB-1:0]            br_ckpt;
  logic       [ NB-1:0]            br_mispredict;
  logic       [  W-1:0]            rt_valid;
  retire_t    [  W-1:0]            rt;
  logic       [T_N-1:0]            trap_valid;
  trap_kind_e [T_N-1:0]            trap_kind;
  cause_t     [T_N-1:0]            trap_cause;
  seq_t       [T_N-1:0]            trap_seq;
  brtag_t     [T_N-1:0]            trap_brtag;
  logic       [T_N-1:0]            irq_req;
  logic       [T_N-1:0]            irq_ack;

  // Ops are accepted at the engine input in the cycle they are dispatched
  logic       [T_N-1:0][WIDTH-1:0] acc_valid;
  brtag_t     [T_N-1:0][WIDTH-1:0] acc_br_tag;

  always_comb begin
    int lane[T_N];
    acc_valid  = '0;
    acc_br_tag = '0;
    for (int t = 0; t < T_N; t++) lane[t] = 0;
    for (int i = 0; i < WIDTH; i++) begin
      if (rob_ds.valid[i]) begin
        acc_valid[rob_ds.tid[i]][lane[rob_ds.tid[i]]]  = 1'b1;
        acc_br_tag[rob_ds.tid[i]][lane[rob_ds.tid[i]]] = rob_ds.br_tag[i];
        lane[rob_ds.tid[i]]++;
      end
    end
  end

  sf_rob dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_valid    (acc_valid),
      .acc_br_tag   (acc_br_tag),
      .rob_ds       (rob_ds.rob),
      .release_bus  (release_bus.rob),
      .recov        (recov.rob),
      .kill         (kill.src),
      .thr          (thr.rob),
      .ctl          (ctl.unit),
      .stat         (stat.rob),
      .wb_valid     (wb_valid),
      .wb_tid       (wb_tid),
      .wb_rob       (wb_rob),
      .wb_exc       (wb_exc),
      .wb_cause     (wb_cause),
      .wb_fflags    (wb_fflags),
      .ld_resp_valid(ld_resp_valid),
      .ld_resp_kind (ld_resp_kind),
      .ld_resp_tid  (ld_resp_tid),
      .ld_resp_rob  (ld_resp_rob),
      .ld_resp_exc  (ld_resp_exc),
      .ld_resp_cause(ld_resp_cause),
      .refill_valid (refill_valid),
      .refill_tid   (refill_tid),
      .refill_rob   (refill_rob),
      .refill_exc   (refill_exc),
      .refill_cause (refill_cause),
      .br_valid     (br_valid),
      .br_tid       (br_tid),
      .br_seq       (br_seq),
      .br_rob       (br_rob),
      .br_ckpt_valid(br_ckpt_valid),
      .br_ckpt      (br_ckpt),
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
  // Test settings
  // ---------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;
  int          run_cycles;
  Rng          rng;
  int          errors;
  int          cyc;

  // traffic knobs, per mille
  int          p_mispredict;
  int          p_ckpt;
  int          p_exc;
  int          p_irq;
  int          p_flush;
  int          p_stale;
  int          p_long;
  bit          traffic_on;
  bit          quiet           [T_N];

  // statistics
  int          n_retired;
  int          n_kills;
  int          n_kill_in_walk;
  int          n_kill_in_undo;
  int          n_undo_writes;
  int          n_walk_rel;
  int          n_wide_in_walk;
  int          n_full_due;
  int          n_turn_short;
  int          worst_wait;
  int          n_traps;
  int          n_stale;
  int          n_table_checks;
  int          n_commit_checks;
  int          n_reuse;
  int          n_branch_kills;
  int          n_room_holds;
  int          n_walk_timed;
  int          first_walk = 1 << 30;
  int          last_kill       [T_N];
  int          n_idle_checks;
  int          n_rooms_offered;
  int          n_gated_kills;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cyc, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // Op bookkeeping
  // ---------------------------------------------------------------------------
  int            next_uid;
  RobOp          live        [        T_N] [          $];
  RobOp          ts_grp      [          $];
  RobOp          rn1_grp     [          $];
  RobOp          rn2_grp     [          $];
  RobOp          ds_grp      [          $];
  seq_t          gen_seq     [        T_N];
  RobOp          script      [        T_N] [          $];
  bit            scripted    [        T_N];
  RobOp          retired_log [        T_N] [          $];

  // position of the last op written per thread and sequence number
  rob_id_t       last_rob    [        T_N] [int];

  // ---------------------------------------------------------------------------
  // Register files, reference counts and free pools
  // ---------------------------------------------------------------------------
  int            refcnt      [          2] [      NPREG];
  int            free_int    [          $];
  int            free_fp     [          $];
  int            reserved    [          2];
  int            back_int    [          $];
  int            back_fp     [          $];

  // releases the walker still owes, and in-flight count decrements
  int            owe_rel     [int];
  int            owe_occ     [        T_N] [          2];

  // Killed entries that the walker has not cleared yet, by ROB entry, and the
  // threads of the killed ops whose registers it still has to release
  RobOp          owed_ent    [int];
  int            owe_rel_tid [int]         [          $];
  int            owe_rel_thr [        T_N];

  // Retire releases and count decrements still due. Either can come on any
  // lane, from the retire report up to RELEASE_LAG cycles after it.
  typedef struct {
    ptag_t tag;
    int    tid;
    int    fp;
    seq_t  seq;
    int    last;
  } due_t;
  due_t          rel_due     [          $];
  due_t          occ_due     [          $];

  // ---------------------------------------------------------------------------
  // Alias tables (speculative as rename holds it, committed model),
  // checkpoints
  // ---------------------------------------------------------------------------
  preg_t         spec        [        T_N] [MAP_ENTRIES];
  preg_t         cmt         [        T_N] [MAP_ENTRIES];
  bit            ck_valid    [      CKPTS];
  int            ck_tid      [      CKPTS];
  seq_t          ck_seq      [      CKPTS];
  bit            ck_taken    [      CKPTS];
  bit            ck_restore  [      CKPTS];
  preg_t         ck_map      [      CKPTS] [MAP_ENTRIES];
  int            restore_tid;
  bit            restore_due;
  preg_t         restore_map [MAP_ENTRIES];

  // oldest unresolved branch without a checkpoint, per thread
  RobOp          nockpt_open [        T_N] [          $];

  // ---------------------------------------------------------------------------
  // Completion schedule
  // ---------------------------------------------------------------------------
  CplEvent       due         [int]         [          $];

  // ---------------------------------------------------------------------------
  // History of the last cycles for the model
  // ---------------------------------------------------------------------------
  logic          h_kill_v    [       HIST] [        T_N];
  seq_t          h_kill_s    [       HIST] [        T_N];
  logic          h_irq       [       HIST] [        T_N];
  logic          h_walk      [       HIST];
  logic          h_busy      [       HIST];
  logic          h_flush     [       HIST] [        T_N];
  logic          h_report    [       HIST] [        T_N];
  thread_state_e h_state     [       HIST] [        T_N];
  logic          h_br_v      [       HIST] [         NB];
  RobOp          h_br_op     [       HIST] [         NB];
  seq_t          h_br_seq    [       HIST] [         NB];
  logic          h_res_v     [       HIST] [         NB];
  logic          h_block     [       HIST] [        T_N];
  logic          h_hold      [       HIST] [        T_N];

  // model acknowledge state
  logic          m_irq_ack   [        T_N];
  logic          m_flush_ack [        T_N];
  logic          m_flush_late[        T_N];

  // ---------------------------------------------------------------------------
  // Small helpers
  // ---------------------------------------------------------------------------
  function automatic int hi(int c);
    return ((c % HIST) + HIST) % HIST;
  endfunction

  function automatic int tag_key(ptag_t t);
    return int'({t.fp, t.preg});
  endfunction

  function automatic bit seq_ge(seq_t a, seq_t b);
    return seq_at_or_after(a, b);
  endfunction

  // ---------------------------------------------------------------------------
  // Register allocation
  // ---------------------------------------------------------------------------
  function automatic int avail_regs(int fp);
    return ((fp == 0) ? free_int.size() : free_fp.size()) - reserved[fp];
  endfunction

  function automatic preg_t pop_reg(int fp);
    int r;
    if (fp == 0) r = free_int.pop_front();
    else r = free_fp.pop_front();
    if (refcnt[fp][r] != 0) fail($sformatf("allocated register %0d:%0d still counted", fp, r));
    refcnt[fp][r] = 1;
    return preg_t'(r);
  endfunction

  function automatic void release_reg(ptag_t t, string who);
    int fp;
    fp = int'(t.fp);
    if (t.preg == '0) begin
      fail($sformatf("%s released register zero", who));
    end else if (refcnt[fp][t.preg] <= 0) begin
      fail($sformatf("%s released free register %0d:%0d", who, fp, t.preg));
    end else begin
      refcnt[fp][t.preg]--;
      if (refcnt[fp][t.preg] == 0 && fp == 0) back_int.push_back(int'(t.preg));
      if (refcnt[fp][t.preg] == 0 && fp == 1) back_fp.push_back(int'(t.preg));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Op generation
  // ---------------------------------------------------------------------------
  function automatic RobOp make_op(int t, op_class_e cls);
    RobOp op;
    op            = new();
    op.uid        = next_uid++;
    op.tid        = t;
    op.cls        = cls;
    op.adst       = '0;
    op.br_tag     = brtag_t'(rng.next());
    op.latency    = 1 + int'(rng.below(8));
    op.is_branch  = cls == OC_BRANCH;
    op.serial     = cls inside {OC_SYS, OC_AMO};
    op.two_halves = !EDGE_BUILD && cls inside {OC_STORE, OC_AMO};
    return op;
  endfunction

  function automatic RobOp random_op(int t);
    RobOp        op;
    int unsigned pick;
    bit          calm;
    calm = quiet[t];
    pick = rng.below(100);
    if (pick < 40) begin
      op = make_op(t, OC_ALU);
      op.adst = '{valid: 1'b1, fp: 1'b0, idx: AREG_W'(rng.below(32))};
      op.done_at_ds = rng.chance(200);
    end else if (pick < 45) begin
      op = make_op(t, OC_MUL);
      op.adst = '{valid: 1'b1, fp: 1'b0, idx: AREG_W'(1 + rng.below(31))};
    end else if (pick < 55) begin
      op = make_op(t, OC_FPU);
      op.adst = '{valid: 1'b1, fp: 1'b1, idx: AREG_W'(rng.below(32))};
      op.fflags = fflags_t'(rng.next());
    end else if (pick < 68) begin
      op = make_op(t, OC_LOAD);
      op.adst = '{valid: 1'b1, fp: rng.chance(200), idx: AREG_W'(1 + rng.below(31))};
    end else if (pick < 78) begin
      op = make_op(t, OC_STORE);
    end else if (pick < 90) begin
      op = make_op(t, OC_BRANCH);
      if (rng.chance(300)) op.adst = '{valid: 1'b1, fp: 1'b0, idx: AREG_W'(1 + rng.below(31))};
      op.mispredict = !calm && rng.chance(p_mispredict);
      op.want_ckpt  = rng.chance(p_ckpt);
    end else if (pick < 92) begin
      op = make_op(t, OC_SYS);
    end else if (pick < 93) begin
      op = make_op(t, OC_AMO);
      op.adst = '{valid: 1'b1, fp: 1'b0, idx: AREG_W'(1 + rng.below(31))};
    end else if (pick < 96 && MOVE_ELIM) begin
      op = make_op(t, OC_ALU);
      op.adst = '{valid: 1'b1, fp: 1'b0, idx: AREG_W'(1 + rng.below(31))};
      op.elim = 1'b1;
    end else begin
      op = make_op(t, OC_ALU);
      op.adst = '{valid: 1'b1, fp: 1'b0, idx: AREG_W'(1 + rng.below(31))};
      op.done_at_ds = 1'b1;
      op.zero = 1'b1;
    end
    if (!calm && rng.chance(p_long)) op.latency = 15 + int'(rng.below(30));
    if (!calm && !op.is_branch && rng.chance(p_exc)) begin
      op.exc        = 1'b1;
      op.done_at_ds = 1'b0;
      op.cause      = rng.chance(300) ? CAUSE_REFETCH : cause_t'(rng.below(31));
    end
    return op;
  endfunction

  function automatic RobOp next_op(int t);
    RobOp op;
    if (scripted[t]) begin
      if (script[t].size() == 0) return null;
      op = script[t].pop_front();
    end else begin
      op = random_op(t);
    end
    op.seq = gen_seq[t];
    gen_seq[t] = gen_seq[t] + 1'b1;
    return op;
  endfunction

  // ---------------------------------------------------------------------------
  // Completion planning
  // ---------------------------------------------------------------------------
  function automatic void plan(int at, ev_kind_e kind, RobOp op, bit exc);
    CplEvent ev;
    ev      = new();
    ev.kind = kind;
    ev.op   = op;
    ev.exc  = exc;
    due[at].push_back(ev);
  endfunction

  function automatic void plan_completion(RobOp op, int from);
    int lat;
    lat = op.latency;
    if (op.is_branch) begin
      plan(from + lat, EV_BR, op, 1'b0);
    end else if (op.two_halves) begin
      plan(from + lat, EV_WB, op, op.exc);
      plan(from + 1 + int'(rng.below(6)), EV_WB, op, 1'b0);
    end else if (op.cls == OC_LOAD) begin
      plan(from + lat, EV_LD, op, op.exc);
    end else begin
      plan(from + lat, EV_WB, op, op.exc);
    end
  endfunction

  // release a withheld op of a directed test
  function automatic void let_go(RobOp op);
    op.withhold = 1'b0;
    if (op.ds_cycle != NEVER && op.kill_cycle == NEVER) plan_completion(op, cyc);
  endfunction

  // ---------------------------------------------------------------------------
  // RN2 rename in slot order
  // ---------------------------------------------------------------------------
  function automatic void rename(RobOp op);
    int fp;
    int idx;
    preg_t src;
    fp = int'(op.adst.fp);
    if (op.maps()) begin
      reserved[fp]--;
      idx     = map_index(op.adst);
      op.pold = spec[op.tid][idx];
      if (op.zero) begin
        op.alloc = 1'b0;
      end else if (op.elim) begin
        src = spec[op.tid][map_index('{valid:1'b1, fp:1'b0, idx:op.adst.idx^5'd7})];
        if (src != '0 && refcnt[0][src] < 7) begin
          op.pdst       = '{fp: 1'b0, preg: src};
          op.alloc      = 1'b0;
          op.done_at_ds = 1'b1;
          refcnt[0][src]++;
        end else begin
          op.elim  = 1'b0;
          op.alloc = 1'b1;
          op.pdst  = '{fp: 1'b0, preg: pop_reg(0)};
        end
      end else begin
        op.alloc = 1'b1;
        op.pdst  = '{fp: op.adst.fp, preg: pop_reg(fp)};
      end
      spec[op.tid][idx] = op.pdst.preg;
    end else begin
      op.pold  = '0;
      op.pdst  = TAG_ZERO;
      op.alloc = 1'b0;
      if (op.adst.valid) reserved[fp]--;
    end
    if (op.is_branch) begin
      op.ckpt_valid = op.want_ckpt;
      if (op.ckpt_valid) begin
        ck_valid[op.ckpt] = 1'b1;
        ck_tid[op.ckpt]   = op.tid;
        ck_seq[op.ckpt]   = op.seq;
        for (int i = 0; i < MAP_ENTRIES; i++) ck_map[op.ckpt][i] = spec[op.tid][i];
      end else begin
        nockpt_open[op.tid].push_back(op);
      end
    end
  endfunction

  // an op dropped earlier RN2 gives back what thread select reserved
  function automatic void drop_unrenamed(RobOp op);
    if (op.adst.valid) reserved[int'(op.adst.fp)]--;
    if (op.is_branch && op.want_ckpt && ck_taken[op.ckpt] && !ck_valid[op.ckpt]) begin
      ck_taken[op.ckpt] = 1'b0;
    end
  endfunction

  function automatic void free_ckpt(int c);
    ck_valid[c]   = 1'b0;
    ck_taken[c]   = 1'b0;
    ck_restore[c] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Thread select from the registered counts
  // ---------------------------------------------------------------------------
  int inflight[T_N];

  function automatic int count_inflight(int t);
    int n;
    n = 0;
    foreach (rn1_grp[i]) if (rn1_grp[i].tid == t) n++;
    foreach (rn2_grp[i]) if (rn2_grp[i].tid == t) n++;
    foreach (ds_grp[i]) if (ds_grp[i].tid == t) n++;
    return n;
  endfunction

  function automatic int since_nockpt(int t);
    if (nockpt_open[t].size() == 0) return 0;
    return int'(seq_t'(gen_seq[t] - nockpt_open[t][0].seq));
  endfunction

  // Thread select of the engine picks from a tail room four cycles old and
  // only in the fourth cycle after a kill, hold, init or state change of the
  // thread. The testbench picks from the room of the pick cycle unless a test
  // asks for the engine's timing.
  bit   engine_pick;
  int   room_seen [HIST] [T_N];
  int   last_init [T_N];
  RobOp picked    [$];

  function automatic bit engine_gate(int t);
    if (recov.hold[t] || kill.valid[t] || cyc - last_init[t] <= 3) return 1'b1;
    for (int k = 1; k <= 3; k++) begin
      if (h_hold[hi(cyc-k)][t] || h_kill_v[hi(cyc-k)][t] || h_state[hi(cyc-k)][t] != TS_ACTIVE)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ops of the thread that the room of four cycles ago does not cover: those
  // picked since its DS cycle and not dropped before its count
  function automatic int engine_lag(int t);
    int n;
    n = 0;
    foreach (picked[i]) begin
      if (picked[i].tid == t && picked[i].pick_cycle >= cyc - 7 &&
          picked[i].kill_cycle >= cyc - 4)
        n++;
    end
    return n;
  endfunction

  function automatic void pick_group();
    int granted[T_N];
    int room[T_N];
    int segs_needed;
    int slots;
    int order[T_N];
    int want;
    RobOp op;
    ts_grp = {};
    while (picked.size() > 0 && picked[0].pick_cycle < cyc - 8) void'(picked.pop_front());
    if (!traffic_on) return;
    for (int t = 0; t < T_N; t++) begin
      inflight[t] = engine_pick ? engine_lag(t) : count_inflight(t);
      room[t]     = engine_pick ? room_seen[hi(cyc-4)][t] : int'(rob_ds.tail_room[t]);
      granted[t]  = 0;
    end
    segs_needed = 0;
    for (int t = 0; t < T_N; t++) begin
      if (inflight[t] > room[t]) segs_needed++;
    end
    want = int'(rng.below(T_N));
    for (int k = 0; k < T_N; k++) order[k] = (k + want) % T_N;
    slots = W;
    for (int k = 0; k < T_N; k++) begin
      int t;
      t = order[k];
      if (recov.hold[t] || ctl.state[t] != TS_ACTIVE || slots == 0) continue;
      if (engine_pick && engine_gate(t)) continue;
      want = int'(rng.below(W + 1));
      while (granted[t] < want && slots > 0) begin
        int total;
        int fp;
        bit fresh;
        if (scripted[t] && script[t].size() == 0) break;
        if (!scripted[t] && since_nockpt(t) >= BR_CAP) break;
        total = inflight[t] + granted[t] + 1;
        fresh = (inflight[t] + granted[t] <= room[t]) && (total > room[t]);
        if (total > room[t] + SEG_ENTRIES) break;
        if (fresh && segs_needed + 1 > int'(rob_ds.seg_free)) break;
        // Registers are reserved at pick time, so an op that finds none goes back.
        op = next_op(t);
        if (op == null) break;
        fp = int'(op.adst.fp);
        if (op.adst.valid && avail_regs(fp) <= 0) begin
          gen_seq[t] = gen_seq[t] - 1'b1;
          if (scripted[t]) script[t].push_front(op);
          break;
        end
        if (op.adst.valid) reserved[fp]++;
        if (op.is_branch && op.want_ckpt) begin
          op.ckpt = -1;
          for (int c = 0; c < CKPTS; c++) begin
            if (op.ckpt < 0 && !ck_taken[c]) op.ckpt = c;
          end
          if (op.ckpt >= 0) ck_taken[op.ckpt] = 1'b1;
          else if (op.force_ckpt) fail("no checkpoint for a directed branch");
          else op.want_ckpt = 1'b0;
        end
        if (fresh) segs_needed++;
        op.pick_cycle = cyc;
        ts_grp.push_back(op);
        picked.push_back(op);
        granted[t]++;
        slots--;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pins for one cycle
  // ---------------------------------------------------------------------------
  function automatic void clear_pins();
    wb_valid      = '0;
    wb_tid        = '0;
    wb_rob        = '0;
    wb_exc        = '0;
    wb_cause      = '0;
    wb_fflags     = '0;
    ld_resp_valid = '0;
    ld_resp_kind  = {NL{LR_HIT}};
    ld_resp_tid   = '0;
    ld_resp_rob   = '0;
    ld_resp_exc   = '0;
    ld_resp_cause = '0;
    refill_valid  = '0;
    refill_tid    = '0;
    refill_rob    = '0;
    refill_exc    = '0;
    refill_cause  = '0;
    br_valid      = '0;
    br_tid        = '0;
    br_seq        = '0;
    br_rob        = '0;
    br_ckpt_valid = '0;
    br_ckpt       = '0;
    br_mispredict = '0;
  endfunction

  function automatic void record_half(RobOp op, bit exc);
    op.halves_seen++;
    if (op.halves_seen == (op.two_halves ? 2 : 1)) op.done_vis = cyc + 2;
    if (exc && op.exc_vis == NEVER) op.exc_vis = cyc + 2;
  endfunction

  function automatic void drive_completions();
    CplEvent list[$];
    if (due.exists(cyc)) begin
      list = due[cyc];
      due.delete(cyc);
    end
    foreach (list[k]) begin
      CplEvent ev;
      RobOp    op;
      int      p;
      bit      placed;
      ev     = list[k];
      op     = ev.op;
      placed = 1'b0;
      if (ev.kind inside {EV_WB, EV_LD, EV_REFILL, EV_BR} && op.kill_cycle <= cyc) continue;
      unique case (ev.kind)
        EV_WB, EV_STALE_WB: begin
          p = int'(rng.below(NP));
          for (int n = 0; n < NP && !placed; n++) begin
            if (!wb_valid[(p+n)%NP]) begin
              p            = (p + n) % NP;
              placed       = 1'b1;
              wb_valid[p]  = 1'b1;
              wb_tid[p]    = tid_t'(op.tid);
              wb_rob[p]    = op.rob;
              wb_exc[p]    = ev.exc;
              wb_cause[p]  = op.cause;
              wb_fflags[p] = op.fflags;
            end
          end
          if (placed && ev.kind == EV_WB) record_half(op, ev.exc);
          if (placed && ev.kind == EV_STALE_WB) n_stale++;
        end
        EV_LD: begin
          for (int n = 0; n < NL && !placed; n++) begin
            if (!ld_resp_valid[n]) begin
              int unsigned roll;
              placed           = 1'b1;
              roll             = rng.below(100);
              ld_resp_valid[n] = 1'b1;
              ld_resp_tid[n]   = tid_t'(op.tid);
              ld_resp_rob[n]   = op.rob;
              ld_resp_cause[n] = op.cause;
              if (roll < 70 || quiet[op.tid]) begin
                ld_resp_kind[n] = LR_HIT;
                ld_resp_exc[n]  = ev.exc;
                record_half(op, ev.exc);
              end else if (roll < 90) begin
                ld_resp_kind[n] = LR_MISS;
                // an exception on a miss response is not taken
                ld_resp_exc[n]  = rng.chance(300);
                plan(cyc + 4 + int'(rng.below(20)), EV_REFILL, op, ev.exc);
              end else begin
                ld_resp_kind[n] = LR_BANK;
                ld_resp_exc[n]  = rng.chance(300);
                plan(cyc + 2 + int'(rng.below(5)), EV_LD, op, ev.exc);
              end
            end
          end
        end
        EV_REFILL: begin
          for (int n = 0; n < NL && !placed; n++) begin
            if (!refill_valid[n]) begin
              placed          = 1'b1;
              refill_valid[n] = 1'b1;
              refill_tid[n]   = tid_t'(op.tid);
              refill_rob[n]   = op.rob;
              refill_exc[n]   = ev.exc;
              refill_cause[n] = op.cause;
              record_half(op, ev.exc);
            end
          end
        end
        EV_BR, EV_STALE_BR, EV_BAD_SEQ_BR: begin
          for (int n = 0; n < NB && !placed; n++) begin
            if (!br_valid[n]) begin
              placed               = 1'b1;
              br_valid[n]          = 1'b1;
              br_tid[n]            = tid_t'(op.tid);
              br_seq[n]            = (ev.kind == EV_BAD_SEQ_BR) ? op.seq + seq_t'(5) : op.seq;
              br_rob[n]            = op.rob;
              br_ckpt_valid[n]     = op.ckpt_valid;
              br_ckpt[n]           = ckpt_id_t'(op.ckpt_valid ? op.ckpt : 0);
              br_mispredict[n]     = op.mispredict;
              h_br_v[hi(cyc)][n]   = 1'b1;
              h_br_op[hi(cyc)][n]  = op;
              h_br_seq[hi(cyc)][n] = br_seq[n];
              if (ev.kind == EV_BR) begin
                op.resolved    = 1'b1;
                op.resolve_pin = cyc;
                op.done_vis = cyc + 2;
                if (!op.ckpt_valid) begin
                  foreach (nockpt_open[op.tid][i]) begin
                    if (nockpt_open[op.tid][i] == op) begin
                      nockpt_open[op.tid].delete(i);
                      break;
                    end
                  end
                end
              end else begin
                n_stale++;
              end
            end
          end
        end
        default: ;
      endcase
      if (!placed && ev.kind inside {EV_WB, EV_LD, EV_REFILL, EV_BR})
        plan(cyc + 1, ev.kind, op, ev.exc);
    end
  endfunction

  // late completions for killed ops, and a resolution naming the wrong op
  function automatic void plan_stale();
    for (int t = 0; t < T_N; t++) begin
      foreach (live[t][i]) begin
        RobOp op;
        op = live[t][i];
        if (op.kill_cycle == cyc && rng.chance(p_stale)) begin
          plan(cyc + 1 + int'(rng.below(2)), op.is_branch ? EV_STALE_BR : EV_STALE_WB, op, 1'b0);
        end
        if (op.kill_cycle == NEVER && op.is_branch && !op.resolved && rng.chance(
                p_stale / 20
            )) begin
          plan(cyc + 1, EV_BAD_SEQ_BR, op, 1'b0);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // RT1 of cycle c, checked against the report of c+2
  // ---------------------------------------------------------------------------
  // The report is checked for order, completion and kills. Which ready ops
  // are picked in a cycle is left to the unit, but the lanes must be full
  // when the ready ops fill them, and a ready op must retire within
  // RETIRE_BOUND cycles. An op is ready from the second cycle after its DS
  // cycle, when the held dispatch write has reached the banks.
  function automatic bit needs_lane(RobOp op);
    return op.alloc || (op.maps() && op.pold != '0);
  endfunction

  function automatic string op_name(RobOp op);
    return $sformatf("t%0d:%0d", op.tid, op.seq);
  endfunction

  function automatic string report_lanes();
    string s;
    s = "";
    for (int l = 0; l < W; l++) if (rt_valid[l]) s = {s, $sformatf(" t%0d:%0d", rt[l].tid, rt[l].seq)};
    return s;
  endfunction

  function automatic void model_retire(int c);
    RobOp pending [T_N] [$];
    int   ready   [T_N];
    int   taken   [T_N];
    RobOp chosen  [  $];
    int   lane_of [  $];
    int   ready_total;
    int   lanes_used;
    int   owed;
    bit   gap;

    // pending ops of every thread in program order, and the ready prefix
    for (int t = 0; t < T_N; t++) begin
      bit stop;
      pending[t] = {};
      foreach (live[t][i]) begin
        if (live[t][i].retire_cycle == NEVER && live[t][i].kill_cycle > c)
          pending[t].push_back(live[t][i]);
      end
      ready[t] = 0;
      taken[t] = 0;
      stop     = h_block[hi(c)][t];
      foreach (pending[t][j]) begin
        RobOp op;
        op = pending[t][j];
        if (stop || j >= W) break;
        if (op.ds_cycle > c - DS_TO_RT1 || op.done_vis > c || op.exc_vis <= c ||
            op.kill_cycle <= c + 1 || (op.serial && j != 0))
          break;
        ready[t]++;
        if (op.ready_at == NEVER) op.ready_at = c;
      end
    end

    // lanes of the report
    gap = 1'b0;
    for (int l = 0; l < W; l++) begin
      int   t;
      int   j;
      RobOp op;
      if (!rt_valid[l]) begin
        gap = 1'b1;
        continue;
      end
      if (gap) fail($sformatf("RT1 of cycle %0d: lane %0d valid above an empty lane [%s ]", c, l,
                              report_lanes()));
      t = int'(rt[l].tid);
      if (t >= T_N) begin
        fail($sformatf("RT1 of cycle %0d: lane %0d names thread %0d", c, l, t));
        continue;
      end

      // the next pending op of the thread, or the op it skipped to
      j = -1;
      for (int i = taken[t]; i < pending[t].size() && j < 0; i++)
        if (pending[t][i].seq == rt[l].seq) j = i;
      if (j < 0) begin
        RobOp gone;
        gone = null;
        foreach (live[t][i])
          if (live[t][i].seq == rt[l].seq && (gone == null || live[t][i].retire_cycle == NEVER))
            gone = live[t][i];
        foreach (retired_log[t][i])
          if (gone == null && i + 2 * W >= retired_log[t].size() && retired_log[t][i].seq == rt[l].seq)
            gone = retired_log[t][i];
        if (gone == null)
          fail($sformatf("RT1 of cycle %0d: retired t%0d:%0d, which is not in flight [%s ]", c, t,
                         rt[l].seq, report_lanes()));
        else if (gone.retire_cycle == NEVER && gone.kill_cycle > c)
          fail($sformatf("RT1 of cycle %0d: retired %s behind a younger op [%s ]", c,
                         op_name(gone), report_lanes()));
        else if (gone.retire_cycle != NEVER)
          fail($sformatf("RT1 of cycle %0d: retired %s again, first in cycle %0d", c,
                         op_name(gone), gone.retire_cycle));
        else
          fail($sformatf("RT1 of cycle %0d: retired %s, killed in cycle %0d", c, op_name(gone),
                         gone.kill_cycle));
        continue;
      end
      if (j != taken[t]) begin
        fail($sformatf("RT1 of cycle %0d: retired %s ahead of %s [%s ]", c,
                       op_name(pending[t][j]), op_name(pending[t][taken[t]]), report_lanes()));
      end
      op = pending[t][j];

      // the op itself
      if (op.ds_cycle > c - DS_TO_RT1)
        fail($sformatf("RT1 of cycle %0d: retired %s dispatched in cycle %0d", c, op_name(op),
                       op.ds_cycle));
      if (op.done_vis > c)
        fail($sformatf("RT1 of cycle %0d: retired %s before it completed", c, op_name(op)));
      if (op.exc_vis <= c)
        fail($sformatf("RT1 of cycle %0d: retired %s with its exception", c, op_name(op)));
      if (op.kill_cycle <= c + 1)
        fail($sformatf("RT1 of cycle %0d: retired %s, which the kill of cycle %0d reaches", c,
                       op_name(op), op.kill_cycle));
      if (op.serial && j != 0)
        fail($sformatf("RT1 of cycle %0d: serializing %s retired behind an older op", c,
                       op_name(op)));
      if (h_block[hi(c)][t])
        fail($sformatf("RT1 of cycle %0d: retired %s while a flush or interrupt was due", c,
                       op_name(op)));

      // ops of the thread between the last pick and this one stay pending
      taken[t] = j + 1;
      chosen.push_back(op);
      lane_of.push_back(l);
    end

    // full lanes whenever the ready ops fill them
    ready_total = 0;
    for (int t = 0; t < T_N; t++) ready_total += ready[t];
    owed       = (ready_total < W) ? ready_total : W;
    lanes_used = 0;
    foreach (chosen[s]) if (needs_lane(chosen[s])) lanes_used++;
    if (owed == W) n_full_due++;
    if (chosen.size() < owed) begin
      // In the walker's turn the picks stop at W-2 ops that need a lane, and
      // only an op that needs one may then be left behind. The turn is kept
      // only when a walk or an offline release was pending since the turn
      // before, because the walker cannot have run short otherwise.
      bit excused;
      bit walker_busy;
      walker_busy = 1'b0;
      for (int k = 0; k <= LANE_TURN; k++) if (c >= k && h_busy[hi(c-k)]) walker_busy = 1'b1;
      excused = (c % LANE_TURN) == LANE_TURN - 1 && lanes_used == W - 2 && walker_busy;
      for (int t = 0; t < T_N; t++) begin
        if (taken[t] < ready[t] && !needs_lane(pending[t][taken[t]])) excused = 1'b0;
      end
      if (excused) n_turn_short++;
      else
        fail($sformatf("RT1 of cycle %0d: retired %0d ops [%s ] with %0d ready", c,
                       chosen.size(), report_lanes(), owed));
    end

    if (h_walk[hi(c)] && chosen.size() > W - 2) n_wide_in_walk++;

    foreach (chosen[s]) begin
      RobOp    op;
      retire_t r;
      ptag_t   old_tag;
      op = chosen[s];
      r  = rt[lane_of[s]];
      if (r.br_tag != op.br_tag || r.dst != op.adst || r.pdst != op.pdst.preg ||
          r.store != (op.cls inside {OC_STORE, OC_STA, OC_STD, OC_AMO}) ||
          r.load != (op.cls inside {OC_LOAD, OC_AMO}) ||
          r.fflags != (op.cls == OC_FPU ? op.fflags : '0)) begin
        fail($sformatf("retire report fields of t%0d:%0d", op.tid, op.seq));
      end
      old_tag = '{fp: op.adst.fp, preg: op.pold};
      if (op.maps() && op.pold != '0) begin
        due_t d;
        d.tag  = old_tag;
        d.tid  = op.tid;
        d.fp   = int'(op.adst.fp);
        d.seq  = op.seq;
        d.last = cyc + RELEASE_LAG;
        rel_due.push_back(d);
      end
      if (op.alloc) begin
        due_t d;
        d.tag  = old_tag;
        d.tid  = op.tid;
        d.fp   = int'(op.adst.fp);
        d.seq  = op.seq;
        d.last = cyc + RELEASE_LAG;
        occ_due.push_back(d);
      end
      op.retire_cycle = c;
      if (op.maps()) cmt[op.tid][map_index(op.adst)] = op.pdst.preg;
      if (op.is_branch && op.ckpt_valid && ck_valid[op.ckpt] && ck_seq[op.ckpt] == op.seq &&
          ck_tid[op.ckpt] == op.tid && !ck_restore[op.ckpt]) begin
        free_ckpt(op.ckpt);
      end
      retired_log[op.tid].push_back(op);
      n_retired++;
      if (c - op.ready_at > worst_wait) worst_wait = c - op.ready_at;
    end

    // ready ops past their bound
    for (int t = 0; t < T_N; t++) begin
      foreach (pending[t][j]) begin
        RobOp op;
        op = pending[t][j];
        if (op.retire_cycle == NEVER && op.ready_at != NEVER && !op.late &&
            c - op.ready_at >= RETIRE_BOUND) begin
          op.late = 1'b1;
          fail($sformatf("%s ready since cycle %0d and not retired within %0d cycles",
                         op_name(op), op.ready_at, RETIRE_BOUND));
        end
      end
    end

    // forget ops that no later RT1 can see
    for (int t = 0; t < T_N; t++) begin
      RobOp keep[$];
      keep = {};
      foreach (live[t][i]) begin
        if (live[t][i].retire_cycle == NEVER && live[t][i].kill_cycle > c - 1)
          keep.push_back(live[t][i]);
      end
      live[t] = keep;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Releases of this cycle, taken as a multiset over the lanes
  // ---------------------------------------------------------------------------
  // A tag goes first to the oldest retire release due on it and otherwise to
  // the walker, which must owe it. No lane is tied to a retire lane.
  function automatic void check_releases();
    int occ_seen [T_N][2];

    for (int t = 0; t < T_N; t++) begin
      occ_seen[t][0] = 0;
      occ_seen[t][1] = 0;
    end

    for (int s = 0; s < W; s++) begin
      int found;
      int key;
      if (!release_bus.rel_valid[s]) continue;
      found = -1;
      foreach (rel_due[i])
        if (found < 0 && rel_due[i].tag == release_bus.rel_tag[s]) found = i;
      if (found >= 0) begin
        release_reg(rel_due[found].tag, "retire");
        rel_due.delete(found);
        continue;
      end
      key = tag_key(release_bus.rel_tag[s]);
      if (!owe_rel.exists(key) || owe_rel[key] == 0) begin
        fail($sformatf("released %0d:%0d, which no retire or walk owes",
                       release_bus.rel_tag[s].fp, release_bus.rel_tag[s].preg));
      end else begin
        owe_rel[key]--;
        if (owe_rel_tid.exists(key) && owe_rel_tid[key].size() > 0)
          owe_rel_thr[owe_rel_tid[key].pop_front()]--;
        release_reg(release_bus.rel_tag[s], "walker");
        n_walk_rel++;
      end
    end

    for (int s = 0; s < W; s++) begin
      int t;
      if (!release_bus.occ_valid[s]) continue;
      t = int'(release_bus.occ_tid[s]);
      if (t >= T_N) fail($sformatf("count decrement for thread %0d", t));
      else occ_seen[t][int'(release_bus.occ_fp[s])]++;
    end
    for (int t = 0; t < T_N; t++) begin
      for (int f = 0; f < 2; f++) begin
        while (occ_seen[t][f] > 0) begin
          int found;
          found = -1;
          foreach (occ_due[i])
            if (found < 0 && occ_due[i].tid == t && occ_due[i].fp == f) found = i;
          if (found >= 0) occ_due.delete(found);
          else if (owe_occ[t][f] > 0) owe_occ[t][f]--;
          else begin
            fail($sformatf("count decrement for t%0d file %0d that no retire or walk owes", t, f));
            break;
          end
          occ_seen[t][f]--;
        end
      end
    end

    // due ones past their bound
    while (rel_due.size() > 0 && rel_due[0].last < cyc) begin
      fail($sformatf("retire of t%0d:%0d released %0d:%0d more than %0d cycles after its report",
                     rel_due[0].tid, rel_due[0].seq, rel_due[0].tag.fp, rel_due[0].tag.preg,
                     RELEASE_LAG));
      void'(rel_due.pop_front());
    end
    while (occ_due.size() > 0 && occ_due[0].last < cyc) begin
      fail($sformatf("retire of t%0d:%0d gave no count decrement within %0d cycles of its report",
                     occ_due[0].tid, occ_due[0].seq, RELEASE_LAG));
      void'(occ_due.pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the recovery events of cycle m, checked against the kill bus
  // and the reports of m+1 and the resolutions of m
  // ---------------------------------------------------------------------------
  function automatic void model_events(int m);
    bit     ev_v   [T_N];
    seq_t   ev_s   [T_N];
    bit     trap_v [T_N];
    int     trap_k [T_N];
    cause_t trap_c [T_N];
    brtag_t trap_b [T_N];
    bit     flush_t[T_N];
    bit     irq_due[T_N];
    bit     irq_t  [T_N];
    bit     live_br[ NB];

    for (int p = 0; p < NB; p++) begin
      RobOp op;
      op = h_br_op[hi(m-1)][p];
      live_br[p] = h_br_v[hi(m-1)][p] && op != null && op.ds_cycle <= m - 1 && op.kill_cycle > m &&
          op.seq == h_br_seq[hi(m-1)][p];
    end

    for (int t = 0; t < T_N; t++) begin
      RobOp head;
      bit   killed_now;
      bit   exc_t;
      killed_now = h_kill_v[hi(m)][t];
      head       = null;
      foreach (live[t][i]) begin
        if (head == null && live[t][i].ds_cycle <= m - 1 && live[t][i].kill_cycle > m &&
            live[t][i].retire_cycle > m - 1) begin
          head = live[t][i];
        end
      end
      flush_t[t] = h_flush[hi(m)][t] && !killed_now && !m_flush_late[t];
      // an exception at the boundary is reported before the interrupt
      irq_due[t] = h_irq[hi(m-1)][t] && !m_irq_ack[t] && h_state[hi(m)][t] == TS_ACTIVE &&
          !killed_now && !flush_t[t];
      exc_t = head != null && head.exc_vis <= m && !killed_now && !flush_t[t];
      irq_t[t] = irq_due[t] && !exc_t;
      ev_v[t] = flush_t[t] || irq_t[t] || exc_t;
      ev_s[t] = head != null ? head.seq : seq_t'(0);
      trap_v[t] = 1'b0;
      trap_k[t] = 0;
      trap_c[t] = '0;
      trap_b[t] = head != null ? head.br_tag : '0;
      if (ev_v[t] && head == null) begin
        // With nothing in flight the resume point is the next sequence number.
        // An op dispatched in this cycle was accepted before it, so the
        // report carries its tag.
        ev_s[t] = next_unretired(t);
        foreach (live[t][i]) begin
          if (live[t][i].ds_cycle == m && live[t][i].seq == ev_s[t]) trap_b[t] = live[t][i].br_tag;
        end
      end
      if (flush_t[t]) begin
        trap_v[t] = h_report[hi(m)][t];
        trap_k[t] = int'(TRAP_PARK);
      end else if (exc_t) begin
        trap_v[t] = head.cause != CAUSE_REFETCH;
        trap_k[t] = int'(TRAP_EXC);
        trap_c[t] = head.cause;
      end else if (irq_t[t]) begin
        trap_v[t] = 1'b1;
        trap_k[t] = int'(TRAP_INTR);
      end
      if (!ev_v[t]) begin
        for (int p = 0; p < NB; p++) begin
          RobOp op;
          op = h_br_op[hi(m-1)][p];
          if (live_br[p] && op.tid == t && op.mispredict && (!ev_v[t] || seq_older(
                  op.seq + 1'b1, ev_s[t]
              ))) begin
            ev_v[t] = 1'b1;
            ev_s[t] = op.seq + 1'b1;
          end
        end
      end
      h_block[hi(m)][t] = flush_t[t] || irq_due[t];
    end

    // resolutions repeated at m
    for (int p = 0; p < NB; p++) begin
      RobOp op;
      bit   expect_res;
      op         = h_br_op[hi(m-1)][p];
      expect_res = live_br[p] && !(ev_v[op.tid] && seq_ge(op.seq, ev_s[op.tid]));
      if (h_res_v[hi(m)][p] != expect_res) begin
        fail($sformatf(
             "resolution port %0d at cycle %0d: repeated %0d expected %0d",
             p,
             m,
             h_res_v[hi(
                 m
             )][p],
             expect_res
             ));
      end
      if (expect_res && !op.mispredict && op.ckpt_valid && ck_valid[op.ckpt]) free_ckpt(op.ckpt);
    end

    // kill bus and reports of m+1
    for (int t = 0; t < T_N; t++) begin
      if (kill.valid[t] != ev_v[t] || (ev_v[t] && kill.seq[t] != ev_s[t])) begin
        fail($sformatf(
             "kill t%0d: got %0d:%0d expected %0d:%0d",
             t,
             kill.valid[t],
             kill.seq[t],
             ev_v[t],
             ev_s[t]
             ));
      end
      if (trap_valid[t] != (ev_v[t] && trap_v[t])) begin
        fail($sformatf("trap t%0d: got %0d expected %0d", t, trap_valid[t], trap_v[t]));
      end else if (trap_valid[t]) begin
        n_traps++;
        if (int'(trap_kind[t]) != trap_k[t] || trap_seq[t] != ev_s[t] || trap_cause[t] != trap_c[t] ||
            trap_brtag[t] != trap_b[t]) begin
          fail($sformatf(
               "trap report t%0d fields: kind %0d seq %0d cause %0d",
               t,
               trap_kind[t],
               trap_seq[t],
               trap_cause[t]
               ));
        end
      end
      if (thr.flush_ack[t] != flush_t[t]) fail($sformatf("flush acknowledge t%0d", t));
      m_flush_late[t] = m_flush_ack[t];
      m_flush_ack[t] = flush_t[t];
      m_irq_ack[t] = (m_irq_ack[t] || irq_t[t]) && h_irq[hi(m-1)][t];
      if (irq_ack[t] != m_irq_ack[t]) fail($sformatf("interrupt acknowledge t%0d", t));
    end
  endfunction

  function automatic seq_t next_unretired(int t);
    if (retired_log[t].size() == 0) return first_seq[t];
    return retired_log[t][$].seq + 1'b1;
  endfunction

  seq_t first_seq[T_N];

  // ---------------------------------------------------------------------------
  // Model of the kill of this cycle
  // ---------------------------------------------------------------------------
  function automatic void apply_kill(int t, seq_t k);
    n_kills++;
    if (dut.u_walk.walk_q[t]) n_kill_in_walk++;
    if (dut.u_walk.back_q[t]) n_kill_in_undo++;
    foreach (live[t][i]) begin
      RobOp op;
      op = live[t][i];
      if (op.kill_cycle == NEVER && op.retire_cycle == NEVER && op.ds_cycle <= cyc && seq_ge(
              op.seq, k
          )) begin
        op.kill_cycle = cyc;
        owed_ent[int'(op.rob)] = op;
        if (op.owes_release()) begin
          int key;
          key = tag_key(op.pdst);
          if (!owe_rel.exists(key)) owe_rel[key] = 0;
          owe_rel[key]++;
          owe_rel_tid[key].push_back(t);
          owe_rel_thr[t]++;
        end
        if (op.alloc) owe_occ[t][op.adst.fp]++;
        if (op.is_branch && !op.ckpt_valid) begin
          foreach (nockpt_open[t][j]) begin
            if (nockpt_open[t][j] == op) begin
              nockpt_open[t].delete(j);
              break;
            end
          end
        end
      end
    end
    // checkpoints at or after the flush point
    for (int c = 0; c < CKPTS; c++) begin
      if (ck_valid[c] && ck_tid[c] == t && seq_ge(ck_seq[c], k)) free_ckpt(c);
    end
    // the checkpoint of the branch just earlier the flush point restores
    for (int c = 0; c < CKPTS; c++) begin
      if (ck_valid[c] && ck_tid[c] == t && ck_seq[c] == k - 1'b1) ck_restore[c] = 1'b1;
    end
  endfunction

  // Expected speculative table, the committed one plus every surviving op
  function automatic void check_table(int t);
    preg_t expect_map[MAP_ENTRIES];
    n_table_checks++;
    for (int i = 0; i < MAP_ENTRIES; i++) expect_map[i] = cmt[t][i];
    foreach (live[t][i]) begin
      RobOp op;
      op = live[t][i];
      if (op.kill_cycle == NEVER && op.retire_cycle == NEVER && op.maps()) begin
        expect_map[map_index(op.adst)] = op.pdst.preg;
      end
    end
    for (int i = 0; i < MAP_ENTRIES; i++) begin
      if (spec[t][i] != expect_map[i]) begin
        fail($sformatf(
             "t%0d alias table entry %0d is %0d after recovery, expected %0d",
             t,
             i,
             spec[t][i],
             expect_map[i]
             ));
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Idle threads, offered rooms and the walker against the killed entries
  // ---------------------------------------------------------------------------
  int gate_from[T_N];

  function automatic bit thread_owes(int t);
    foreach (owed_ent[e]) if (owed_ent[e].tid == t) return 1'b1;
    return 1'b0;
  endfunction

  function automatic RobOp live_at(int e);
    for (int u = 0; u < T_N; u++) begin
      foreach (live[u][i]) begin
        if (int'(live[u][i].rob) == e && live[u][i].kill_cycle == NEVER &&
            live[u][i].retire_cycle == NEVER && live[u][i].ds_cycle < cyc)
          return live[u][i];
      end
    end
    return null;
  endfunction

  // An idle thread has nothing in the ROB, and the walker has cleared every
  // killed entry, released every register and count of the killed ops and
  // given back every credit. The stop handshake of sf_cfg acts on the flag.
  function automatic void check_idle(int t);
    bit rel_pending;
    bit occ_pending[2];
    bit in_rob;
    if (!thr.idle[t]) return;
    n_idle_checks++;
    if (dut.u_walk.walk_q[t] || dut.u_walk.back_q[t])
      fail($sformatf("t%0d idle with a walk pending", t));
    foreach (owed_ent[e]) begin
      if (owed_ent[e].tid == t) begin
        fail($sformatf("t%0d idle while the walker owes entry %0d of %s, killed in cycle %0d", t,
                       e, op_name(owed_ent[e]), owed_ent[e].kill_cycle));
        break;
      end
    end
    rel_pending    = 1'b0;
    occ_pending[0] = 1'b0;
    occ_pending[1] = 1'b0;
    foreach (rel_due[i]) if (rel_due[i].tid == t) rel_pending = 1'b1;
    foreach (occ_due[i]) if (occ_due[i].tid == t) occ_pending[occ_due[i].fp] = 1'b1;
    if (!rel_pending && owe_rel_thr[t] != 0)
      fail($sformatf("t%0d idle with %0d registers of killed ops not released", t, owe_rel_thr[t]));
    for (int f = 0; f < 2; f++) begin
      if (!occ_pending[f] && owe_occ[t][f] != 0)
        fail($sformatf("t%0d idle with %0d count decrements of file %0d owed", t, owe_occ[t][f], f));
    end
    in_rob = 1'b0;
    foreach (live[t][i]) begin
      if (!in_rob && live[t][i].kill_cycle == NEVER && live[t][i].retire_cycle == NEVER &&
          live[t][i].ds_cycle < cyc) begin
        in_rob = 1'b1;
        fail($sformatf("t%0d idle while %s, written in cycle %0d, is in the ROB", t,
                       op_name(live[t][i]), live[t][i].ds_cycle));
      end
    end
    if (!in_rob && (rob_ds.ld_occ[t] != '0 || rob_ds.st_occ[t] != '0))
      fail($sformatf("t%0d idle with load and store counts %0d and %0d", t, rob_ds.ld_occ[t],
                     rob_ds.st_occ[t]));
  endfunction

  // The entries of the tail room hold no op in flight and none that the
  // walker still owes, because dispatch may write every one of them.
  function automatic void check_room(int t);
    int   room;
    int   off;
    seg_t seg;
    room = int'(rob_ds.tail_room[t]);
    if (room == 0) return;
    n_rooms_offered++;
    if (!dut.has_seg[t]) begin
      fail($sformatf("t%0d offered a tail room of %0d without a segment", t, room));
      return;
    end
    seg = dut.tail_seg[t];
    off = int'(dut.u_segs.tail_off_q[t]);
    if (off + room > SEG_ENTRIES)
      fail($sformatf("t%0d offered a tail room of %0d at offset %0d", t, room, off));
    for (int k = 0; k < room && off + k < SEG_ENTRIES; k++) begin
      int   e;
      RobOp op;
      e  = int'({seg, OFF_W'(off + k)});
      op = live_at(e);
      if (owed_ent.exists(e)) begin
        fail($sformatf("t%0d offered entry %0d in its tail room, which the walker owes for %s", t,
                       e, op_name(owed_ent[e])));
        return;
      end
      if (op != null) begin
        fail($sformatf("t%0d offered entry %0d in its tail room, which holds %s", t, e,
                       op_name(op)));
        return;
      end
    end
  endfunction

  // Thread select picks from a room formed four cycles before the pick and
  // only in the fourth cycle after a kill or hold. A kill that leaves the
  // walker owing entries must therefore be followed by a hold or kill within
  // four cycles, or a pick could use the room of the kill cycle.
  function automatic void check_gate(int t);
    if (gate_from[t] < 0) return;
    if (recov.hold[t] || kill.valid[t]) begin
      n_gated_kills++;
      gate_from[t] = -1;
    end else if (cyc - gate_from[t] >= 4) begin
      fail($sformatf("t%0d neither held nor killed in the four cycles after its kill of cycle %0d",
                     t, gate_from[t]));
      gate_from[t] = -1;
    end
  endfunction

  // Clears must name killed entries or empty ones, and a freed segment may
  // hold neither an op in flight nor an entry still owed.
  function automatic void check_walker();
    for (int j = 0; j < W; j++) begin
      int   e;
      RobOp op;
      if (!dut.wk_clr_valid[j]) continue;
      e  = int'(dut.wk_clr_rob[j]);
      op = live_at(e);
      if (owed_ent.exists(e)) owed_ent.delete(e);
      else if (op != null) fail($sformatf("walker cleared entry %0d of %s in flight", e, op_name(op)));
    end
    for (int f = 0; f < 2; f++) begin
      int seg;
      if (!dut.wk_free_valid[f]) continue;
      seg = int'(dut.wk_free_seg[f]);
      for (int o = 0; o < SEG_ENTRIES; o++) begin
        int   e;
        RobOp op;
        e  = seg * SEG_ENTRIES + o;
        op = live_at(e);
        if (owed_ent.exists(e))
          fail($sformatf("walker freed segment %0d with entry %0d of %s not cleared", seg, e,
                         op_name(owed_ent[e])));
        else if (op != null)
          fail($sformatf("walker freed segment %0d with %s in flight", seg, op_name(op)));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  logic [T_N-1:0] hold_prev;
  bit             stop_issue;

  function automatic void drive_cycle();
    // Recovery has finished, so the table must be whole again.
    for (int t = 0; t < T_N; t++) begin
      if (hold_prev[t] && !recov.hold[t]) check_table(t);
    end
    hold_prev = recov.hold;

    // pipeline moves and the kill drops TS, RN1 and RN2
    ds_grp = rn2_grp;
    rn2_grp = rn1_grp;
    rn1_grp = ts_grp;
    ts_grp = {};
    for (int t = 0; t < T_N; t++) begin
      if (kill.valid[t]) begin
        RobOp keep1[$];
        RobOp keep2[$];
        keep1 = {};
        keep2 = {};
        foreach (rn1_grp[i]) begin
          if (rn1_grp[i].tid == t && seq_ge(rn1_grp[i].seq, kill.seq[t])) begin
            rn1_grp[i].kill_cycle = cyc;
            drop_unrenamed(rn1_grp[i]);
          end else keep1.push_back(rn1_grp[i]);
        end
        foreach (rn2_grp[i]) begin
          if (rn2_grp[i].tid == t && seq_ge(rn2_grp[i].seq, kill.seq[t])) begin
            rn2_grp[i].kill_cycle = cyc;
            drop_unrenamed(rn2_grp[i]);
          end else keep2.push_back(rn2_grp[i]);
        end
        rn1_grp = keep1;
        rn2_grp = keep2;
        gen_seq[t] = kill.seq[t];
        if (scripted[t]) script_restart(t);
      end
    end
    foreach (rn2_grp[i]) rename(rn2_grp[i]);

    // dispatch
    rob_ds.valid = '0;
    rob_ds.tid   = '0;
    rob_ds.seq   = '0;
    for (int i = 0; i < W; i++) rob_ds.cls[i] = OC_ALU;
    rob_ds.adst       = '0;
    rob_ds.pdst       = '0;
    rob_ds.pold       = '0;
    rob_ds.alloc      = '0;
    rob_ds.done       = '0;
    rob_ds.two_halves = '0;
    rob_ds.ckpt_valid = '0;
    rob_ds.ckpt       = '0;
    rob_ds.br_tag     = '0;
    rob_ds.serial     = '0;
    foreach (ds_grp[i]) begin
      RobOp op;
      op                   = ds_grp[i];
      rob_ds.valid[i]      = 1'b1;
      rob_ds.tid[i]        = tid_t'(op.tid);
      rob_ds.seq[i]        = op.seq;
      rob_ds.cls[i]        = op.cls;
      rob_ds.adst[i]       = op.adst;
      rob_ds.pdst[i]       = op.pdst;
      rob_ds.pold[i]       = op.pold;
      rob_ds.alloc[i]      = op.alloc;
      rob_ds.done[i]       = op.done_at_ds;
      rob_ds.two_halves[i] = op.two_halves;
      rob_ds.ckpt_valid[i] = op.ckpt_valid;
      rob_ds.ckpt[i]       = ckpt_id_t'(op.ckpt_valid ? op.ckpt : 0);
      rob_ds.br_tag[i]     = op.br_tag;
      rob_ds.serial[i]     = op.serial;
    end

    // thread select
    if (!stop_issue) pick_group();

    // completions
    clear_pins();
    for (int p = 0; p < NB; p++) begin
      h_br_v[hi(cyc)][p]  = 1'b0;
      h_br_op[hi(cyc)][p] = null;
    end
    drive_completions();

    // registers come back one cycle after their count reaches zero
    while (back_int.size() > 0) free_int.push_back(back_int.pop_front());
    while (back_fp.size() > 0) free_fp.push_back(back_fp.pop_front());
  endfunction

  function automatic void observe_cycle();
    // RT1 two cycles ago, then the events of the last cycle
    for (int t = 0; t < T_N; t++) begin
      h_kill_v[hi(cyc)][t] = kill.valid[t];
      h_kill_s[hi(cyc)][t] = kill.seq[t];
      h_irq[hi(cyc)][t]    = irq_req[t];
      h_flush[hi(cyc)][t]  = thr.flush_req[t];
      h_report[hi(cyc)][t] = thr.flush_report[t];
      h_state[hi(cyc)][t]  = ctl.state[t];
      h_hold[hi(cyc)][t]   = recov.hold[t];
    end
    for (int p = 0; p < NB; p++) h_res_v[hi(cyc)][p] = recov.res_valid[p];
    h_walk[hi(cyc)] = dut.u_walk.walk_q != '0;
    h_busy[hi(cyc)] = (dut.u_walk.walk_q | dut.u_walk.back_q) != '0 || thr.release_req != '0;

    if (cyc >= 2) model_retire(cyc - 2);
    else if (rt_valid != '0) fail("retire right after reset");
    if (log_reports) begin
      for (int l = 0; l < W; l++)
        if (rt_valid[l] && rt[l].tid == tid_t'(0)) report_seq[cyc].push_back(rt[l].seq);
    end
    check_releases();
    if (cyc >= 1) model_events(cyc - 1);

    for (int t = 0; t < T_N; t++) begin
      room_seen[hi(cyc)][t] = int'(rob_ds.tail_room[t]);
      if (ctl.init[t]) last_init[t] = cyc;
      check_idle(t);
      check_room(t);
      check_gate(t);
    end
    check_walker();

    // dispatch writes of this cycle
    foreach (ds_grp[i]) begin
      RobOp op;
      seq_t prev;
      op          = ds_grp[i];
      op.ds_cycle = cyc;
      op.rob      = rob_ds.rob_id[i];
      prev        = op.seq - 1'b1;
      if (last_rob[op.tid].exists(int'(prev))) begin
        rob_id_t earlier;
        earlier = last_rob[op.tid][int'(prev)];
        if (earlier[OFF_W-1:0] != OFF_W'(SEG_ENTRIES - 1)) begin
          if (op.rob != earlier + 1'b1)
            fail($sformatf("t%0d:%0d placed at %0d after %0d", op.tid, op.seq, op.rob, earlier));
        end else if (op.rob[OFF_W-1:0] != '0 || op.rob[ROB_ID_W-1:OFF_W] == earlier[ROB_ID_W-1:OFF_W]) begin
          fail($sformatf(
               "t%0d:%0d placed at %0d after the segment end %0d", op.tid, op.seq, op.rob, earlier
               ));
        end
      end
      last_rob[op.tid][int'(op.seq)] = op.rob;
      for (int t = 0; t < T_N; t++) begin
        foreach (live[t][j]) begin
          if (live[t][j].kill_cycle == NEVER && live[t][j].retire_cycle == NEVER &&
              live[t][j].rob == op.rob && live[t][j] != op) begin
            fail($sformatf("t%0d:%0d written over live t%0d:%0d", op.tid, op.seq, t, live[t][j].seq
                 ));
          end
        end
      end
      if (owed_ent.exists(int'(op.rob)))
        fail($sformatf("%s written over entry %0d, which the walker owes for %s", op_name(op),
                       op.rob, op_name(owed_ent[int'(op.rob)])));
      if (op.pick_cycle + 3 != cyc) fail("dispatch timing");
      live[op.tid].push_back(op);
    end

    // kills of this cycle, and the room of the threads killed in the last
    for (int t = 0; t < T_N; t++) begin
      if (kill.valid[t]) begin
        apply_kill(t, kill.seq[t]);
        last_kill[t] = cyc;
        if (thread_owes(t)) gate_from[t] = cyc;
      end
      if (cyc >= 1 && h_kill_v[hi(cyc-1)][t]) begin
        n_room_holds++;
        if (rob_ds.tail_room[t] != '0)
          fail($sformatf("t%0d offered a tail room of %0d in the cycle after its kill", t,
                         rob_ds.tail_room[t]));
      end
    end

    // Walker clears of this cycle against the last kill of their thread
    if (dut.wk_clr_valid != '0) begin
      int t;
      int gap;
      t = int'(dut.wk_free_tid);
      if (last_kill[t] >= 0) begin
        gap = cyc - last_kill[t];
        n_walk_timed++;
        if (gap < first_walk) first_walk = gap;
        if (gap < KILL_TO_WALK)
          fail($sformatf("walker cleared entries of t%0d %0d cycles after its kill, bound %0d", t,
                         gap, KILL_TO_WALK));
      end
    end

    // completions of ops written this cycle
    foreach (ds_grp[i]) begin
      RobOp op;
      op = ds_grp[i];
      if (op.kill_cycle == NEVER) begin
        if (op.done_at_ds) op.done_vis = cyc + 1;
        else if (!op.withhold) plan_completion(op, cyc);
      end
    end
    plan_stale();

    // The answer to last cycle's restore request lands now.
    if (restore_due) begin
      for (int i = 0; i < MAP_ENTRIES; i++) spec[restore_tid][i] = restore_map[i];
      restore_due = 1'b0;
    end
    if (recov.req_valid) begin
      int t;
      t           = int'(recov.req_tid);
      restore_tid = t;
      restore_due = 1'b1;
      if (recov.req_commit) begin
        n_commit_checks++;
        for (int i = 0; i < MAP_ENTRIES; i++) begin
          if (recov.cm_map[i] != cmt[t][i]) begin
            fail($sformatf(
                 "t%0d committed table entry %0d is %0d, expected %0d",
                 t,
                 i,
                 recov.cm_map[i],
                 cmt[t][i]
                 ));
            break;
          end
        end
        for (int i = 0; i < MAP_ENTRIES; i++) restore_map[i] = cmt[t][i];
      end else begin
        int c;
        c = int'(recov.req_ckpt);
        if (!ck_valid[c] || ck_tid[c] != t || !ck_restore[c]) begin
          fail($sformatf("restore from checkpoint %0d that t%0d does not own", c, t));
        end
        for (int i = 0; i < MAP_ENTRIES; i++) restore_map[i] = ck_map[c][i];
        free_ckpt(c);
      end
    end

    if (cyc >= trace_from && cyc <= trace_to) trace_cycle();

    // undo writes, applied in lane order
    for (int i = 0; i < W; i++) begin
      if (recov.undo_valid[i]) begin
        spec[recov.undo_tid][map_index(recov.undo_areg[i])] = recov.undo_preg[i];
        n_undo_writes++;
      end
    end

    // A branch kill starts behind a branch that has not retired, so its
    // thread still holds a segment. The head offset of a thread without one
    // is never read, which the equivalence proof of row m47 relies on.
    for (int t = 0; t < T_N; t++) begin
      if (kill.valid[t] && dut.kill_branch[t]) begin
        n_branch_kills++;
        if (!dut.has_seg[t]) fail($sformatf("branch kill of t%0d, which holds no segment", t));
      end
    end

    // progress bound on hold
    for (int t = 0; t < T_N; t++) begin
      if (recov.hold[t]) hold_len[t]++;
      else hold_len[t] = 0;
      if (hold_len[t] == 2000) fail($sformatf("t%0d held for 2000 cycles", t));
    end
  endfunction

  int hold_len[T_N];

  // event trace for a window of cycles (+trace_from= +trace_to=)
  int trace_from = NEVER;
  int trace_to = -1;

  function automatic void trace_cycle();
    string line;
    line = $sformatf("%0d hold=%b", cyc, recov.hold);
    for (int t = 0; t < T_N; t++) begin
      if (kill.valid[t])
        line = {
          line,
          $sformatf(
              " kill t%0d@%0d(br=%0d walk=%0d back=%0d)",
              t,
              kill.seq[t],
              dut.kill_branch[t],
              dut.u_walk.walk_q[t],
              dut.u_walk.back_q[t]
          )
        };
    end
    if (recov.req_valid)
      line = {
        line,
        $sformatf(" req t%0d commit=%0d ckpt=%0d", recov.req_tid, recov.req_commit, recov.req_ckpt)
      };
    for (int i = 0; i < W; i++) begin
      if (recov.undo_valid[i])
        line = {
          line,
          $sformatf(
              " undo t%0d %0d<-%0d",
              recov.undo_tid,
              map_index(
                  recov.undo_areg[i]
              ),
              recov.undo_preg[i]
          )
        };
    end
    foreach (ds_grp[i])
    line = {line, $sformatf(" ds t%0d:%0d@%0d", ds_grp[i].tid, ds_grp[i].seq, ds_grp[i].rob)};
    for (int p = 0; p < NB; p++) begin
      if (br_valid[p])
        line = {
          line,
          $sformatf(
              " br t%0d:%0d mis=%0d ck=%0d/%0d",
              br_tid[p],
              br_seq[p],
              br_mispredict[p],
              br_ckpt_valid[p],
              br_ckpt[p]
          )
        };
    end
    for (int s = 0; s < W; s++)
    if (rt_valid[s]) line = {line, $sformatf(" rt t%0d:%0d", rt[s].tid, rt[s].seq)};
    $display("%s", line);
  endfunction

  // ---------------------------------------------------------------------------
  // Interrupts, configuration flushes, offline release
  // ---------------------------------------------------------------------------
  int irq_drop  [T_N];
  int flush_rest[T_N];

  function automatic void drive_control();
    for (int t = 0; t < T_N; t++) begin
      if (irq_req[t] && irq_ack[t]) begin
        if (irq_drop[t] == 0) irq_req[t] = 1'b0;
        else irq_drop[t]--;
      end else if (!irq_req[t] && traffic_on && !quiet[t] && rng.chance(p_irq)) begin
        irq_req[t]  = 1'b1;
        irq_drop[t] = int'(rng.below(4));
      end
      if (flush_rest[t] > 0) flush_rest[t]--;
      // The checker reads a request two cycles after its acknowledge as the
      // same request, so a new one waits a cycle longer.
      if (thr.flush_ack[t]) begin
        thr.flush_req[t] = 1'b0;
        flush_rest[t]    = 3;
      end else if (!thr.flush_req[t] && flush_rest[t] == 0 && traffic_on && !quiet[t] && rng.chance(
              p_flush
          )) begin
        thr.flush_req[t]    = 1'b1;
        thr.flush_report[t] = rng.chance(500);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clocking
  // ---------------------------------------------------------------------------
  // per-cycle work runs in the clocked processes below; tests only wait
  bit started;

  always @(posedge clk) begin
    if (started) begin
      #1;
      cyc++;
      ctl.init = '0;
      drive_control();
      drive_cycle();
    end
  end

  always @(negedge clk) begin
    if (started) observe_cycle();
  end

  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic run(int n);
    repeat (n) step();
  endtask

  // ---------------------------------------------------------------------------
  // Directed scripts
  // ---------------------------------------------------------------------------
  RobOp restart_ops[T_N][$];

  // after a kill the script restarts with its recovery ops
  function automatic void script_restart(int t);
    script[t] = restart_ops[t];
    restart_ops[t] = {};
  endfunction

  function automatic RobOp alu(int t, int latency);
    RobOp op;
    op = make_op(t, OC_ALU);
    op.adst    = '{valid: 1'b1, fp: 1'b0, idx: AREG_W'(1 + rng.below(31))};
    op.latency = latency;
    return op;
  endfunction

  function automatic RobOp branch(int t, bit mispredict, bit ckpt);
    RobOp op;
    op = make_op(t, OC_BRANCH);
    op.mispredict = mispredict;
    op.want_ckpt = ckpt;
    op.force_ckpt = ckpt;
    op.withhold = 1'b1;
    op.latency = 1;
    return op;
  endfunction

  function automatic int count_after(int t, int c);
    int n;
    n = 0;
    foreach (live[t][i]) if (live[t][i].ds_cycle > c && live[t][i].ds_cycle != NEVER) n++;
    return n;
  endfunction

  // R3 case. A mispredicted branch reaches the head with completed wrong-path ops
  // behind it, and none of them may retire.
  task automatic test_r3();
    RobOp b;
    RobOp tail[$];
    int kill_at;
    scripted[0] = 1'b1;
    b = branch(0, 1'b1, 1'b1);
    script[0].push_back(b);
    for (int i = 0; i < 12; i++) begin
      RobOp op;
      op = alu(0, 1);
      script[0].push_back(op);
      tail.push_back(op);
    end
    for (int i = 0; i < 8; i++) restart_ops[0].push_back(alu(0, 1 + i));
    run(30);
    foreach (tail[i]) begin
      if (tail[i].done_vis > cyc) fail("R3 setup: wrong-path op not completed");
    end
    if (live[0].size() == 0 || live[0][0] != b) fail("R3 setup: branch is not the oldest op");
    let_go(b);
    run(60);
    foreach (tail[i]) begin
      if (tail[i].retire_cycle != NEVER)
        fail($sformatf("R3: wrong-path op %0d retired", tail[i].seq));
      if (tail[i].kill_cycle == NEVER)
        fail($sformatf("R3: wrong-path op %0d not killed", tail[i].seq));
    end
    if (b.retire_cycle == NEVER) fail("R3: the branch did not retire");
    kill_at = tail[0].kill_cycle;
    if (kill_at != b.resolve_pin + 2) fail("R3: kill not two cycles after the resolution pins");
  endtask

  // R4 case. An older branch mispredicts during the forward walk of a younger one,
  // after new ops reused entries behind the walker.
  task automatic test_r4();
    RobOp b1;
    RobOp b2;
    int   kill2;
    bit   reused;
    bit   walking;
    scripted[0] = 1'b1;
    b1 = branch(0, 1'b1, 1'b1);
    script[0].push_back(b1);
    for (int i = 0; i < 5; i++) script[0].push_back(alu(0, 2));
    b2 = branch(0, 1'b1, 1'b1);
    script[0].push_back(b2);
    for (int i = 0; i < 90; i++) script[0].push_back(alu(0, 3));
    for (int i = 0; i < 24; i++) restart_ops[0].push_back(alu(0, 2));
    run(60);
    if (b2.ds_cycle == NEVER) fail("R4 setup: younger branch not dispatched");
    let_go(b2);
    run(3);
    kill2  = cyc;
    reused = 1'b0;
    for (int n = 0; n < 200 && !reused; n++) begin
      step();
      walking = dut.u_walk.walk_q[0];
      reused  = count_after(0, kill2) >= 10 && walking;
    end
    if (!reused) fail("R4 setup: no reuse behind a pending forward walk");
    // the new path restarts after the older branch
    for (int i = 0; i < 10; i++) restart_ops[0].push_back(alu(0, 1));
    let_go(b1);
    run(400);
  endtask

  // R10 case. An older branch with a checkpoint resolves during the backward walk
  // of a younger branch without one.
  task automatic test_r10();
    RobOp b1;
    RobOp b2;
    bit   undoing;
    scripted[0] = 1'b1;
    b1 = branch(0, 1'b1, 1'b1);
    script[0].push_back(b1);
    for (int i = 0; i < 4; i++) script[0].push_back(alu(0, 2));
    b2 = branch(0, 1'b1, 1'b0);
    script[0].push_back(b2);
    for (int i = 0; i < 30; i++) script[0].push_back(alu(0, 2));
    for (int i = 0; i < 10; i++) restart_ops[0].push_back(alu(0, 2));
    run(50);
    if (b2.ckpt_valid) fail("R10 setup: the younger branch took a checkpoint");
    let_go(b2);
    undoing = 1'b0;
    for (int n = 0; n < 100 && n_undo_writes < 6; n++) step();
    undoing = dut.u_walk.back_q[0];
    if (!undoing || n_undo_writes < 6) fail("R10 setup: backward walk not in progress");
    for (int i = 0; i < 10; i++) restart_ops[0].push_back(alu(0, 1));
    let_go(b1);
    run(400);
  endtask

  // An exception reaches the head in the cycle its interrupt is due. The
  // exception is reported first and the interrupt follows at the next boundary.
  task automatic test_exc_irq();
    RobOp e;
    int   kinds[$];
    scripted[0] = 1'b1;
    e = alu(0, 1);
    e.exc = 1'b1;
    e.cause = cause_t'(5);
    e.withhold = 1'b1;
    script[0].push_back(e);
    for (int i = 0; i < 6; i++) script[0].push_back(alu(0, 1));
    for (int i = 0; i < 6; i++) restart_ops[0].push_back(alu(0, 1));
    run(20);
    if (live[0].size() == 0 || live[0][0] != e) fail("exception setup: op is not the oldest");
    let_go(e);
    for (int n = 0; n < 40 && e.exc_vis == NEVER; n++) step();
    if (e.exc_vis == NEVER || e.exc_vis <= cyc) fail("exception setup: no writeback placed");
    while (cyc < e.exc_vis - 1) step();
    irq_req[0] = 1'b1;
    for (int n = 0; n < 40 && kinds.size() < 2; n++) begin
      step();
      if (trap_valid[0]) kinds.push_back(int'(trap_kind[0]));
    end
    if (kinds.size() != 2)
      fail($sformatf("exception and interrupt: %0d trap reports", kinds.size()));
    else if (kinds[0] != int'(TRAP_EXC) || kinds[1] != int'(TRAP_INTR))
      fail($sformatf("exception and interrupt: trap kinds %0d then %0d", kinds[0], kinds[1]));
    run(100);
  endtask

  // The walker's offline turn. The other threads keep the walker busy with
  // backward and forward walks of mispredicted branches without checkpoints
  // while thread 0 releases its committed registers. Every committed entry
  // of thread 0 holds a register, so each turn releases at least one of them
  // and no more than LANE_TURN-1 cycles may pass between two such releases.
  // The whole release must finish within 33 turns.
  localparam int OFFLINE_BOUND = 33 * LANE_TURN + LANE_TURN;

  int round_ops = 40;
  int round_latency = 8;

  function automatic void walk_round(int t);
    RobOp b;
    b = branch(t, 1'b1, 1'b0);
    b.withhold = 1'b0;
    b.latency  = round_latency;
    restart_ops[t].push_back(b);
    for (int i = 0; i < round_ops; i++) restart_ops[t].push_back(alu(t, 1));
  endfunction

  function automatic bit thread_drained(int t);
    if (script[t].size() != 0 || count_inflight(t) != 0 || !thr.idle[t]) return 1'b0;
    foreach (ts_grp[i]) if (ts_grp[i].tid == t) return 1'b0;
    foreach (live[t][i]) if (live[t][i].retire_cycle == NEVER) return 1'b0;
    return 1'b1;
  endfunction

  task automatic test_offline_turn();
    RobOp op;
    int   waited;
    int   busy;
    int   gap;
    int   worst_gap;
    int   first_at;
    bit   served;
    bit   committed[int];

    void'($value$plusargs("round_ops=%d", round_ops));
    void'($value$plusargs("round_latency=%d", round_latency));

    // thread 0 maps every integer and FP register
    for (int i = 1; i < NUM_AREGS; i++) begin
      op = alu(0, 1);
      op.adst.idx = AREG_W'(i);
      script[0].push_back(op);
    end
    for (int i = 0; i < NUM_AREGS; i++) begin
      op = make_op(0, OC_FPU);
      op.adst    = '{valid: 1'b1, fp: 1'b1, idx: AREG_W'(i)};
      op.latency = 1;
      script[0].push_back(op);
    end

    // the other threads walk round after round
    for (int t = 1; t < T_N; t++) begin
      scripted[t] = 1'b1;
      walk_round(t);
      script_restart(t);
      walk_round(t);
    end
    for (int n = 0; n < 400 && !thread_drained(0); n++) begin
      step();
      for (int t = 1; t < T_N; t++) if (restart_ops[t].size() == 0) walk_round(t);
    end
    for (int i = 0; i < MAP_ENTRIES; i++) begin
      if (cmt[0][i] == '0 && i != 0) fail($sformatf("offline setup: entry %0d not mapped", i));
    end
    if (!thr.idle[0]) fail("offline setup: thread 0 not idle");

    // release while the walks go on
    ctl.state[0] = TS_RELEASING;
    for (int i = 0; i < MAP_ENTRIES; i++) begin
      if (cmt[0][i] != '0) begin
        int key;
        key = int'({i >= NUM_AREGS, cmt[0][i]});
        if (!owe_rel.exists(key)) owe_rel[key] = 0;
        owe_rel[key]++;
        committed[key] = 1'b1;
      end
    end
    thr.release_req[0] = 1'b1;
    waited    = 0;
    busy      = 0;
    gap       = 0;
    worst_gap = 0;
    first_at  = -1;
    while (!thr.release_done[0] && waited < 1000) begin
      step();
      waited++;
      if ((dut.u_walk.walk_q | dut.u_walk.back_q) >> 1 != '0) busy++;
      served = 1'b0;
      for (int s = 0; s < W; s++) begin
        if (release_bus.rel_valid[s] && committed.exists(tag_key(release_bus.rel_tag[s])))
          served = 1'b1;
      end
      if (served && first_at < 0) first_at = waited;
      gap = served ? 0 : gap + 1;
      if (first_at >= 0 && gap > worst_gap) worst_gap = gap;
      for (int t = 1; t < T_N; t++) if (restart_ops[t].size() == 0) walk_round(t);
    end
    $display("offline release of thread 0 took %0d cycles, %0d with a walk pending, first release after %0d, longest gap %0d",
             waited, busy, first_at, worst_gap);
    if (first_at < 0 || first_at > LANE_TURN + 1)
      fail($sformatf("first offline release after %0d cycles", first_at));
    if (worst_gap > LANE_TURN - 1)
      fail($sformatf("%0d cycles between two offline releases", worst_gap));
    if (!thr.release_done[0]) fail("offline release of thread 0 did not finish");
    else if (waited > OFFLINE_BOUND)
      fail($sformatf("offline release took %0d cycles, bound %0d", waited, OFFLINE_BOUND));
    // The edge build has one other thread, whose walks leave the walker idle
    // between rounds, so the busy share is required of the main build only.
    if (T_N > 2 && busy * 4 < waited * 3)
      fail($sformatf("walker busy in only %0d of %0d release cycles", busy, waited));

    thr.release_req[0] = 1'b0;
    for (int i = 0; i < MAP_ENTRIES; i++) cmt[0][i] = '0;
    run(3);
    ctl.state[0] = TS_PARKED;
    for (int t = 1; t < T_N; t++) restart_ops[t] = {};
    run(200);
  endtask

  // Heads held across idle cycles. Each trial places a withheld op at a new
  // offset of its segment behind a few ops that retire, keeps it at the head
  // for 1 to 9 cycles with completed ops waiting behind it, and then lets it
  // go, first on every thread at once and then on thread 0 alone while the
  // others retire. Thread 0 is then left empty, parked, and taken offline
  // and back for the same spans.
  localparam int HOLD_TRIALS = 4 * SEG_ENTRIES;

  function automatic bit all_retired(RobOp ops[$]);
    foreach (ops[i]) if (ops[i].retire_cycle == NEVER) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_retired(RobOp ops[$], string what);
    for (int n = 0; n < 400 && !all_retired(ops); n++) step();
    if (!all_retired(ops)) fail($sformatf("head hold: %s did not retire", what));
  endtask

  task automatic test_head_hold();
    RobOp ops[$];
    RobOp held;
    RobOp heads[T_N];
    RobOp lasts[T_N];
    bit   ready;
    int   span;

    // every thread held at its head at once, so nothing retires
    for (int t = 1; t < T_N; t++) scripted[t] = 1'b1;
    for (int trial = 0; trial < HOLD_TRIALS; trial++) begin
      span = 1 + trial % 9;
      ops  = {};
      for (int t = 0; t < T_N; t++) begin
        for (int i = 0; i < 1 + (trial + 3 * t) % SEG_ENTRIES; i++) begin
          ops.push_back(alu(t, 1));
          script[t].push_back(ops[$]);
        end
        heads[t]          = alu(t, 1);
        heads[t].withhold = 1'b1;
        ops.push_back(heads[t]);
        script[t].push_back(heads[t]);
        for (int i = 0; i < SEG_ENTRIES; i++) begin
          ops.push_back(alu(t, 1));
          script[t].push_back(ops[$]);
        end
        lasts[t] = ops[$];
      end
      ready = 1'b0;
      for (int n = 0; n < 200 && !ready; n++) begin
        step();
        ready = 1'b1;
        for (int t = 0; t < T_N; t++)
          if (!(live[t].size() > 0 && live[t][0] == heads[t] && lasts[t].done_vis <= cyc))
            ready = 1'b0;
      end
      if (!ready) fail($sformatf("head hold trial %0d: not every thread is held at its head", trial));
      run(span);
      for (int t = 0; t < T_N; t++) let_go(heads[t]);
      wait_retired(ops, $sformatf("all-thread trial %0d", trial));
    end
    for (int t = 1; t < T_N; t++) scripted[t] = 1'b0;

    // held at the head with completed ops behind it
    for (int trial = 0; trial < HOLD_TRIALS; trial++) begin
      span = 1 + trial % 9;
      ops  = {};
      for (int i = 0; i < 1 + trial % SEG_ENTRIES; i++) ops.push_back(alu(0, 1));
      held          = alu(0, 1);
      held.withhold = 1'b1;
      ops.push_back(held);
      for (int i = 0; i < SEG_ENTRIES; i++) ops.push_back(alu(0, 1));
      foreach (ops[i]) script[0].push_back(ops[i]);
      for (int n = 0; n < 200 && !(live[0].size() > 0 && live[0][0] == held &&
                                   ops[$].done_vis <= cyc); n++)
        step();
      if (live[0].size() == 0 || live[0][0] != held || ops[$].done_vis > cyc)
        fail($sformatf("head hold trial %0d: the withheld op is not the head", trial));
      run(span);
      let_go(held);
      wait_retired(ops, $sformatf("trial %0d", trial));
    end

    // empty, then parked, between two bursts
    for (int trial = 0; trial < HOLD_TRIALS; trial++) begin
      span = 1 + trial % 9;
      ops  = {};
      for (int i = 0; i < 1 + trial % (2 * SEG_ENTRIES); i++) ops.push_back(alu(0, 1));
      foreach (ops[i]) script[0].push_back(ops[i]);
      wait_retired(ops, $sformatf("burst %0d", trial));
      run(span);
      if (trial % 2 == 1) begin
        flush(0, 1'b1);
        ctl.state[0] = TS_STOPPING;
        for (int n = 0; n < 50 && !thr.idle[0]; n++) step();
        // A parked thread gives back its last segment, so its next op may
        // start a fresh one
        ctl.state[0] = TS_PARKED;
        last_rob[0].delete();
        run(span);
        ctl.state[0] = TS_ACTIVE;
        kill_empty(0, trial);
      end
    end

    // offline, released and brought online again
    for (int trial = 0; trial < HOLD_TRIALS; trial++) begin
      span = 1 + trial % 9;
      ops  = {};
      for (int i = 0; i < 1 + trial % (2 * SEG_ENTRIES); i++) ops.push_back(alu(0, 1));
      foreach (ops[i]) script[0].push_back(ops[i]);
      wait_retired(ops, $sformatf("offline burst %0d", trial));
      take_offline(0, span);
      kill_empty(0, trial);
    end
    ops = {};
    for (int i = 0; i < 3 * SEG_ENTRIES; i++) ops.push_back(alu(0, 1));
    foreach (ops[i]) script[0].push_back(ops[i]);
    wait_retired(ops, "the last burst");
  endtask

  // A thread with nothing in flight killed at its next op, by an interrupt
  // or by a flush with a report, before it takes new ops
  task automatic kill_empty(int t, int trial);
    if (trial % 4 < 2) begin
      irq_req[t] = 1'b1;
      for (int n = 0; n < 50 && irq_req[t]; n++) step();
      if (irq_req[t]) fail($sformatf("t%0d interrupt of an empty thread not taken", t));
    end else begin
      flush(t, 1'b1);
    end
    run(1 + trial % 3);
  endtask

  // The request must stay low for two cycles after the last acknowledge,
  // one more than the rest count covers
  task automatic flush(int t, bit report);
    while (flush_rest[t] > 0) step();
    step();
    thr.flush_req[t]    = 1'b1;
    thr.flush_report[t] = report;
    for (int n = 0; n < 50 && thr.flush_req[t]; n++) step();
    if (thr.flush_req[t]) fail($sformatf("t%0d flush not acknowledged", t));
  endtask

  // Flush without a report, release the committed registers, stay OFFLINE
  // for span cycles and come online through the init pulse
  task automatic take_offline(int t, int span, bit irq_at_init = 1'b0);
    flush(t, 1'b0);
    ctl.state[t] = TS_STOPPING;
    for (int n = 0; n < 50 && !thr.idle[t]; n++) step();
    ctl.state[t] = TS_RELEASING;
    for (int i = 0; i < MAP_ENTRIES; i++) begin
      if (cmt[t][i] != '0) begin
        int key;
        key = int'({i >= NUM_AREGS, cmt[t][i]});
        if (!owe_rel.exists(key)) owe_rel[key] = 0;
        owe_rel[key]++;
      end
    end
    thr.release_req[t] = 1'b1;
    for (int n = 0; n < 400 && !thr.release_done[t]; n++) step();
    if (!thr.release_done[t]) fail($sformatf("t%0d offline release did not finish", t));
    step();
    thr.release_req[t] = 1'b0;
    ctl.state[t]       = TS_OFFLINE;
    for (int i = 0; i < MAP_ENTRIES; i++) begin
      cmt[t][i]  = '0;
      spec[t][i] = '0;
    end
    run(span);
    ctl.init[t] = 1'b1;
    if (irq_at_init) irq_req[t] = 1'b1;
    step();
    ctl.state[t]   = TS_ACTIVE;
    first_seq[t]   = '0;
    retired_log[t] = {};
    gen_seq[t]     = '0;
    last_rob[t].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Kills close together, kills of a thread just online, and stops
  // ---------------------------------------------------------------------------
  localparam int TWICE_TRIALS  = 8 * SEG_ENTRIES;
  localparam int ONLINE_TRIALS = 2 * SEG_ENTRIES;
  localparam int STOP_TRIALS   = 4 * SEG_ENTRIES;

  int n_twice_next;
  int n_twice_planned;
  int n_online_early;
  int n_stop_in_walk;
  int n_stop_after_kill;
  int n_parks;
  int stop_kill_at;

  function automatic void add_path(int t, int n, int latency, ref RobOp ops[$]);
    for (int i = 0; i < n; i++) begin
      RobOp op;
      op = alu(t, latency);
      ops.push_back(op);
      restart_ops[t].push_back(op);
    end
  endfunction

  task automatic wait_written(RobOp op, string what);
    for (int n = 0; n < 300 && op.ds_cycle == NEVER; n++) step();
    if (op.ds_cycle == NEVER) fail($sformatf("%s: %s never dispatched", what, op_name(op)));
  endtask

  task automatic wait_done(RobOp ops[$], string what);
    for (int n = 0; n < 600 && !all_retired(ops); n++) step();
    if (!all_retired(ops)) fail($sformatf("%s did not retire", what));
  endtask

  // Two mispredicted branches of thread 0 resolve one to three cycles apart,
  // the younger first, so that the kill at the older one lands while the room
  // of the first kill is still zero. Thread 0 picks with the engine's timing
  // and restarts at once on each new path.
  task automatic test_kill_twice();
    RobOp b1;
    RobOp b2;
    RobOp last;
    RobOp path[$];
    int   gap;
    int   k1;
    int   k2;
    engine_pick = 1'b1;
    for (int trial = 0; trial < TWICE_TRIALS; trial++) begin
      gap = 1 + trial % 3;
      for (int i = 0; i < trial % SEG_ENTRIES; i++) script[0].push_back(alu(0, 1));
      b1 = branch(0, 1'b1, (trial / 2) % 2 == 0);
      script[0].push_back(b1);
      for (int i = 0; i < 1 + (trial / 3) % SEG_ENTRIES; i++) script[0].push_back(alu(0, 2));
      b2 = branch(0, 1'b1, trial % 2 == 0);
      script[0].push_back(b2);
      for (int i = 0; i < 1 + (trial * 5) % (3 * SEG_ENTRIES); i++) script[0].push_back(alu(0, 3));
      last = script[0][$];
      path = {};
      add_path(0, 2 * SEG_ENTRIES, 1, path);
      wait_written(last, $sformatf("kill twice trial %0d", trial));

      let_go(b2);
      k1 = -1;
      k2 = -1;
      for (int n = 1; n < 30 && k2 < 0; n++) begin
        step();
        if (n == gap) let_go(b1);
        if (kill.valid[0] && kill.seq[0] == b2.seq + 1'b1 && k1 < 0) begin
          k1   = cyc;
          path = {};
          add_path(0, 2 * SEG_ENTRIES + trial % SEG_ENTRIES, 1, path);
        end
        if (kill.valid[0] && kill.seq[0] == b1.seq + 1'b1) k2 = cyc;
      end
      // A resolution that found no free branch port slips a cycle, and the
      // older kill then covers the younger branch.
      if (k2 < 0) begin
        fail($sformatf("kill twice trial %0d: no kill at the older branch", trial));
        continue;
      end
      if (k1 >= 0 && k2 - k1 == gap) n_twice_planned++;
      if (k1 >= 0 && k2 - k1 == 1) n_twice_next++;
      path.push_back(b1);
      wait_done(path, $sformatf("kill twice trial %0d, the path after the older branch", trial));
    end
    engine_pick = 1'b0;
    $display("kill twice: %0d of %0d trials at the planned gap, %0d with the kills in consecutive cycles",
             n_twice_planned, TWICE_TRIALS, n_twice_next);
    if (n_twice_next == 0) fail("kill twice: no second kill landed in the cycle after the first");
  endtask

  // Thread 0 is taken offline and brought online with a kill as early as one
  // can reach it: an interrupt already pending at the init pulse, or a park
  // flush requested in the first ACTIVE cycle. A kill in the init cycle
  // itself needs an event in the cycle before, when the thread is OFFLINE.
  // Half the trials pick with the engine's timing.
  task automatic test_kill_online();
    RobOp ops[$];
    RobOp path[$];
    int   init_at;
    int   killed_at;
    int   earliest;
    earliest = NEVER;
    for (int trial = 0; trial < ONLINE_TRIALS; trial++) begin
      engine_pick = trial % 2 == 1;
      ops = {};
      for (int i = 0; i < 1 + trial % (2 * SEG_ENTRIES); i++) ops.push_back(alu(0, 1));
      foreach (ops[i]) script[0].push_back(ops[i]);
      wait_done(ops, $sformatf("online trial %0d, the burst", trial));
      take_offline(0, 1 + trial % 5, trial % 4 < 2);

      // take_offline leaves the thread ACTIVE in the cycle after its init
      init_at = cyc - 1;
      ops     = {};
      for (int i = 0; i < SEG_ENTRIES + trial % SEG_ENTRIES; i++) ops.push_back(alu(0, 1));
      foreach (ops[i]) script[0].push_back(ops[i]);
      path = {};
      add_path(0, SEG_ENTRIES + trial % 3, 1, path);
      killed_at = -1;
      if (trial % 4 < 2) begin
        for (int n = 0; n < 30 && killed_at < 0; n++) begin
          if (kill.valid[0]) killed_at = cyc;
          else step();
        end
      end else begin
        step();
        park_threads(T_N'(1), 1 + trial % 3);
        killed_at = stop_kill_at;
      end
      if (killed_at < 0) begin
        fail($sformatf("online trial %0d: no kill", trial));
        continue;
      end
      if (killed_at - init_at < earliest) earliest = killed_at - init_at;
      if (killed_at - init_at <= 3) n_online_early++;
      wait_done(path, $sformatf("online trial %0d, the path after the kill", trial));
    end
    engine_pick = 1'b0;
    $display("kill after online: %0d of %0d kills in the three cycles after the init pulse, earliest %0d cycles after it",
             n_online_early, ONLINE_TRIALS, earliest);
    if (n_online_early == 0) fail("kill after online: no kill in the three cycles after the init pulse");
  endtask

  // Stop the threads of the mask as sf_cfg does. Each raises its flush with a
  // report, waits after the acknowledge for thr.idle, parks in the cycle
  // after it and comes back after the rest.
  task automatic park_threads(bit [T_N-1:0] mask, int rest);
    bit [T_N-1:0] acked;
    bit [T_N-1:0] settled;
    bit [T_N-1:0] parked;
    for (int t = 0; t < T_N; t++) begin
      if (!mask[t]) continue;
      ctl.state[t]        = TS_STOPPING;
      thr.flush_req[t]    = 1'b1;
      thr.flush_report[t] = 1'b1;
    end
    acked        = '0;
    settled      = '0;
    parked       = '0;
    stop_kill_at = -1;
    for (int n = 0; n < 800 && parked != mask; n++) begin
      step();
      for (int t = 0; t < T_N; t++) begin
        if (!mask[t]) continue;
        if (settled[t] && !parked[t]) begin
          ctl.state[t] = TS_PARKED;
          parked[t]    = 1'b1;
          n_parks++;
          // the last segment goes back, so the next op may open a fresh one
          last_rob[t].delete();
        end else if (acked[t] && !settled[t] && thr.idle[t]) begin
          settled[t] = 1'b1;
        end
        if (t == 0 && thr.flush_ack[0] && kill.valid[0]) begin
          stop_kill_at = cyc;
          if (dut.u_walk.walk_q[0]) n_stop_in_walk++;
        end
        if (!thr.flush_req[t]) acked[t] = 1'b1;
      end
    end
    if (parked != mask) fail($sformatf("stop of threads %b: only %b parked", mask, parked));
    run(rest);
    for (int t = 0; t < T_N; t++) if (mask[t]) ctl.state[t] = TS_ACTIVE;
  endtask

  // Stops of thread 0 with ops in the ROB, during the walk of a mispredict,
  // and with the flush requested in the mispredict's kill cycle, so that the
  // flush kill follows it two cycles later. In a quarter of the trials every
  // thread stops at once, so that the committed-table restores queue.
  task automatic test_stop_idle();
    RobOp ops[$];
    RobOp b;
    RobOp path[$];
    int   kind;
    int   mispredict_at;
    for (int trial = 0; trial < STOP_TRIALS; trial++) begin
      kind = trial % 4;
      ops  = {};
      for (int i = 0; i < 1 + trial % SEG_ENTRIES; i++) ops.push_back(alu(0, 1));
      b = null;
      if (kind == 1 || kind == 2) begin
        b = branch(0, 1'b1, (trial / 4) % 2 == 0);
        ops.push_back(b);
        path = {};
        add_path(0, SEG_ENTRIES + trial % SEG_ENTRIES, 4, path);
      end
      for (int i = 0; i < SEG_ENTRIES + trial % (2 * SEG_ENTRIES); i++) ops.push_back(alu(0, 20));
      foreach (ops[i]) script[0].push_back(ops[i]);
      wait_written(ops[$], $sformatf("stop trial %0d", trial));
      mispredict_at = -1;
      if (b != null) begin
        let_go(b);
        for (int n = 0; n < 30 && mispredict_at < 0; n++) begin
          step();
          if (kill.valid[0] && kill.seq[0] == b.seq + 1'b1) mispredict_at = cyc;
        end
        if (mispredict_at < 0) fail($sformatf("stop trial %0d: no mispredict kill", trial));
        if (kind == 1) run(1 + trial % 6);
      end
      park_threads(kind == 3 ? '1 : T_N'(1), 1 + trial % 3);
      if (stop_kill_at < 0) fail($sformatf("stop trial %0d: no flush kill of thread 0", trial));
      if (kind == 2 && mispredict_at >= 0 && stop_kill_at == mispredict_at + 2) n_stop_after_kill++;
      restart_ops[0] = {};
    end
    $display("stops: %0d parks, %0d flush kills of thread 0 during its walk, %0d two cycles after a mispredict kill",
             n_parks, n_stop_in_walk, n_stop_after_kill);
    if (n_stop_in_walk == 0) fail("stops: no flush kill landed during a walk");
    if (n_stop_after_kill == 0) fail("stops: no flush kill came two cycles after a mispredict kill");
  endtask

  // Thread 0 stops with several segments of ops in the ROB while the other
  // threads keep the walker busy with the backward and forward walks of
  // mispredicted branches without checkpoints. Its flush walk must end, and
  // the thread park, within the change bound of a park.
  localparam int CHANGE_BOUND = 1500;

  task automatic test_stop_walks();
    RobOp ops[$];
    int   asked_at;
    int   killed_at;
    int   idle_at;
    int   starved;
    int   worst;
    int   steps;
    int   undo_busy;
    bit   acked;

    void'($value$plusargs("round_ops=%d", round_ops));
    void'($value$plusargs("round_latency=%d", round_latency));
    for (int t = 1; t < T_N; t++) begin
      scripted[t] = 1'b1;
      walk_round(t);
      script_restart(t);
      walk_round(t);
    end
    for (int i = 0; i < 6 * SEG_ENTRIES; i++) ops.push_back(alu(0, 400));
    foreach (ops[i]) script[0].push_back(ops[i]);
    for (int n = 0; n < 400 && ops[$].ds_cycle == NEVER; n++) begin
      step();
      for (int t = 1; t < T_N; t++) if (restart_ops[t].size() == 0) walk_round(t);
    end
    if (ops[$].ds_cycle == NEVER) fail("stop behind walks: thread 0 did not fill its segments");
    run(20);

    ctl.state[0]        = TS_STOPPING;
    thr.flush_req[0]    = 1'b1;
    thr.flush_report[0] = 1'b1;
    asked_at  = cyc;
    killed_at = -1;
    idle_at   = -1;
    acked     = 1'b0;
    starved   = 0;
    worst     = 0;
    steps     = 0;
    undo_busy = 0;
    while (idle_at < 0 && cyc - asked_at < 2 * CHANGE_BOUND) begin
      step();
      for (int t = 1; t < T_N; t++) if (restart_ops[t].size() == 0) walk_round(t);
      if (acked && thr.idle[0]) idle_at = cyc;
      if (thr.flush_ack[0] && kill.valid[0]) killed_at = cyc;
      if (!thr.flush_req[0]) acked = 1'b1;
      if (killed_at >= 0 && dut.u_walk.want_undo != '0) undo_busy++;
      if (dut.u_walk.walk_q[0] && !dut.u_walk.back_q[0] && cyc - killed_at > 2) begin
        if (dut.wk_clr_valid != '0 && dut.wk_free_tid == tid_t'(0)) begin
          steps++;
          starved = 0;
        end else begin
          starved++;
          if (starved > worst) worst = starved;
        end
      end
    end
    $display("stop behind walks: flush kill %0d cycles after the request, idle %0d cycles after the kill with backward walks pending in %0d of them, %0d walker steps of thread 0, longest wait for one %0d cycles",
             killed_at - asked_at, idle_at - killed_at, undo_busy, steps, worst);
    if (killed_at < 0) fail("stop behind walks: no flush kill");
    if (undo_busy == 0) fail("stop behind walks: no backward walk was pending during the flush walk");
    if (idle_at < 0 || idle_at - asked_at >= CHANGE_BOUND)
      fail($sformatf("stop behind walks: thread 0 not idle within %0d cycles of its flush request",
                     CHANGE_BOUND));
    step();
    ctl.state[0] = TS_PARKED;
    last_rob[0].delete();
    for (int t = 1; t < T_N; t++) restart_ops[t] = {};
    run(200);
  endtask

  // ---------------------------------------------------------------------------
  // Full retire width past a mispredicted branch
  // ---------------------------------------------------------------------------
  // A divide at the head holds W-1 ops and a mispredicted branch behind it
  // until the branch's new path has completed. From the report that holds the
  // divide on, every report must be full until fewer than W ops of the burst
  // remain, so the branch retires in the next report with the first W-1 ops
  // of its new path. The first trial restores from a checkpoint and the
  // second walks back.
  localparam int BURST_PATH = 14 * W;

  // retire report lanes of thread 0, by report cycle
  bit   log_reports;
  seq_t report_seq[int][$];

  function automatic bit all_complete(RobOp ops[$]);
    foreach (ops[i]) if (ops[i].ds_cycle == NEVER || ops[i].done_vis > cyc) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string seq_list(seq_t seqs[$]);
    string text;
    text = "";
    foreach (seqs[i]) text = {text, $sformatf(" %0d", seqs[i])};
    return text;
  endfunction

  task automatic burst_trial(int trial);
    RobOp  setup[$];
    RobOp  older[$];
    RobOp  wrong[$];
    RobOp  path[$];
    RobOp  burst[$];
    RobOp  div;
    RobOp  b;
    seq_t  expect_seq[$];
    string what;
    int    first;
    int    next;
    int    count;
    int    shared;

    what = $sformatf("mispredict burst trial %0d", trial);
    report_seq.delete();
    log_reports = 1'b1;

    // li to x1 .. x7
    for (int i = 1; i <= 7; i++) begin
      setup.push_back(alu(0, 1));
      setup[$].adst.idx = AREG_W'(i);
      script[0].push_back(setup[$]);
    end
    wait_done(setup, {what, ", the setup ops"});

    // divide, W-1 independent ops, branch, then the wrong path
    div            = make_op(0, OC_DIV);
    div.adst       = '{valid: 1'b1, fp: 1'b0, idx: AREG_W'(8)};
    div.withhold   = 1'b1;
    div.latency    = 1;
    b              = branch(0, 1'b1, trial == 0);
    script[0].push_back(div);
    for (int i = 0; i < W - 1; i++) begin
      older.push_back(alu(0, 1));
      script[0].push_back(older[$]);
    end
    script[0].push_back(b);
    for (int i = 0; i < W; i++) begin
      wrong.push_back(alu(0, 1));
      script[0].push_back(wrong[$]);
    end
    add_path(0, BURST_PATH, 1, path);
    wait_written(wrong[$], what);
    for (int n = 0; n < 40 && !(all_complete(older) && all_complete(wrong)); n++) step();

    // resolution and kill
    let_go(b);
    for (int n = 0; n < 40 && wrong[0].kill_cycle == NEVER; n++) step();
    if (wrong[0].kill_cycle == NEVER) begin
      fail($sformatf("%s: the wrong path was not killed", what));
      return;
    end
    if (wrong[0].kill_cycle != b.resolve_pin + 2)
      fail($sformatf("%s: kill in cycle %0d for a resolution on the pins in cycle %0d", what,
                     wrong[0].kill_cycle, b.resolve_pin));

    // The divide completes only after the whole new path.
    for (int n = 0; n < 600 && !all_complete(path); n++) step();
    if (!all_complete(path)) fail($sformatf("%s: the new path did not complete", what));
    if (b.retire_cycle != NEVER || div.done_vis != NEVER)
      fail($sformatf("%s: the divide or the branch is no longer held", what));
    let_go(div);

    burst = {div};
    foreach (older[i]) burst.push_back(older[i]);
    burst.push_back(b);
    foreach (path[i]) burst.push_back(path[i]);
    wait_done(burst, {what, ", the burst"});
    log_reports = 1'b0;

    // reports of the burst on the retire lanes
    first = -1;
    foreach (report_seq[c]) begin
      foreach (report_seq[c][l]) if (first < 0 && report_seq[c][l] == div.seq) first = c;
    end
    if (first < 0) begin
      fail($sformatf("%s: no retire report held the divide", what));
      return;
    end
    next = 0;
    for (int c = first; next < burst.size(); c++) begin
      count      = (burst.size() - next < W) ? burst.size() - next : W;
      expect_seq = {};
      for (int k = next; k < next + count; k++) expect_seq.push_back(burst[k].seq);
      if (!report_seq.exists(c) || report_seq[c] != expect_seq) begin
        fail($sformatf("%s: report of cycle %0d held [%s ], expected [%s ]", what, c,
                       report_seq.exists(c) ? seq_list(report_seq[c]) : "", seq_list(expect_seq)));
        break;
      end
      next += count;
    end

    // the branch and W-1 new-path ops in the cycle after the divide's group
    shared = 0;
    foreach (path[i]) if (path[i].retire_cycle == b.retire_cycle) shared++;
    if (b.retire_cycle != div.retire_cycle + 1 || shared != W - 1)
      fail($sformatf("%s: the branch retired %0d cycles after the divide with %0d new-path ops, expected 1 and %0d",
                     what, b.retire_cycle - div.retire_cycle, shared, W - 1));
    $display("%s: divide reported in cycle %0d, branch with %0d new-path ops in cycle %0d, %0d ops in %0d reports",
             what, first, shared, b.retire_cycle + 2, burst.size(),
             burst[$].retire_cycle - div.retire_cycle + 1);
  endtask

  task automatic test_mispredict_burst();
    for (int trial = 0; trial < 2; trial++) burst_trial(trial);
  endtask

  // ---------------------------------------------------------------------------
  // Drain, park, offline release and bring-up
  // ---------------------------------------------------------------------------
  task automatic drain_and_release();
    bit all_idle;
    int n;
    traffic_on = 1'b0;
    irq_req    = '0;
    n          = 0;
    all_idle   = 1'b0;
    while (!all_idle && n < 4000) begin
      step();
      n++;
      all_idle = (thr.idle == '1) && (thr.flush_req == '0) && ts_grp.size() == 0 &&
                 rn1_grp.size() == 0 && rn2_grp.size() == 0 && ds_grp.size() == 0;
      for (int t = 0; t < T_N; t++) begin
        foreach (live[t][i])
        if (live[t][i].retire_cycle == NEVER && live[t][i].kill_cycle == NEVER) all_idle = 1'b0;
      end
    end
    if (!all_idle) fail("threads did not drain");
    run(8);
    check_owed("after drain");
    for (int t = 0; t < T_N; t++) begin
      if (rob_ds.ld_occ[t] != '0 || rob_ds.st_occ[t] != '0) begin
        fail($sformatf(
             "t%0d load and store counts %0d and %0d after drain",
             t,
             rob_ds.ld_occ[t],
             rob_ds.st_occ[t]
             ));
      end
    end

    // parked threads give back their last segment
    for (int t = 0; t < T_N; t++) ctl.state[t] = TS_PARKED;
    run(6);
    if (int'(rob_ds.seg_free) != ROB_SEGS)
      fail($sformatf("%0d segments free after parking, expected %0d", rob_ds.seg_free, ROB_SEGS));
    for (int t = 0; t < T_N; t++) begin
      if (rob_ds.seg_occ[t] != '0)
        fail($sformatf("t%0d still holds %0d segments", t, rob_ds.seg_occ[t]));
    end

    // offline release of every committed register
    for (int t = 0; t < T_N; t++) begin
      ctl.state[t] = TS_RELEASING;
      for (int i = 0; i < MAP_ENTRIES; i++) begin
        if (cmt[t][i] != '0) begin
          int key;
          key = int'({i >= NUM_AREGS, cmt[t][i]});
          if (!owe_rel.exists(key)) owe_rel[key] = 0;
          owe_rel[key]++;
        end
      end
    end
    thr.release_req = '1;
    n = 0;
    while (thr.release_done != '1 && n < 200) begin
      step();
      n++;
    end
    if (thr.release_done != '1) fail("offline release did not finish");
    run(3);
    thr.release_req = '0;
    for (int t = 0; t < T_N; t++) for (int i = 0; i < MAP_ENTRIES; i++) cmt[t][i] = '0;
    run(3);
    check_owed("after offline release");
    for (int f = 0; f < 2; f++) begin
      int expect_free;
      expect_free = (f == 0) ? INT_PREGS - 1 : FP_PREGS - 1;
      if (((f == 0) ? free_int.size() : free_fp.size()) != expect_free) begin
        fail($sformatf(
             "file %0d has %0d free registers, expected %0d",
             f,
             (f == 0) ? free_int.size() : free_fp.size(),
             expect_free
             ));
      end
    end

    // After bring-up every committed table reads zero through a flush.
    for (int t = 0; t < T_N; t++) begin
      ctl.state[t] = TS_ACTIVE;
      first_seq[t] = '0;
      retired_log[t] = {};
      gen_seq[t] = '0;
      last_rob[t].delete();
    end
    ctl.init = '1;
    step();
    for (int t = 0; t < T_N; t++) begin
      thr.flush_req[t]    = 1'b1;
      thr.flush_report[t] = 1'b1;
    end
    n = 0;
    while (thr.flush_req != '0 && n < 50) begin
      step();
      n++;
    end
    run(10);
    if (thr.idle != '1) fail("threads not idle after bring-up");
  endtask

  function automatic void check_owed(string when);
    foreach (owe_rel[k]) begin
      if (owe_rel[k] != 0)
        fail($sformatf(
             "%s: release of %0d:%0d never came (%0d owed)",
             when,
             k >> PREG_W,
             k % (1 << PREG_W),
             owe_rel[k]
             ));
    end
    for (int t = 0; t < T_N; t++) begin
      for (int f = 0; f < 2; f++) begin
        if (owe_occ[t][f] != 0)
          fail($sformatf("%s: t%0d file %0d owes %0d count decrements", when, t, f, owe_occ[t][f]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    started = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 12000;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    rng          = new(longint'(seed));

    p_mispredict = 120;
    p_ckpt       = 650;
    p_exc        = 6;
    p_irq        = 2;
    p_flush      = 1;
    p_stale      = 150;
    p_long       = 40;
    traffic_on   = 1'b1;
    stop_issue   = 1'b0;
    engine_pick  = 1'b0;
    errors       = 0;
    next_uid     = 0;
    restore_due  = 1'b0;

    for (int t = 0; t < T_N; t++) begin
      gen_seq[t]      = '0;
      first_seq[t]    = '0;
      scripted[t]     = 1'b0;
      quiet[t]        = 1'b0;
      m_irq_ack[t]    = 1'b0;
      m_flush_ack[t]  = 1'b0;
      m_flush_late[t] = 1'b0;
      hold_len[t]     = 0;
      gate_from[t]    = -1;
      last_init[t]    = -100;
      owe_rel_thr[t]  = 0;
      irq_drop[t]     = 0;
      flush_rest[t]   = 0;
      owe_occ[t][0]   = 0;
      owe_occ[t][1]   = 0;
      for (int i = 0; i < MAP_ENTRIES; i++) begin
        spec[t][i] = '0;
        cmt[t][i]  = '0;
      end
    end
    for (int c = 0; c < CKPTS; c++) free_ckpt(c);
    for (int f = 0; f < 2; f++) begin
      reserved[f] = 0;
      for (int r = 0; r < NPREG; r++) refcnt[f][r] = 0;
      for (int r = 1; r < ((f == 0) ? INT_PREGS : FP_PREGS); r++) begin
        if (f == 0) free_int.push_back(r);
        else free_fp.push_back(r);
      end
    end
    for (int h = 0; h < HIST; h++) begin
      for (int t = 0; t < T_N; t++) begin
        room_seen[h][t] = 0;
        h_hold[h][t]   = 1'b0;
        h_kill_v[h][t] = 1'b0;
        h_irq[h][t]    = 1'b0;
        h_flush[h][t]  = 1'b0;
        h_block[h][t]  = 1'b0;
        h_state[h][t]  = TS_ACTIVE;
      end
      for (int p = 0; p < NB; p++) begin
        h_br_v[h][p]  = 1'b0;
        h_br_op[h][p] = null;
        h_res_v[h][p] = 1'b0;
      end
    end

    // directed tests run thread 0 alone against calm traffic on the others
    if (test_name != "random") begin
      for (int t = 1; t < T_N; t++) quiet[t] = 1'b1;
      p_irq = 0;
      p_flush = 0;
      scripted[0] = 1'b1;
      // In the R3 and burst cases thread 0 runs alone, so that it owns every
      // retire slot when the resolution lands.
      if (test_name inside {"r3", "mispredict_burst"}) for (int t = 1; t < T_N; t++) scripted[t] = 1'b1;
    end

    for (int t = 0; t < T_N; t++) ctl.state[t] = TS_ACTIVE;
    ctl.init          = '0;
    ctl.weight        = '0;
    ctl.starve_bound  = '0;
    ctl.limit         = '0;
    ctl.reserve       = '0;
    ctl.fence         = '0;
    ctl.replay_thresh = '0;
    thr.flush_req     = '0;
    thr.flush_report  = '0;
    thr.release_req   = '0;
    irq_req           = '0;
    hold_prev         = '0;
    rob_ds.valid      = '0;
    clear_pins();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cyc   = 0;
    for (int t = 0; t < T_N; t++) last_kill[t] = -1;
    drive_cycle();
    started = 1'b1;
    #1;

    case (test_name)
      "random":  run(run_cycles);
      "r3":      test_r3();
      "r4":      test_r4();
      "r10":     test_r10();
      "exc_irq": test_exc_irq();
      "offline_turn": test_offline_turn();
      "head_hold": test_head_hold();
      "kill_twice": test_kill_twice();
      "kill_online": test_kill_online();
      "stop_idle": test_stop_idle();
      "stop_walks": test_stop_walks();
      "mispredict_burst": test_mispredict_burst();
      default:   fail($sformatf("unknown test %s", test_name));
    endcase

    drain_and_release();

    if (test_name == "random") begin
      if (n_kill_in_walk == 0) fail("no kill arrived during a pending walk");
      if (n_kill_in_undo == 0 && !EDGE_BUILD) fail("no kill arrived during a backward walk");
      if (n_stale == 0) fail("no stale completion was sent");
      if (n_wide_in_walk == 0) fail("no retire wider than the reserved width during a walk");
      if (n_full_due == 0) fail("no cycle had enough ready ops to fill the retire lanes");
      if (n_table_checks == 0 || n_commit_checks == 0) fail("no recovery was checked");
      if (n_branch_kills == 0) fail("no branch kill was checked");
      if (n_room_holds == 0) fail("no tail room was checked after a kill");
      if (n_walk_timed == 0) fail("no walker clear was timed against a kill");
      if (n_gated_kills == 0) fail("no kill that left entries to walk was followed by a hold");
    end
    if (n_idle_checks == 0) fail("no idle thread was checked");
    if (n_rooms_offered == 0) fail("no offered tail room was checked");
    if (test_name == "r4" && n_kill_in_walk == 0) fail("R4: the second kill missed the walk");
    if (test_name == "r10" && n_kill_in_undo == 0)
      fail("R10: the second kill missed the backward walk");

    $display(
        "%s seed %0d: %0d cycles, %0d retired, %0d kills (%0d during walks, %0d during backward walks), %0d traps, %0d undo writes, %0d walker releases, %0d wide retires during walks, %0d stale, %0d table checks, %0d committed table checks, %0d cycles owed full lanes, %0d short in the walker's turn, longest retire wait %0d, %0d rooms checked after a kill, earliest walker clear %0d cycles after a kill (%0d timed)",
        test_name, seed, cyc, n_retired, n_kills, n_kill_in_walk, n_kill_in_undo, n_traps,
        n_undo_writes, n_walk_rel, n_wide_in_walk, n_stale, n_table_checks, n_commit_checks,
        n_full_due, n_turn_short, worst_wait, n_room_holds, first_walk, n_walk_timed);
    $display("%s seed %0d: %0d idle thread cycles, %0d offered rooms and %0d kills followed by a hold, checked against the entries the walker owes",
             test_name, seed, n_idle_checks, n_rooms_offered, n_gated_kills);
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
