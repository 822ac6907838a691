// =============================================================================
// tb_thread_sel.sv : thread select and dispatch unit testbench
// =============================================================================

module tb_thread_sel;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int NT       = NUM_THREADS;
  localparam int W        = WIDTH;
  localparam int SEQ_MASK = (1 << SEQ_W) - 1;
  localparam int NSRC     = 3;
  localparam int INS_MAX  = 4;
  localparam int GROUP_CK = 2;

  // op mix slots: the classes, then zero idioms and moves
  localparam int MIX_ZERO = 12;
  localparam int MIX_MOVE = 13;
  localparam int MIX_N    = 14;

  // ===========================================================================
  // Clock, reset and the units
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [NT-1:0][W-1:0] in_valid;
  uop_t [NT-1:0][W-1:0] in_uop;
  logic [NT-1:0]        in_ready;
  logic [1:0]           ld_grant;
  logic [1:0]           st_grant;

  sf_ts_if      ts_i ();
  sf_allow_if   allow_i ();
  sf_recov_if   recov_i ();
  sf_kill_if    kill_i ();
  sf_ctl_if     ctl_i ();
  sf_stat_if    stat_i ();
  sf_rn_if      rn_i ();
  sf_ckpt_if    ckpt_i ();
  sf_regcnt_if  regcnt_i ();
  sf_rob_ds_if  rob_i ();
  sf_iq_ds_if   iq_i ();
  sf_busy_ds_if busy_i ();

  sf_thread_sel u_thread_sel (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_uop   (in_uop),
    .in_ready (in_ready),
    .ts       (ts_i.src),
    .allow    (allow_i.dst),
    .recov    (recov_i.ts),
    .kill     (kill_i.dst),
    .ctl      (ctl_i.unit),
    .stat     (stat_i.ts)
  );

  sf_dispatch u_dispatch (
    .clk      (clk),
    .rst_n    (rst_n),
    .ts       (ts_i.dst),
    .rn       (rn_i.ds),
    .ckpt     (ckpt_i.disp),
    .regcnt   (regcnt_i.disp),
    .allow    (allow_i.src),
    .rob_ds   (rob_i.disp),
    .iq_ds    (iq_i.disp),
    .busy_ds  (busy_i.disp),
    .kill     (kill_i.dst),
    .ctl      (ctl_i.unit),
    .stat     (stat_i.disp),
    .ld_grant (ld_grant),
    .st_grant (st_grant)
  );

  // ===========================================================================
  // Knobs
  // ===========================================================================
  string test_name;
  int    seed;
  int    run_cycles;
  int    cyc;
  int    errors;
  bit    check_starve;
  int    warmup;
  int    mix        [NT][MIX_N];
  int    lat_lo     [NT];
  int    lat_hi     [NT];
  int    fe_pm      [NT];
  bit    fe_full    [NT];
  int    kill_pm;
  int    mispredict_pm;
  int    hold_pm;
  int    issue_pm   [NUM_QUEUES];
  bit    starve_chk [NT];
  int    kill_young_pm;
  bit    q_stall    [NUM_QUEUES];
  int    dst_regs;
  int    elim_pm;
  int    commit_lat;
  int    res_lat;
  bit    draining;
  bit    short_hold;
  bit    tail_zero;

  // configuration driven to the units
  thread_state_e         c_state   [NT];
  logic                  c_init    [NT];
  logic [3:0]            c_weight  [NT];
  logic [5:0]            c_bound;
  int                    c_limit   [NT][NUM_RES];
  int                    c_reserve [NT][NUM_RES];
  logic [NUM_PORTS-1:0]  c_fence;

  task automatic tb_error(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cyc, msg);
  endtask

  // ===========================================================================
  // Op records
  // ===========================================================================
  class Op;
    int   tid;
    int   seq;
    uop_t uop;
    bit   ckpt;
    int   ckpt_id;
    bit   ck_held;
    bit   fallback;
    int   queue;
    int   port;
    int   takes [NUM_RES];
    bit   killed;
    bit   alloc;
    bit   elim;
    bit   zero;
    bit   dst_fp;
    int   dst_preg;
    int   old_preg;
    int   areg;
    int   src_preg [NSRC];
    bit   renamed;
    bit   undone;
    int   ent;
    int   entries_left;
    bit   done;
    int   done_at;
    bit   in_rob_credit;
    bit   ld_slot;
    bit   st_slot;
    bit   mem_left;
    bit   mispredict;

    function new();
      ckpt_id = -1;
    endfunction
  endclass

  class Ent;
    Op  op;
    bit half;
    int idx;
    int ready_at;
  endclass

  // ===========================================================================
  // Independent decode
  // ===========================================================================
  function automatic bit is_store(op_class_e c);
    return c == OC_STORE || c == OC_STA || c == OC_STD;
  endfunction

  function automatic bit splits(op_class_e c);
    return HAS_STD && (is_store(c) || c == OC_AMO);
  endfunction

  function automatic bit queue_ok(op_class_e c, bit zero, int q);
    if (zero) return 1'b1;
    case (c)
      OC_ALU:                    return q == Q_INT_A || q == Q_INT_B;
      OC_MUL, OC_DIV, OC_SYS:    return q == Q_INT_A;
      OC_BRANCH:                 return q == Q_INT_B;
      OC_LOAD, OC_AMO:           return q == Q_MEM;
      OC_FPU, OC_FDIV:           return q == Q_FP;
      default:                   return is_store(c) && q == Q_MEM;
    endcase
  endfunction

  // class the port must execute for the op's first entry
  function automatic bit port_ok(op_class_e c, int p);
    int bitpos;
    if (p < 0 || p >= NUM_PORTS) return 1'b0;
    bitpos = is_store(c) ? int'(OC_STA) : int'(c);
    return PORT_CLASSES[p][bitpos];
  endfunction

  function automatic int seq_add(int s, int n);
    return (s + n) & SEQ_MASK;
  endfunction

  function automatic bit at_or_after(int a, int b);
    return seq_at_or_after(seq_t'(a), seq_t'(b));
  endfunction

  // what one op takes at thread select
  function automatic void op_takes(Op o);
    bit z;
    z = uop_is_zero_idiom(o.uop);
    for (int r = 0; r < NUM_RES; r++) o.takes[r] = 0;
    o.takes[RES_ROB]  = 1;
    o.takes[RES_IREG] = int'(uop_writes_int(o.uop) && !z);
    o.takes[RES_FREG] = int'(uop_writes_fp(o.uop));
    o.takes[RES_CKPT] = int'(o.ckpt);
    o.takes[RES_LDC]  = int'(o.uop.cls == OC_LOAD || o.uop.cls == OC_AMO);
    o.takes[RES_STC]  = int'(is_store(o.uop.cls));
    if (!z) o.takes[RES_Q0+o.queue] = 1;
    if (splits(o.uop.cls)) o.takes[RES_Q0+Q_STD] = 1;
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================
  // front end and staging
  uop_t fe_q      [NT][$];
  Op    staged    [NT][$];
  int   next_seq  [NT];
  int   inflight  [NT];
  int   fb_open   [NT][$];
  int   taken     [NT][NUM_RES];
  int   wait_cnt  [NT];
  int   max_wait  [NT];
  int   renamed_n [NT];

  // rename pipeline
  Op    rn1       [W];
  Op    rn2       [W];
  Op    dsg       [W];

  // registers
  int   fifo      [2][$];
  int   refcnt    [2][];
  int   occ       [2][NT];
  int   map       [NT][2][32];
  int   pushes    [2][$];
  int   pinned    [2];

  // checkpoints
  bit   ck_used   [CKPTS];
  int   ck_occ    [NT];

  // reorder buffer
  Op    rob       [NT][$];
  int   head_ent  [NT];
  int   tail_ent  [NT];
  int   walk_end  [NT];
  int   rob_ld    [NT];
  int   rob_st    [NT];
  int   retire_rr;
  int   retired_n [NT];
  int   block_seq [NT];
  bit   block_on  [NT];

  // queues
  Ent   iqs       [NUM_QUEUES][$];
  bit   iq_used   [NUM_QUEUES][32];
  logic [NUM_QUEUES-1:0][31:0] iq_used_q;
  int   iq_occ    [NUM_QUEUES][NT];
  int   ld_ret_pend;
  int   st_ret_pend;

  // load-store queue
  int   ld_ungranted;
  int   st_ungranted;
  int   ld_open;
  int   st_open;
  int   lsq_free_at [$];
  int   lsq_free_kind [$];

  // resolutions and kills
  int   res_tid   [$];
  int   res_seq   [$];
  bit   res_mis   [$];
  bit   res_ckv   [$];
  int   res_ckid  [$];
  bit   cur_res_v [NUM_BR_PORTS];
  int   cur_res_t [NUM_BR_PORTS];
  int   cur_res_s [NUM_BR_PORTS];
  bit   kill_v    [NT];
  int   kill_s    [NT];
  bit   kill_n    [NT];
  int   kill_ns   [NT];
  bit   hold_v    [NT];
  int   hold_until [NT];
  bit   kill_prev [NT];
  bit   in_v_cur  [NT][W];
  uop_t in_u_cur  [NT][W];

  // state during the previous cycle, for the checks of its picks
  int   s_inflight [NT];
  bit   s_hold    [NT];
  bit   s_kill    [NT];
  bit   s_after   [NT];
  bit   was_held  [NT];
  bit   was_held2 [NT];
  bit   s_active  [NT];
  logic [NUM_PORTS-1:0] s_fence;
  int   s_taken   [NT][NUM_RES];
  int   s_limit   [NT][NUM_RES];
  int   limit_seen [NT][NUM_RES];
  bit   s_ready   [NT];
  stall_e stall_want   [NT];
  stall_e s_stall_want [NT];
  int   stall_hits;
  int   rob_cut_hits;
  int   later_segs;
  int   zero_allow_picks;
  int   rob_allow_1 [NT];
  int   rob_allow_2 [NT];
  int   group_threads [NT+1];
  int   off_checks [16];
  int   s_staged  [NT];
  int   renamed_stat [NT];
  int   s_segs_before [NT];

  // counters of what happened
  int   n_picked;
  int   n_window;
  int   group_hist [W+1];
  int   lost_lanes;
  int   lost_threads;
  int   lost_full;
  int   fit_stops    [16];
  int   n_fallback;
  int   n_fallback_more;
  int   n_fallback_stat;
  int   n_kills;
  int   ins_by    [NUM_QUEUES][NT];

  // ===========================================================================
  // Op generator
  // ===========================================================================
  function automatic int rand_range(int lo, int hi);
    return (hi <= lo) ? lo : lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  function automatic areg_t ireg(bit allow_x0);
    areg_t a;
    a.valid = 1'b1;
    a.fp    = 1'b0;
    a.idx   = 5'(allow_x0 ? rand_range(0, dst_regs) : rand_range(1, dst_regs));
    return a;
  endfunction

  function automatic areg_t freg();
    areg_t a;
    a.valid = 1'b1;
    a.fp    = 1'b1;
    a.idx   = 5'(rand_range(0, 15));
    return a;
  endfunction

  function automatic uop_t gen_uop(int t);
    uop_t u;
    int   total;
    int   pick;
    int   k;
    total = 0;
    for (int i = 0; i < MIX_N; i++) total += mix[t][i];
    pick = rand_range(0, total - 1);
    k = 0;
    for (int i = 0; i < MIX_N; i++) begin
      if (pick < mix[t][i]) begin
        k = i;
        break;
      end
      pick -= mix[t][i];
    end
    u        = '0;
    u.br_tag = 8'($urandom);
    case (k)
      MIX_ZERO: begin
        u.cls  = OC_ALU;
        u.func = F_XOR;
        u.src1 = ireg(1'b0);
        u.src2 = u.src1;
        u.dst  = ireg(1'b0);
      end
      MIX_MOVE: begin
        if ($urandom % 4 == 0) begin
          u.cls  = OC_FPU;
          u.func = F_FSGNJ_D;
          u.src1 = freg();
          u.src2 = u.src1;
          u.dst  = freg();
        end else begin
          u.cls     = OC_ALU;
          u.func    = F_ADD;
          u.use_imm = 1'b1;
          u.src1    = ireg(1'b0);
          u.dst     = ireg(1'b0);
        end
      end
      int'(OC_ALU), int'(OC_MUL), int'(OC_DIV): begin
        u.cls  = op_class_e'(k);
        u.func = func_t'(rand_range(1, 4));
        u.src1 = ireg(1'b1);
        if ($urandom % 2 == 0) u.src2 = ireg(1'b1);
        else begin
          u.use_imm = 1'b1;
          u.imm     = 32'(rand_range(1, 1000));
        end
        u.dst = ireg($urandom % 16 == 0);
      end
      int'(OC_BRANCH): begin
        u.cls = OC_BRANCH;
        if ($urandom % 5 == 0) begin
          u.func = F_JAL;
          u.dst  = ireg(1'b0);
        end else begin
          u.func = 6'd7;
          u.src1 = ireg(1'b1);
          u.src2 = ireg(1'b1);
        end
      end
      int'(OC_LOAD): begin
        u.cls  = OC_LOAD;
        u.src1 = ireg(1'b1);
        u.dst  = ($urandom % 5 == 0) ? freg() : ireg(1'b0);
      end
      int'(OC_AMO): begin
        u.cls  = OC_AMO;
        u.src1 = ireg(1'b1);
        u.src2 = ireg(1'b1);
        u.dst  = ireg(1'b0);
      end
      int'(OC_FPU), int'(OC_FDIV): begin
        u.cls  = op_class_e'(k);
        u.func = 6'd2;
        u.src1 = freg();
        u.src2 = freg();
        if (k == int'(OC_FPU) && $urandom % 3 == 0) u.src3 = freg();
        u.dst = freg();
      end
      int'(OC_SYS): begin
        u.cls  = OC_SYS;
        u.src1 = ireg(1'b1);
        u.dst  = ireg(1'b1);
      end
      default: begin
        u.cls  = OC_STORE;
        u.src1 = ireg(1'b1);
        u.src2 = ($urandom % 4 == 0) ? freg() : ireg(1'b1);
      end
    endcase
    return u;
  endfunction

  // ===========================================================================
  // Helpers over the model
  // ===========================================================================
  function automatic int segs_of(int head, int tail);
    return (tail + 7) / 8 - head / 8;
  endfunction

  function automatic int segs_total();
    int n;
    n = 0;
    for (int t = 0; t < NT; t++) n += segs_of(head_ent[t], tail_ent[t]);
    return n;
  endfunction

  // ops of a thread past thread select and not yet in the ROB model
  function automatic int pipe_ops(int t);
    int n;
    n = 0;
    for (int i = 0; i < W; i++) begin
      if (rn2[i] != null && rn2[i].tid == t) n++;
      if (dsg[i] != null && dsg[i].tid == t) n++;
    end
    return n;
  endfunction

  function automatic int spec_pool(int f);
    int holding;
    holding = 0;
    for (int t = 0; t < NT; t++) holding += (c_state[t] != TS_OFFLINE);
    return (f == 0) ? INT_PREGS - 1 - 31 * holding : FP_PREGS - 1 - 32 * holding;
  endfunction

  function automatic int pool_cap(int r);
    if (r == RES_ROB) return ROB_SEGS;
    if (r == RES_IREG) return spec_pool(0);
    if (r == RES_FREG) return spec_pool(1);
    if (r == RES_CKPT) return CKPTS;
    if (r == RES_LDC) return LD_CREDITS;
    if (r == RES_STC) return ST_CREDITS;
    return Q_ENTRIES[r-RES_Q0];
  endfunction

  // the oldest staged op fits the thread's own limits
  function automatic bit within_limits(int t, Op o);
    int segs_now;
    int segs_next;
    for (int r = 1; r < NUM_RES; r++) begin
      if (r == RES_CKPT) continue;
      if (o.takes[r] != 0 && taken[t][r] + o.takes[r] > c_limit[t][r]) return 1'b0;
    end
    segs_now  = segs_of(head_ent[t], tail_ent[t] + pipe_ops(t) + rn1_count(t));
    segs_next = segs_of(head_ent[t], tail_ent[t] + pipe_ops(t) + rn1_count(t) + 1);
    if (segs_next > segs_now && segs_next > c_limit[t][RES_ROB]) return 1'b0;
    return 1'b1;
  endfunction

  // the first op left out of a pick of n ops needs a ROB segment past the
  // thread's limit, before and after the last limit change
  function automatic bit rob_cut(int t, int n);
    Op  o;
    int segs_now;
    int segs_next;
    if (n >= W || staged[t].size() == 0) return 1'b0;
    o = staged[t][0];
    if (uop_is_serial(o.uop) || uop_is_cond_branch(o.uop)) return 1'b0;
    segs_now  = segs_of(head_ent[t], tail_ent[t] + pipe_ops(t) + n);
    segs_next = segs_of(head_ent[t], tail_ent[t] + pipe_ops(t) + n + 1);
    return segs_next > segs_now && segs_next > s_limit[t][RES_ROB] &&
           segs_next > limit_seen[t][RES_ROB];
  endfunction

  function automatic int rn1_count(int t);
    int n;
    n = 0;
    for (int i = 0; i < W; i++) if (rn1[i] != null && rn1[i].tid == t) n++;
    return n;
  endfunction

  task automatic release_take(Op o, int r);
    if (o.takes[r] != 0) begin
      taken[o.tid][r] -= o.takes[r];
      o.takes[r] = 0;
    end
  endtask

  // ===========================================================================
  // Step 1: the group picked in the previous cycle, now in RN1
  // ===========================================================================
  task automatic observe_rn1();
    int   ins      [NUM_QUEUES];
    int   ckpts;
    int   lanes;
    int   thread_n [NT];
    int   last_tid;
    int   switches;
    for (int q = 0; q < NUM_QUEUES; q++) ins[q] = 0;
    for (int t = 0; t < NT; t++) begin
      thread_n[t] = 0;
    end
    ckpts    = 0;
    lanes    = 0;
    switches = 0;
    last_tid = -1;

    for (int i = 0; i < W; i++) begin
      Op  o;
      int t;
      rn1[i] = null;
      if (!ts_i.valid[i]) continue;
      t = int'(ts_i.tid[i]);
      if (i > 0 && !ts_i.valid[i-1]) tb_error($sformatf("slot %0d valid after an empty slot", i));
      if (last_tid >= 0 && last_tid != t) begin
        switches++;
        if (thread_n[t] != 0) tb_error($sformatf("group splits the run of thread %0d", t));
      end
      last_tid = t;
      if (staged[t].size() == 0) begin
        tb_error($sformatf("thread %0d picked with nothing staged", t));
        continue;
      end
      o = staged[t].pop_front();
      if (int'(ts_i.seq[i]) != o.seq || ts_i.uop[i] != o.uop) begin
        tb_error($sformatf("thread %0d slot %0d out of program order: seq %0d, expected %0d",
                           t, i, ts_i.seq[i], o.seq));
      end
      if (!s_active[t] || s_hold[t] || s_kill[t]) begin
        tb_error($sformatf("thread %0d picked while held, killed or inactive", t));
      end

      o.ckpt  = ts_i.ckpt[i];
      o.queue = int'(ts_i.queue[i]);
      o.port  = int'(ts_i.port[i]);
      o.zero  = uop_is_zero_idiom(o.uop);
      op_takes(o);

      // group rules
      if (uop_is_serial(o.uop) && (i != 0 || ts_i.valid[1] || s_inflight[t] != 0)) begin
        tb_error($sformatf("serializing op of thread %0d not alone or with ops in flight (slot %0d, %0d in flight)",
                           t, i, s_inflight[t]));
      end
      if (i > 0 && ts_i.valid[0] && uop_is_serial(ts_i.uop[0])) begin
        tb_error("op in a group behind a serializing op");
      end
      if (o.ckpt) begin
        if (!uop_is_cond_branch(o.uop)) tb_error("checkpoint on an op that is not a conditional branch");
        ckpts++;
      end else if (uop_is_cond_branch(o.uop)) begin
        o.fallback = 1'b1;
        n_fallback++;
        // several branches of a thread may be open without a checkpoint
        if (fb_open[t].size() != 0) n_fallback_more++;
        fb_open[t].push_back(o.seq);
      end
      if (!o.zero) begin
        if (!queue_ok(o.uop.cls, 1'b0, o.queue)) tb_error($sformatf("class %0d steered to queue %0d", o.uop.cls, o.queue));
        if (!port_ok(o.uop.cls, o.port) || PORT_QUEUE[o.port] != o.queue) begin
          tb_error($sformatf("class %0d steered to port %0d of queue %0d", o.uop.cls, o.port, o.queue));
        end
        if (o.port >= 0 && o.port < NUM_PORTS && PORT_SIBLING[o.port] >= 0) begin
          if (s_fence[o.port] && !s_fence[PORT_SIBLING[o.port]]) tb_error($sformatf("op steered to fenced port %0d", o.port));
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) ins[q] += o.takes[RES_Q0+q];
      lanes += o.zero ? 0 : 1;
      thread_n[t]++;
      o.areg = int'(o.uop.dst.idx);
      rn1[i] = o;
      n_picked++;
      if (cyc > warmup && cyc <= run_cycles) n_window++;
    end

    if (ckpts > GROUP_CK) tb_error("more than two checkpoints in a group");
    if ($test$plusargs("group_stats")) begin
      int n;
      n = 0;
      for (int t = 0; t < NT; t++) n += thread_n[t];
      group_hist[n]++;
      if (n < W) begin
        lost_lanes += (lanes >= W - 1);
        lost_threads += (switches >= 1);
        lost_full += (lanes == W);
      end
    end
    if (lanes > W) tb_error("group needs more queue lanes than slots");
    if (switches >= ((NT < 4) ? NT : 4)) tb_error($sformatf("group of %0d runs", switches + 1));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (ins[q] > INS_MAX) tb_error($sformatf("%0d inserts into queue %0d in one group", ins[q], q));
    end

    // limits, checked against the state in the pick cycle
    for (int t = 0; t < NT; t++) begin
      int segs_after;
      if (thread_n[t] == 0) continue;
      for (int r = 1; r < NUM_RES; r++) begin
        int sum;
        sum = 0;
        for (int i = 0; i < W; i++) if (rn1[i] != null && rn1[i].tid == t) sum += rn1[i].takes[r];
        if (sum != 0 && s_taken[t][r] + sum > s_limit[t][r]) begin
          tb_error($sformatf("thread %0d takes %0d of resource %0d past its limit %0d (held %0d)",
                             t, sum, r, s_limit[t][r], s_taken[t][r]));
        end
      end
      segs_after = segs_of(head_ent[t], tail_ent[t] + pipe_ops(t) + thread_n[t]);
      if (segs_after > s_segs_before[t] && segs_after > s_limit[t][RES_ROB]) begin
        tb_error($sformatf("thread %0d takes a ROB segment past its limit", t));
      end
      if (segs_after > s_segs_before[t] && rn1[0] != null && rn1[0].tid != t) later_segs++;
    end

    // first stall reason of the pick cycle
    for (int t = 0; t < NT; t++) begin
      stall_e got;
      stall_e want;
      got = stat_i.stall[t];
      if (!s_active[t]) begin
        // ops staged at a stop stay staged up to its kill
        if (s_staged[t] != 0) want = STALL_STATE;
        else if (s_hold[t] || s_kill[t]) want = STALL_RECOV;
        else want = STALL_EMPTY;
        off_checks[want]++;
        if (got != want) begin
          tb_error($sformatf("thread %0d not active with %0d ops staged (held %0d, killed %0d) but stall reason %0d, expected %0d",
                             t, s_staged[t], s_hold[t], s_kill[t], got, want));
        end
        continue;
      end
      if (s_hold[t] || s_kill[t]) begin
        if (got != STALL_RECOV) tb_error($sformatf("thread %0d held but stall reason %0d", t, got));
      end else if (s_staged[t] == 0) begin
        if (got != STALL_EMPTY) tb_error($sformatf("thread %0d empty but stall reason %0d", t, got));
      end else if (thread_n[t] == s_staged[t]) begin
        if (got != STALL_NONE) tb_error($sformatf("thread %0d got every op but stall reason %0d", t, got));
      end else if (s_after[t]) begin
        if (thread_n[t] != 0) tb_error($sformatf("thread %0d picked just after its hold", t));
        if (got != STALL_RECOV) tb_error($sformatf("thread %0d after its hold but stall reason %0d", t, got));
      end else if (got == STALL_NONE || got == STALL_EMPTY || got == STALL_RECOV || got == STALL_STATE) begin
        tb_error($sformatf("thread %0d got %0d of %0d ops but stall reason %0d", t, thread_n[t], s_staged[t], got));
      end else if (rn1[0] != null && rn1[0].tid == t && rob_cut(t, thread_n[t])) begin
        // rank 0 heads the group, and its cut is its own
        rob_cut_hits++;
        if (got != STALL_ROB) begin
          tb_error($sformatf("thread %0d of rank 0 cut at a ROB segment past its limit but stall reason %0d",
                             t, got));
        end
      end else if (s_stall_want[t] != STALL_NONE && thread_n[t] == 0) begin
        stall_hits++;
        if (got != s_stall_want[t]) begin
          tb_error($sformatf("thread %0d stalled by reason %0d, expected %0d", t, got, s_stall_want[t]));
        end
      end
    end
    if (test_name == "stall_inserts") check_inserts(thread_n);

    // threads of the group, at most four
    begin
      bit in_group [NT];
      int threads;
      threads = 0;
      for (int t = 0; t < NT; t++) in_group[t] = 1'b0;
      for (int i = 0; i < W; i++) begin
        if (rn1[i] != null && !in_group[rn1[i].tid]) begin
          in_group[rn1[i].tid] = 1'b1;
          threads++;
        end
      end
      group_threads[threads]++;
      if (threads > 4) tb_error($sformatf("group of %0d threads", threads));
    end

    // picks whose allowance read zero in the cycle before the pick
    for (int t = 0; t < NT; t++) begin
      if (thread_n[t] != 0 && rob_allow_2[t] == 0) zero_allow_picks++;
    end

    // takes and starvation
    for (int i = 0; i < W; i++) begin
      if (rn1[i] == null) continue;
      for (int r = 0; r < NUM_RES; r++) taken[rn1[i].tid][r] += rn1[i].takes[r];
      inflight[rn1[i].tid]++;
    end
    for (int t = 0; t < NT; t++) begin
      if (s_ready[t] && thread_n[t] == 0) wait_cnt[t]++;
      else wait_cnt[t] = 0;
      if (wait_cnt[t] > max_wait[t]) max_wait[t] = wait_cnt[t];
      if (check_starve && starve_chk[t] && cyc > warmup && wait_cnt[t] > int'(c_bound)) begin
        tb_error($sformatf("thread %0d ready but without a slot for %0d cycles", t, wait_cnt[t]));
      end
    end

    // kills of this cycle drop RN1 ops, which give back their takes
    for (int i = 0; i < W; i++) begin
      Op o;
      o = rn1[i];
      if (o == null) continue;
      if (kill_v[o.tid] && at_or_after(o.seq, kill_s[o.tid])) begin
        for (int r = 0; r < NUM_RES; r++) release_take(o, r);
        inflight[o.tid]--;
        rn1[i] = null;
        continue;
      end
      if (o.ckpt) begin
        int id;
        id = -1;
        for (int c = 0; c < CKPTS; c++) if (!ck_used[c] && id < 0) id = c;
        if (id < 0) tb_error("checkpoint taken with none free");
        else begin
          ck_used[id] = 1'b1;
          o.ckpt_id   = id;
          o.ck_held   = 1'b1;
          ck_occ[o.tid]++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Step 2: state of this cycle, and whether each thread is ready
  // ===========================================================================
  task automatic snapshot();
    for (int t = 0; t < NT; t++) begin
      Op o;
      s_inflight[t] = inflight[t];
      s_hold[t]     = hold_v[t];
      s_kill[t]     = kill_v[t];
      // thread select picks nothing in the two cycles after a kill or hold
      s_after[t]    = was_held[t] || was_held2[t];
      was_held2[t]  = was_held[t];
      was_held[t]   = hold_v[t] || kill_v[t];
      s_active[t]   = (c_state[t] == TS_ACTIVE);
      s_staged[t]   = staged[t].size();
      s_stall_want[t] = stall_want[t];
      // the allowances of this cycle were formed from the previous limits
      for (int r = 0; r < NUM_RES; r++) begin
        s_taken[t][r] = taken[t][r];
        s_limit[t][r] = limit_seen[t][r];
        limit_seen[t][r] = c_limit[t][r];
      end
      s_segs_before[t] = segs_of(head_ent[t], tail_ent[t] + pipe_ops(t) + rn1_count(t));

      // ready: active, ops staged, oldest within the thread's own limits and
      // not held by serialization, recovery or its branch cap
      s_ready[t] = 1'b0;
      if (s_active[t] && staged[t].size() != 0 && !hold_v[t] && !kill_v[t]) begin
        o = staged[t][0];
        o.zero  = uop_is_zero_idiom(o.uop);
        o.queue = (o.uop.cls == OC_BRANCH) ? Q_INT_B :
                  (o.uop.cls == OC_LOAD || o.uop.cls == OC_AMO || is_store(o.uop.cls)) ? Q_MEM :
                  (o.uop.cls == OC_FPU || o.uop.cls == OC_FDIV) ? Q_FP : Q_INT_A;
        o.ckpt  = 1'b0;
        op_takes(o);
        s_ready[t] = !(uop_is_serial(o.uop) && inflight[t] != 0) && within_limits(t, o);
        // an ALU op can use either integer queue
        if (!s_ready[t] && o.uop.cls == OC_ALU && !o.zero) begin
          o.takes[RES_Q0+Q_INT_A] = 0;
          o.takes[RES_Q0+Q_INT_B] = 1;
          s_ready[t] = within_limits(t, o);
        end
      end
    end
    s_fence = c_fence;
  endtask

  function automatic int ck_free();
    int n;
    n = 0;
    for (int c = 0; c < CKPTS; c++) n += !ck_used[c];
    return n;
  endfunction

  // ===========================================================================
  // Step 3: inputs accepted this cycle
  // ===========================================================================
  task automatic accept_inputs();
    for (int t = 0; t < NT; t++) begin
      if (!in_ready[t]) continue;
      for (int j = 0; j < W; j++) begin
        Op o;
        if (!in_v_cur[t][j]) break;
        o     = new();
        o.tid = t;
        o.seq = next_seq[t];
        o.uop = in_u_cur[t][j];
        next_seq[t] = seq_add(next_seq[t], 1);
        staged[t].push_back(o);
        void'(fe_q[t].pop_front());
      end
    end
  endtask

  // ===========================================================================
  // Step 4: RN2, registers taken from the free lists
  // ===========================================================================
  task automatic rename_rn2();
    for (int i = 0; i < W; i++) begin
      Op o;
      o = rn2[i];
      if (o == null) continue;
      if (kill_v[o.tid] && at_or_after(o.seq, kill_s[o.tid])) begin
        for (int r = 0; r < NUM_RES; r++) release_take(o, r);
        inflight[o.tid]--;
        free_ckpt(o);
        rn2[i] = null;
        continue;
      end

      o.renamed     = 1'b1;
      o.dst_fp      = o.uop.dst.fp;
      o.src_preg[0] = map[o.tid][o.uop.src1.fp][o.uop.src1.idx];
      o.src_preg[1] = map[o.tid][o.uop.src2.fp][o.uop.src2.idx];
      o.src_preg[2] = map[o.tid][o.uop.src3.fp][o.uop.src3.idx];
      if (o.zero) begin
        o.dst_preg = 0;
        o.old_preg = map[o.tid][o.dst_fp][o.areg];
        map[o.tid][o.dst_fp][o.areg] = 0;
      end else if (uop_writes_int(o.uop) || uop_writes_fp(o.uop)) begin
        int f;
        int src;
        f          = o.dst_fp ? 1 : 0;
        o.old_preg = map[o.tid][f][o.areg];
        src        = map[o.tid][f][o.uop.src1.idx];
        if (uop_is_move(o.uop) && rand_range(0, 999) < elim_pm && src != 0 && refcnt[f][src] < 7) begin
          o.elim     = 1'b1;
          o.dst_preg = src;
          refcnt[f][src]++;
          release_take(o, f == 0 ? RES_IREG : RES_FREG);
          release_take(o, RES_Q0 + o.queue);
        end else if (fifo[f].size() == 0) begin
          tb_error($sformatf("register taken from an empty free list %0d", f));
          o.dst_preg = 0;
        end else begin
          o.alloc    = 1'b1;
          o.dst_preg = fifo[f].pop_front();
          refcnt[f][o.dst_preg] = 1;
          occ[f][o.tid]++;
        end
        map[o.tid][f][o.areg] = o.dst_preg;
      end
    end
  endtask

  // ===========================================================================
  // Step 5: DS, the ROB and queue writes
  // ===========================================================================
  task automatic dispatch_ds();
    bit lane_seen [W];
    bit std_seen  [W];
    for (int l = 0; l < W; l++) begin
      lane_seen[l] = 1'b0;
      std_seen[l]  = 1'b0;
    end

    for (int i = 0; i < W; i++) begin
      Op  o;
      bit live;
      o = dsg[i];
      if (o == null) begin
        if (rob_i.valid[i]) tb_error($sformatf("ROB written in empty slot %0d", i));
        continue;
      end
      live = !(kill_v[o.tid] && at_or_after(o.seq, kill_s[o.tid]));
      if (!rob_i.valid[i] || int'(rob_i.tid[i]) != o.tid || int'(rob_i.seq[i]) != o.seq) begin
        tb_error($sformatf("slot %0d not written into the ROB as renamed", i));
      end
      if (rob_i.done[i] != (o.elim || o.zero)) tb_error($sformatf("slot %0d done flag wrong", i));
      if (rob_i.two_halves[i] != splits(o.uop.cls)) tb_error($sformatf("slot %0d halves flag wrong", i));
      if (rob_i.ckpt_valid[i] != (o.ckpt && live)) begin
        if (!(o.ckpt && !live)) tb_error($sformatf("slot %0d checkpoint flag wrong", i));
      end
      if (rob_i.ckpt_valid[i] && int'(rob_i.ckpt[i]) != o.ckpt_id) tb_error("checkpoint id not carried to DS");

      // ROB entry, killed or not
      if (tail_ent[o.tid] % 8 == 0) begin
        if (segs_total() >= ROB_SEGS) tb_error("ROB segment taken with none free");
      end
      o.ent = tail_ent[o.tid];
      tail_ent[o.tid]++;
      rob[o.tid].push_back(o);

      if (!live) begin
        o.killed = 1'b1;
        inflight[o.tid]--;
        release_take(o, RES_LDC);
        release_take(o, RES_STC);
        for (int q = 0; q < NUM_QUEUES; q++) release_take(o, RES_Q0 + q);

        // A slot killed in DS may still be sent on its lanes, because the
        // queues drop it by their own compare of the same kill. It must carry
        // its own thread and sequence number so that the compare finds it.
        if (iq_i.valid[i]) begin
          if (int'(iq_i.tid[i]) != o.tid || int'(iq_i.seq[i]) != o.seq)
            tb_error($sformatf("killed slot %0d sent without its own thread and sequence", i));
          lane_seen[i] = 1'b1;
        end
        if (splits(o.uop.cls)) std_seen[i] = 1'b1;
        continue;
      end

      renamed_n[o.tid]++;
      if (o.takes[RES_LDC] != 0) rob_ld[o.tid]++;
      if (o.takes[RES_STC] != 0) rob_st[o.tid]++;
      o.in_rob_credit = 1'b1;
      o.entries_left  = 0;

      if (o.elim || o.zero) begin
        if (iq_i.valid[i]) tb_error($sformatf("eliminated op in slot %0d written into a queue", i));
        o.done    = 1'b1;
        o.done_at = cyc;
        continue;
      end

      // first entry on the slot's own lane
      if (!iq_i.valid[i] || int'(iq_i.queue[i]) != o.queue || int'(iq_i.port[i]) != o.port ||
          int'(iq_i.seq[i]) != o.seq || int'(iq_i.tid[i]) != o.tid) begin
        tb_error($sformatf("slot %0d first queue entry missing or wrong", i));
      end else begin
        lane_seen[i] = 1'b1;
        check_sources(i, i, 1'b0);
        iq_write(o, o.queue, int'(iq_i.idx[i]), 1'b0);
      end

      // data half on the slot's own store data lane
      if (splits(o.uop.cls)) begin
        if (!iq_i.std_valid[i] || int'(iq_i.tid[i]) != o.tid || int'(iq_i.seq[i]) != o.seq) begin
          tb_error($sformatf("slot %0d store data entry missing or wrong", i));
        end else begin
          std_seen[i] = 1'b1;
          check_sources(i, i, 1'b1);
          iq_write(o, Q_STD, int'(std_idx[i]), 1'b1);
        end
      end
    end

    for (int l = 0; l < W; l++) begin
      if (iq_i.valid[l] && !lane_seen[l]) tb_error($sformatf("unexpected queue write on lane %0d", l));
      if (HAS_STD && iq_i.std_valid[l] && !std_seen[l]) tb_error($sformatf("unexpected store data write on lane %0d", l));
      if (iq_i.valid[l] && int'(iq_i.queue[l]) == Q_STD) tb_error($sformatf("store data entry on first lane %0d", l));
    end
  endtask

  // a source written by an older slot of the group is not ready
  task automatic check_sources(int lane, int slot, bit half);
    for (int j = 0; j < NSRC; j++) begin
      psrc_t s;
      psrc_t lane_src;
      bit    lane_ready;
      bit    inner;
      int    src_j;
      src_j = half ? 1 : j;
      if (half && j > 0) continue;
      if (!half && j == 1 && splits(dsg[slot].uop.cls)) continue;
      s = (src_j == 0) ? rn_i.src1[slot] : (src_j == 1) ? rn_i.src2[slot] : rn_i.src3[slot];
      if (!s.valid) continue;
      inner = 1'b0;
      for (int k = 0; k < slot; k++) begin
        if (dsg[k] != null && dsg[k].alloc && dsg[k].tid == dsg[slot].tid &&
            dsg[k].dst_fp == s.tag.fp && dsg[k].dst_preg == int'(s.tag.preg)) inner = 1'b1;
      end
      lane_src   = half ? iq_i.std_src[lane] : iq_i.src[lane][j];
      lane_ready = half ? iq_i.std_src_ready[lane] : iq_i.src_ready[lane][j];
      if (lane_src != s) tb_error($sformatf("lane %0d source %0d tag wrong", lane, j));
      if (inner && lane_ready) tb_error($sformatf("lane %0d source %0d from the group marked ready", lane, j));
      if (!inner && !lane_ready) tb_error($sformatf("lane %0d source %0d not ready", lane, j));
    end
  endtask

  task automatic iq_write(Op o, int q, int idx, bit half);
    Ent e;
    e = new();
    e.op       = o;
    e.half     = half;
    e.idx      = idx;
    e.ready_at = cyc + rand_range(1, 4);
    if (iqs[q].size() >= Q_ENTRIES[q] || iq_used[q][e.idx]) begin
      tb_error($sformatf("queue %0d written past its capacity", q));
      return;
    end
    iq_used[q][e.idx] = 1'b1;
    iqs[q].push_back(e);
    iq_occ[q][o.tid]++;
    ins_by[q][o.tid]++;
    o.entries_left++;
  endtask

  // ===========================================================================
  // Step 6: kills of this cycle
  // ===========================================================================
  task automatic apply_kills();
    for (int t = 0; t < NT; t++) begin
      int k;
      int killed_n;
      if (!kill_v[t]) continue;
      k = kill_s[t];
      n_kills++;

      // staging and the front end
      while (staged[t].size() != 0 && at_or_after(staged[t][staged[t].size()-1].seq, k)) begin
        void'(staged[t].pop_back());
      end
      next_seq[t] = k;
      fe_q[t].delete();

      while (fb_open[t].size() != 0 && at_or_after(fb_open[t][fb_open[t].size()-1], k)) begin
        void'(fb_open[t].pop_back());
      end
      if (block_on[t] && at_or_after(seq_add(block_seq[t], 1), k)) block_on[t] = 1'b0;

      // reorder buffer: undo mappings youngest first, free queue entries
      killed_n = 0;
      for (int n = rob[t].size() - 1; n >= 0; n--) begin
        Op o;
        o = rob[t][n];
        if (!at_or_after(o.seq, k)) break;
        // ops killed by an earlier kill were undone then
        if (o.renamed && !o.undone && (uop_writes_int(o.uop) || uop_writes_fp(o.uop) || o.zero)) begin
          map[t][o.dst_fp ? 1 : 0][o.areg] = o.old_preg;
        end
        o.undone = 1'b1;
        if (!o.killed) begin
          o.killed = 1'b1;
          inflight[t]--;
        end
        killed_n++;
        free_ckpt(o);
      end
      // ops that were killed in DS this cycle are counted above already
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int n = iqs[q].size() - 1; n >= 0; n--) begin
          Ent e;
          e = iqs[q][n];
          if (e.op.tid != t || !e.op.killed) continue;
          if (!e.half && !e.op.mem_left) begin
            if (e.op.uop.cls == OC_LOAD || e.op.uop.cls == OC_AMO) ld_ret_pend++;
            if (is_store(e.op.uop.cls)) st_ret_pend++;
          end
          iq_used[q][e.idx] = 1'b0;
          iq_occ[q][t]--;
          release_take(e.op, RES_Q0 + q);
          iqs[q].delete(n);
        end
      end
      // slots the load-store queue filled go back to it
      foreach (rob[t][n]) begin
        Op o;
        o = rob[t][n];
        if (!o.killed) continue;
        if (o.ld_slot) begin
          o.ld_slot = 1'b0;
          lsq_free_at.push_back(cyc + rand_range(1, 3));
          lsq_free_kind.push_back(0);
        end
        if (o.st_slot) begin
          o.st_slot = 1'b0;
          lsq_free_at.push_back(cyc + rand_range(1, 3));
          lsq_free_kind.push_back(1);
        end
      end
      for (int n = res_tid.size() - 1; n >= 0; n--) begin
        if (res_tid[n] == t && at_or_after(res_seq[n], k)) begin
          res_tid.delete(n);
          res_seq.delete(n);
          res_mis.delete(n);
          res_ckv.delete(n);
          res_ckid.delete(n);
        end
      end
      if (short_hold && killed_n == 0) continue;
      if (walk_end[t] < cyc + 2 + killed_n / 6) walk_end[t] = cyc + 2 + killed_n / 6;
    end
  endtask

  // ===========================================================================
  // Step 7: issue, completion, resolution, retire and walks
  // ===========================================================================
  task automatic back_end();
    // resolutions seen by the units this cycle close open branches
    for (int b = 0; b < NUM_BR_PORTS; b++) begin
      if (cur_res_v[b]) begin
        int t;
        t = cur_res_t[b];
        for (int i = fb_open[t].size() - 1; i >= 0; i--) begin
          if (fb_open[t][i] == cur_res_s[b]) fb_open[t].delete(i);
        end
      end
    end

    // free-list pushes of the previous cycle
    for (int f = 0; f < 2; f++) begin
      while (pushes[f].size() != 0) fifo[f].push_back(pushes[f].pop_front());
    end

    // issue
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int issued;
      issued = 0;
      if (q_stall[q]) continue;
      for (int n = 0; n < iqs[q].size() && issued < Q_PORTS[q]; n++) begin
        Ent e;
        Op  o;
        e = iqs[q][n];
        o = e.op;
        if (e.ready_at > cyc || rand_range(0, 999) >= issue_pm[q]) continue;
        issued++;
        if (!e.half && (o.uop.cls == OC_LOAD || o.uop.cls == OC_AMO)) begin
          if (ld_open == 0) tb_error("load packet left with no load slot granted");
          else ld_open--;
          o.ld_slot = 1'b1;
        end
        if (!e.half && is_store(o.uop.cls)) begin
          if (st_open == 0) tb_error("store packet left with no store slot granted");
          else st_open--;
          o.st_slot = 1'b1;
        end
        if (!e.half) o.mem_left = 1'b1;
        iq_used[q][e.idx] = 1'b0;
        iq_occ[q][o.tid]--;
        release_take(o, RES_Q0 + q);
        iqs[q].delete(n);
        n--;
        o.entries_left--;
        if (o.entries_left == 0) begin
          o.done_at = cyc + rand_range(lat_lo[o.tid], lat_hi[o.tid]);
        end
      end
    end

    // completion and branch resolution
    for (int t = 0; t < NT; t++) begin
      foreach (rob[t][n]) begin
        Op o;
        o = rob[t][n];
        if (o.killed || o.done || o.entries_left != 0 || o.done_at == 0 || o.done_at > cyc) continue;
        o.done = 1'b1;
        if (o.uop.cls == OC_BRANCH && uop_is_cond_branch(o.uop)) begin
          o.mispredict = rand_range(0, 999) < mispredict_pm;
          res_tid.push_back(t);
          res_seq.push_back(o.seq);
          res_mis.push_back(o.mispredict);
          res_ckv.push_back(o.ckpt);
          res_ckid.push_back(o.ckpt_id);
          free_ckpt(o);
          if (o.mispredict) begin
            if (!block_on[t] || at_or_after(block_seq[t], o.seq)) block_seq[t] = o.seq;
            block_on[t] = 1'b1;
            schedule_kill(t, seq_add(o.seq, 1));
          end
        end
      end
    end

    // retire, round robin over threads
    begin
      int slots;
      slots = W;
      for (int k = 0; k < NT; k++) begin
        int t;
        t = (retire_rr + k) % NT;
        while (slots > 0 && rob[t].size() != 0 && rob[t][0].done && !rob[t][0].killed) begin
          Op o;
          o = rob[t][0];
          if (block_on[t] && !at_or_after(block_seq[t], o.seq)) break;
          void'(rob[t].pop_front());
          slots--;
          retired_n[t]++;
          head_ent[t]++;
          inflight[t]--;
          retire_op(o);
        end
      end
      retire_rr = (retire_rr + 1) % NT;
    end

    // walks that end this cycle release the killed ops
    for (int t = 0; t < NT; t++) begin
      if (walk_end[t] != cyc) continue;
      while (rob[t].size() != 0 && rob[t][rob[t].size()-1].killed) begin
        Op o;
        o = rob[t].pop_back();
        tail_ent[t] = o.ent;
        release_killed(o);
      end
    end

    // the load-store queue frees slots and grants them back
    for (int n = lsq_free_at.size() - 1; n >= 0; n--) begin
      if (lsq_free_at[n] <= cyc) begin
        if (lsq_free_kind[n] == 0) ld_ungranted++;
        else st_ungranted++;
        lsq_free_at.delete(n);
        lsq_free_kind.delete(n);
      end
    end
  endtask

  task automatic retire_op(Op o);
    int f;
    f = o.dst_fp ? 1 : 0;
    if (o.alloc) begin
      occ[f][o.tid]--;
      release_take(o, f == 0 ? RES_IREG : RES_FREG);
    end
    if (o.renamed && (o.alloc || o.elim || o.zero)) drop_ref(f, o.old_preg, o);
    if (o.in_rob_credit) begin
      if (o.takes[RES_LDC] != 0) rob_ld[o.tid]--;
      if (o.takes[RES_STC] != 0) rob_st[o.tid]--;
    end
    release_take(o, RES_LDC);
    release_take(o, RES_STC);
    release_take(o, RES_ROB);
    if (o.ld_slot) begin
      lsq_free_at.push_back(cyc + rand_range(1, 2));
      lsq_free_kind.push_back(0);
    end
    if (o.st_slot) begin
      lsq_free_at.push_back(cyc + rand_range(1, commit_lat));
      lsq_free_kind.push_back(1);
    end
  endtask

  task automatic release_killed(Op o);
    int f;
    f = o.dst_fp ? 1 : 0;
    if (o.alloc) begin
      occ[f][o.tid]--;
      release_take(o, f == 0 ? RES_IREG : RES_FREG);
      drop_ref(f, o.dst_preg, o);
    end
    if (o.elim) drop_ref(f, o.dst_preg, o);
    if (o.in_rob_credit) begin
      if (o.takes[RES_LDC] != 0) rob_ld[o.tid]--;
      if (o.takes[RES_STC] != 0) rob_st[o.tid]--;
    end
    for (int r = 0; r < NUM_RES; r++) release_take(o, r);
  endtask

  task automatic free_ckpt(Op o);
    if (!o.ck_held) return;
    ck_used[o.ckpt_id] = 1'b0;
    ck_occ[o.tid]--;
    o.ck_held = 1'b0;
    release_take(o, RES_CKPT);
  endtask

  task automatic drop_ref(int f, int preg, Op o);
    if (preg == 0) return;
    refcnt[f][preg]--;
    if (refcnt[f][preg] == 0) pushes[f].push_back(preg);
    if (refcnt[f][preg] < 0) tb_error($sformatf("register count below zero, file %0d p%0d, thread %0d seq %0d",
                                                f, preg, o.tid, o.seq));
  endtask

  // a kill point that some op past RN1 has reached needs a walk
  function automatic bit walks(int t, int k);
    for (int i = 0; i < W; i++) begin
      if (rn2[i] != null && rn2[i].tid == t && at_or_after(rn2[i].seq, k)) return 1'b1;
      if (dsg[i] != null && dsg[i].tid == t && at_or_after(dsg[i].seq, k)) return 1'b1;
    end
    foreach (rob[t][n]) if (at_or_after(rob[t][n].seq, k)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic schedule_kill(int t, int k);
    if (!kill_n[t] || at_or_after(kill_ns[t], k)) begin
      kill_n[t]  = 1'b1;
      kill_ns[t] = k;
    end
  endtask

  // random flushes from an op in flight, as exceptions and interrupts would
  task automatic random_events();
    for (int t = 0; t < NT; t++) begin
      if (c_state[t] != TS_ACTIVE || draining) continue;
      if (rand_range(0, 999) < kill_young_pm && (rn1_count(t) != 0 || staged[t].size() != 0)) begin
        for (int i = W - 1; i >= 0; i--) if (rn1[i] != null && rn1[i].tid == t) schedule_kill(t, rn1[i].seq);
        if (rn1_count(t) == 0) schedule_kill(t, staged[t][0].seq);
      end else if (rand_range(0, 999) < kill_pm) begin
        int n_rob;
        n_rob = 0;
        foreach (rob[t][n]) if (!rob[t][n].killed) n_rob++;
        if (n_rob != 0) begin
          int pick;
          pick = rand_range(0, n_rob - 1);
          foreach (rob[t][n]) begin
            if (!rob[t][n].killed) begin
              if (pick == 0) schedule_kill(t, rob[t][n].seq);
              pick--;
            end
          end
        end else if (staged[t].size() != 0) begin
          schedule_kill(t, staged[t][rand_range(0, staged[t].size() - 1)].seq);
        end else if (rn1_count(t) != 0) begin
          for (int i = 0; i < W; i++) if (rn1[i] != null && rn1[i].tid == t) schedule_kill(t, rn1[i].seq);
        end
      end
      if (rand_range(0, 999) < hold_pm) hold_until[t] = cyc + rand_range(1, 3);
    end
  endtask

  // ===========================================================================
  // Step 8: inputs of the next cycle
  // ===========================================================================
  task automatic drive_next();
    for (int t = 0; t < NT; t++) begin
      kill_prev[t] = kill_v[t];
      kill_v[t] = kill_n[t];
      kill_s[t] = kill_ns[t];
      kill_n[t] = 1'b0;
      if (kill_v[t] && walk_end[t] < cyc + 3 && !(short_hold && !walks(t, kill_s[t]))) begin
        walk_end[t] = cyc + 3;
      end
      hold_v[t] = kill_v[t] || walk_end[t] >= cyc + 1 || hold_until[t] >= cyc + 1;

      // front end
      while (fe_q[t].size() < W) fe_q[t].push_back(gen_uop(t));
      begin
        int n;
        n = (c_state[t] == TS_ACTIVE && !draining && rand_range(0, 999) < fe_pm[t]) ? rand_range(1, W) : 0;
        if (fe_full[t] && c_state[t] == TS_ACTIVE && !draining) n = W;
        for (int j = 0; j < W; j++) begin
          in_v_cur[t][j] = j < n;
          in_u_cur[t][j] = fe_q[t][j];
        end
      end
    end

    for (int b = 0; b < NUM_BR_PORTS; b++) begin
      cur_res_v[b] = 1'b0;
      if (res_tid.size() != 0) begin
        cur_res_v[b] = 1'b1;
        cur_res_t[b] = res_tid.pop_front();
        cur_res_s[b] = res_seq.pop_front();
        void'(res_mis.pop_front());
        void'(res_ckv.pop_front());
        void'(res_ckid.pop_front());
      end
    end

    for (int t = 0; t < NT; t++) begin
      for (int j = 0; j < W; j++) begin
        in_valid[t][j] <= in_v_cur[t][j];
        in_uop[t][j]   <= in_u_cur[t][j];
      end
      kill_i.valid[t]   <= kill_v[t];
      kill_i.seq[t]     <= seq_t'(kill_s[t]);
      recov_i.hold[t]   <= hold_v[t];
      stat_i.retired[t] <= (SLOT_W+1)'(retired_n[t]);
      retired_n[t] = 0;

      regcnt_i.int_occ[t] <= cnt_t'(occ[0][t]);
      regcnt_i.fp_occ[t]  <= cnt_t'(occ[1][t]);
      ckpt_i.occ[t]       <= cnt_t'(ck_occ[t]);
      rob_i.seg_occ[t]    <= cnt_t'(segs_of(head_ent[t], tail_ent[t]));
      rob_i.tail_room[t]  <= (OFF_W+1)'((tail_ent[t] % 8 == 0 || (tail_zero && kill_prev[t])) ?
                                          0 : 8 - tail_ent[t] % 8);
      rob_i.ld_occ[t]     <= cnt_t'(rob_ld[t]);
      rob_i.st_occ[t]     <= cnt_t'(rob_st[t]);
      for (int q = 0; q < NUM_QUEUES; q++) iq_i.occ[q][t] <= cnt_t'(iq_occ[q][t]);

      ctl_i.state[t]  <= c_state[t];
      ctl_i.init[t]   <= c_init[t];
      ctl_i.weight[t] <= c_weight[t];
      for (int r = 0; r < NUM_RES; r++) begin
        ctl_i.limit[t][r]   <= cnt_t'(c_limit[t][r]);
        ctl_i.reserve[t][r] <= cnt_t'(c_reserve[t][r]);
      end
    end
    ctl_i.starve_bound  <= c_bound;
    ctl_i.fence         <= c_fence;
    ctl_i.replay_thresh <= '0;
    regcnt_i.int_free   <= cnt_t'(fifo[0].size());
    regcnt_i.fp_free    <= cnt_t'(fifo[1].size());
    ckpt_i.free_cnt     <= cnt_t'(ck_free());
    rob_i.seg_free      <= cnt_t'(ROB_SEGS - segs_total());
    for (int q = 0; q < NUM_QUEUES; q++) begin
      iq_i.free_cnt[q] <= cnt_t'(Q_ENTRIES[q] - iqs[q].size());
      for (int e = 0; e < 32; e++) iq_used_q[q][e] <= iq_used[q][e];
    end

    for (int b = 0; b < NUM_BR_PORTS; b++) begin
      recov_i.res_valid[b]      <= cur_res_v[b];
      recov_i.res_tid[b]        <= tid_t'(cur_res_t[b]);
      recov_i.res_seq[b]        <= seq_t'(cur_res_s[b]);
      recov_i.res_mispredict[b] <= 1'b0;
      recov_i.res_ckpt_valid[b] <= 1'b0;
      recov_i.res_ckpt[b]       <= '0;
    end

    // credits back from kills in the queues, at most seven a cycle
    begin
      int ld_n;
      int st_n;
      ld_n = (ld_ret_pend > 7) ? 7 : ld_ret_pend;
      st_n = (st_ret_pend > 7) ? 7 : st_ret_pend;
      ld_ret_pend -= ld_n;
      st_ret_pend -= st_n;
      iq_i.ld_credit_ret <= (SLOT_W+1)'(ld_n);
      iq_i.st_credit_ret <= (SLOT_W+1)'(st_n);
    end

    // grants, two a cycle
    begin
      logic [1:0] lg;
      logic [1:0] sg;
      lg = '0;
      sg = '0;
      // no grant while the units are in reset
      for (int b = 0; b < 2 && rst_n; b++) begin
        if (ld_ungranted > 0 && $urandom % 4 != 0) begin
          lg[b] = 1'b1;
          ld_ungranted--;
          ld_open++;
        end
        if (st_ungranted > 0 && $urandom % 4 != 0) begin
          sg[b] = 1'b1;
          st_ungranted--;
          st_open++;
        end
      end
      ld_grant <= lg;
      st_grant <= sg;
    end

    // the renamed group for DS, and the checkpoint ids of the RN2 group
    for (int i = 0; i < W; i++) begin
      Op o;
      o = dsg[i];
      rn_i.valid[i] <= (o != null);
      ckpt_i.rn2_valid[i] <= (rn2[i] != null) && rn2[i].ckpt && rn2[i].ckpt_id >= 0;
      ckpt_i.rn2_id[i]    <= (rn2[i] != null && rn2[i].ckpt_id >= 0) ? ckpt_id_t'(rn2[i].ckpt_id) : '0;
      if (o != null) begin
        int prior;
        prior = 0;
        for (int k = 0; k < i; k++) if (dsg[k] != null && dsg[k].tid == o.tid) prior++;
        rn_i.tid[i]   <= tid_t'(o.tid);
        rn_i.seq[i]   <= seq_t'(o.seq);
        rn_i.uop[i]   <= o.uop;
        rn_i.src1[i]  <= src_of(o.uop.src1, o.src_preg[0]);
        rn_i.src2[i]  <= src_of(o.uop.src2, o.src_preg[1]);
        rn_i.src3[i]  <= src_of(o.uop.src3, o.src_preg[2]);
        rn_i.dst[i]   <= '{valid: (uop_writes_int(o.uop) || uop_writes_fp(o.uop)),
                           tag: '{fp: o.dst_fp, preg: preg_t'(o.dst_preg)}};
        rn_i.old[i]   <= preg_t'(o.old_preg);
        rn_i.alloc[i] <= o.alloc;
        rn_i.elim[i]  <= o.elim;
        rn_i.zero[i]  <= o.zero;
        rob_i.rob_id[i] <= rob_id_t'(((o.tid * 7 + (tail_ent[o.tid] + prior) / 8) % ROB_SEGS) * 8 +
                                     (tail_ent[o.tid] + prior) % 8);
      end else begin
        rn_i.alloc[i] <= 1'b0;
        rn_i.elim[i]  <= 1'b0;
        rn_i.zero[i]  <= 1'b0;
      end
    end
  endtask

  // sources as renamed in RN2, read from the mapping table prior the op
  function automatic psrc_t src_of(areg_t a, int preg);
    psrc_t s;
    s = '0;
    if (!a.valid) return s;
    s.valid    = 1'b1;
    s.tag.fp   = a.fp;
    s.tag.preg = preg_t'(preg);
    return s;
  endfunction


  // ===========================================================================
  // Queue entries, taken in lane order like the queues
  // ===========================================================================
  always_comb begin
    for (int l = 0; l < W; l++) begin
      int q;
      int k;
      int found;
      q = int'(iq_i.queue[l]);
      if (q >= NUM_QUEUES) q = 0;
      k = 0;
      for (int m = 0; m < l; m++) begin
        if (iq_i.valid[m] && iq_i.queue[m] == iq_i.queue[l]) k++;
      end
      iq_i.idx[l] = '0;
      found = 0;
      for (int e = 0; e < 32; e++) begin
        if (e < Q_ENTRIES[q] && !iq_used_q[q][e]) begin
          if (found == k) iq_i.idx[l] = iq_idx_t'(e);
          found++;
        end
      end
    end
  end

  // store data lanes take the free STD entries in lane order
  iq_idx_t std_idx [W];

  always_comb begin
    int k;
    k = 0;
    for (int l = 0; l < W; l++) begin
      int found;
      std_idx[l] = '0;
      found = 0;
      if (HAS_STD) begin
        for (int e = 0; e < 32; e++) begin
          if (e < Q_ENTRIES[Q_STD] && !iq_used_q[Q_STD][e]) begin
            if (found == k) std_idx[l] = iq_idx_t'(e);
            found++;
          end
        end
        if (iq_i.std_valid[l]) k++;
      end
    end
  end

  always_comb begin
    busy_i.src_ready      = '1;
    busy_i.src_shadow     = '0;
    busy_i.src_prod_valid = '0;
    busy_i.src_prod_b     = '0;
    busy_i.src_prod_idx   = '0;
  end

  // ===========================================================================
  // One cycle of the model
  // ===========================================================================
  int last_retire_cyc;
  int fallback_pulses;

  int debug_from;
  int debug_to;
  bit nokill;

  // internal state of the units around a failure, for diagnosis only
  task automatic debug_print();
    for (int t = 0; t < NT; t++) begin
      $display("[%0d] t%0d st=%0d staged=%0d hold=%0d kill=%0d elig=%0d why=%0d r0=%0d ranked=%0d infl=%0d fit=%0d open=%0d",
               cyc, t, c_state[t], staged[t].size(), hold_v[t], kill_v[t], u_thread_sel.eligible[t],
               u_thread_sel.fit_reason[t], u_thread_sel.rank0[t], u_thread_sel.ranked[t], inflight[t],
               u_thread_sel.fit_count[t], fb_open[t].size());
      for (int r = 0; r < NUM_RES; r++) begin
        $display("        r%0d allow %0d taken %0d limit %0d dut_occ %0d", r, allow_i.allow[t][r],
                 taken[t][r], c_limit[t][r], stat_i.occ[t][r]);
      end
    end
    for (int t = 0; t < NT; t++) begin
      string l;
      l = "";
      foreach (rob[t][n]) l = {l, $sformatf(" %0d%s%s", rob[t][n].seq, rob[t][n].killed ? "k" : "",
                                               rob[t][n].done ? "d" : "")};
      $display("        t%0d head_seq %0d in_flight %0d ret %0d rob:%s", t, u_thread_sel.head_seq[t],
               u_thread_sel.in_flight[t], stat_i.retired[t], l);
    end
    for (int r = 0; r < NUM_RES; r++) $display("        pool r%0d %0d", r, allow_i.pool[r]);
    $display("        ld_open %0d st_open %0d ld_ungr %0d st_ungr %0d lsq_pend %0d", ld_open, st_open,
             ld_ungranted, st_ungranted, lsq_free_at.size());
  endtask

  task automatic step();
    int prior;
    prior = 0;
    for (int t = 0; t < NT; t++) prior += head_ent[t];
    if (cyc >= debug_from && cyc <= debug_to) debug_print();
    observe_rn1();
    snapshot();
    accept_inputs();
    rename_rn2();
    dispatch_ds();
    apply_kills();
    back_end();
    random_events();
    scenario();
    for (int i = 0; i < W; i++) begin
      dsg[i] = rn2[i];
      rn2[i] = rn1[i];
    end
    drive_next();
    for (int t = 0; t < NT; t++) begin
      rob_allow_2[t] = rob_allow_1[t];
      rob_allow_1[t] = int'(allow_i.allow[t][RES_ROB]);
      fallback_pulses += stat_i.ckpt_fallback[t];
      renamed_stat[t] += int'(stat_i.renamed[t]);
    end
    for (int t = 0; t < NT; t++) prior -= head_ent[t];
    if (prior != 0 || idle_model()) last_retire_cyc = cyc;
    if (cyc - last_retire_cyc > 1500) begin
      tb_error("no op retired for 1500 cycles");
      last_retire_cyc = cyc;
    end
  endtask

  // how the fit of every ranked thread ended, for the group statistics
  always @(posedge clk) begin
    if (rst_n && cyc > warmup && cyc <= run_cycles && $test$plusargs("group_stats")) begin
      for (int t = 0; t < NT; t++) begin
        if (u_thread_sel.rank0[t] || u_thread_sel.ranked[t]) fit_stops[u_thread_sel.fit_reason[t]]++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cyc++;
      step();
    end else begin
      drive_next();
    end
  end

  function automatic bit idle_model();
    for (int t = 0; t < NT; t++) begin
      if (staged[t].size() != 0 || rob[t].size() != 0 || walk_end[t] >= cyc) return 1'b0;
      if (kill_n[t] || kill_v[t]) return 1'b0;
    end
    for (int i = 0; i < W; i++) if (rn1[i] != null || rn2[i] != null || dsg[i] != null) return 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) if (iqs[q].size() != 0) return 1'b0;
    if (res_tid.size() != 0 || lsq_free_at.size() != 0) return 1'b0;
    if (ld_ret_pend != 0 || st_ret_pend != 0 || ld_ungranted != 0 || st_ungranted != 0) return 1'b0;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================
  localparam int FLOOR [NUM_RES] = '{default: 1, 0: 2, 1: 6, 2: 6, 3: 0};

  task automatic init_model();
    for (int f = 0; f < 2; f++) begin
      int n;
      n = (f == 0) ? INT_PREGS : FP_PREGS;
      refcnt[f] = new[n];
      fifo[f].delete();
      for (int p = 1; p < n; p++) fifo[f].push_back(p);
      pinned[f] = 0;
    end
    for (int t = 0; t < NT; t++) begin
      next_seq[t] = 0;
      inflight[t] = 0;
      fb_open[t].delete();
      wait_cnt[t] = 0;
      max_wait[t] = 0;
      head_ent[t] = 0;
      tail_ent[t] = 0;
      walk_end[t] = -1;
      hold_until[t] = -1;
      for (int f = 0; f < 2; f++) begin
        occ[f][t] = 0;
        for (int a = 0; a < 32; a++) map[t][f][a] = 0;
      end
      for (int r = 0; r < NUM_RES; r++) taken[t][r] = 0;
      for (int j = 0; j < W; j++) in_v_cur[t][j] = 1'b0;
    end
    for (int c = 0; c < CKPTS; c++) ck_used[c] = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) for (int e = 0; e < 32; e++) iq_used[q][e] = 1'b0;
    ld_ungranted = LD_CREDITS;
    st_ungranted = ST_CREDITS;
  endtask

  task automatic config_defaults();
    for (int t = 0; t < NT; t++) begin
      c_state[t]    = TS_ACTIVE;
      c_init[t]     = 1'b0;
      c_weight[t]   = 4'd1;
      lat_lo[t]     = 1;
      lat_hi[t]     = 8;
      fe_pm[t]      = 900;
      fe_full[t]    = 1'b0;
      starve_chk[t] = 1'b1;
      stall_want[t] = STALL_NONE;
      for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
      mix[t][OC_ALU]    = 40;
      mix[t][OC_BRANCH] = 12;
      mix[t][OC_MUL]    = 3;
      mix[t][OC_DIV]    = 1;
      mix[t][OC_LOAD]   = 15;
      mix[t][OC_STORE]  = 8;
      mix[t][OC_AMO]    = 1;
      mix[t][OC_FPU]    = 8;
      mix[t][OC_FDIV]   = 1;
      mix[t][OC_SYS]    = 1;
      mix[t][MIX_ZERO]  = 3;
      mix[t][MIX_MOVE]  = 4;
      for (int r = 0; r < NUM_RES; r++) begin
        c_limit[t][r]   = pool_cap(r);
        c_reserve[t][r] = FLOOR[r];
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_stall[q]  = 1'b0;
      issue_pm[q] = 700;
    end
    c_bound       = 6'd16;
    c_fence       = '0;
    kill_pm       = 4;
    kill_young_pm = 2;
    mispredict_pm = 40;
    hold_pm       = 4;
    dst_regs      = 15;
    elim_pm       = 500;
    commit_lat    = 6;
    res_lat       = 1;
    short_hold    = 1'b0;
    tail_zero     = 1'b0;
    check_starve  = 1'b0;
    warmup        = 150;
    run_cycles    = 4000;
  endtask

  // limits that add up to no more than each pool
  task automatic config_fair();
    for (int t = 0; t < NT; t++) begin
      for (int r = 0; r < NUM_RES; r++) c_limit[t][r] = pool_cap(r) / NT;
    end
  endtask

  // ports that may be fenced: a sibling takes every class of the port
  function automatic logic [NUM_PORTS-1:0] random_fence();
    logic [NUM_PORTS-1:0] f;
    f = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int s;
      s = PORT_SIBLING[p];
      if (s < 0 || f[s]) continue;
      if ((PORT_CLASSES[s] & PORT_CLASSES[p]) != PORT_CLASSES[p]) continue;
      if ($urandom % 3 == 0) f[p] = 1'b1;
    end
    return f;
  endfunction

  // ===========================================================================
  // Directed scenarios
  // ===========================================================================
  localparam int NEW  = NT - 1;
  localparam int STALL_CASES = 9;
  localparam int STALL_PHASE = 300;
  int   rate_threads;
  int   phase_at [4];
  int   ins_mark [NUM_QUEUES][NT];
  int   min_free;
  int   picked_mark [NT];
  int   renamed_mark [NT];

  // stops of one thread: drained with ops staged, drained with nothing
  // staged, and flushed with ops in the ROB and in staging
  localparam int STOPS      = 3;
  localparam int STOP_RUN   = 200;
  localparam int STOP_PARK  = 40;
  localparam int STOP_BOUND = 400;
  int   stop_step;
  int   stop_no;
  int   stop_next;
  int   stop_at    [STOPS];
  int   stop_kill  [STOPS];
  int   stop_mark  [16];
  int   stop_seen  [STOPS][16];

  // one thread renames ops of one queue, a class per phase
  localparam int        INSERT_PHASE = 700;
  localparam int        INSERT_BURST = 60;
  localparam int        INSERT_MIN   = 20;
  localparam op_class_e INSERT_CLASS [4] = '{OC_MUL, OC_LOAD, OC_FPU, OC_STORE};
  int   insert_hits [4];

  // queues the op must insert into, none for an ALU op, which has two
  function automatic bit bound_to(op_class_e c, int q);
    if (splits(c) && q == Q_STD) return 1'b1;
    case (c)
      OC_MUL, OC_DIV, OC_SYS: return q == Q_INT_A;
      OC_BRANCH:              return q == Q_INT_B;
      OC_LOAD, OC_AMO:        return q == Q_MEM;
      OC_FPU, OC_FDIV:        return q == Q_FP;
      default:                return is_store(c) && q == Q_MEM;
    endcase
  endfunction

  // The thread that filled slot 0 took four ops of a queue and had a fifth
  // staged, which fails on the group's four inserts of that queue.
  task automatic check_inserts(int thread_n [NT]);
    int     t;
    int     ph;
    int     ins [NUM_QUEUES];
    bit     full;
    Op      next;
    stall_e want;
    stall_e got;

    if (rn1[0] == null) return;
    t = rn1[0].tid;
    if (thread_n[t] != INS_MAX || s_staged[t] <= INS_MAX || staged[t].size() == 0) return;
    if (!s_active[t] || s_hold[t] || s_kill[t] || s_after[t]) return;
    next = staged[t][0];
    if (uop_is_serial(next.uop) || uop_is_zero_idiom(next.uop)) return;

    for (int q = 0; q < NUM_QUEUES; q++) ins[q] = 0;
    for (int i = 0; i < W; i++) begin
      if (rn1[i] != null && rn1[i].tid == t) begin
        for (int q = 0; q < NUM_QUEUES; q++) ins[q] += rn1[i].takes[RES_Q0+q];
      end
    end
    full = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) if (bound_to(next.uop.cls, q) && ins[q] >= INS_MAX) full = 1'b1;
    if (!full) return;

    want = STALL_IQ;
    got  = stat_i.stall[t];
    ph   = ((cyc - 1) / INSERT_PHASE) % 4;
    insert_hits[ph]++;
    if (got != want) begin
      tb_error($sformatf("thread %0d took four ops of its next op's queue (class %0d) but stall reason %0d, expected %0d",
                         t, next.uop.cls, got, want));
    end
  endtask

  task automatic scenario();
    case (test_name)
      "random_shared": begin
        if (cyc % 300 == 0) c_fence = random_fence();
      end

      "case1_new_reserve": begin
        int q_free;
        q_free = Q_ENTRIES[Q_INT_A] - iqs[Q_INT_A].size();
        c_init[NEW] = 1'b0;
        // fill INT_A, then drain it to half the new reserve
        if (cyc == phase_at[0]) begin
          for (int t = 0; t < NEW; t++) fe_pm[t] = 0;
          q_stall[Q_INT_A]  = 1'b0;
          issue_pm[Q_INT_A] = 400;
        end
        if (cyc > phase_at[0] && cyc < phase_at[1]) begin
          q_stall[Q_INT_A] = q_free >= c_reserve[NEW][RES_Q0+Q_INT_A] / 2;
        end
        if (cyc == phase_at[1]) begin
          if (q_free == 0 || q_free >= c_reserve[NEW][RES_Q0+Q_INT_A]) begin
            tb_error($sformatf("setup: %0d INT_A entries free when the thread arrives", q_free));
          end
          c_state[NEW] = TS_ACTIVE;
          c_init[NEW]  = 1'b1;
          for (int t = 0; t < NT; t++) fe_pm[t] = 900;
        end
        // groups picked before the thread arrived may still land
        if (cyc == phase_at[1] + 6) begin
          for (int t = 0; t < NEW; t++) ins_mark[Q_INT_A][t] = ins_by[Q_INT_A][t];
        end
        // free entries stay below the new reserve: nobody renames into INT_A
        if (cyc == phase_at[2]) begin
          ins_mark[Q_INT_A][NEW] = 0;
          for (int t = 0; t < NT; t++) begin
            if (ins_by[Q_INT_A][t] != ins_mark[Q_INT_A][t]) begin
              tb_error($sformatf("thread %0d took INT_A entries while free entries (%0d) were below the unmet reserves",
                                 t, q_free));
            end
          end
          q_stall[Q_INT_A]  = 1'b0;
          issue_pm[Q_INT_A] = 60;
          for (int t = 0; t < NEW; t++) fe_pm[t] = 0;
        end
        if (cyc == phase_at[3] && ins_by[Q_INT_A][NEW] == 0) begin
          tb_error("arriving thread never renamed into its reserve");
        end
      end

      // Each thread has its own resources closed by zero limits, with ops
      // that need them, and one thread runs free. The expected reason is the
      // first closed resource in the order ROB, integer registers, FP
      // registers, issue queue, load credits, store credits.
      "stall_reasons": begin
        int ph;
        int at;
        ph = (cyc - 1) / STALL_PHASE;
        at = (cyc - 1) % STALL_PHASE;
        for (int t = 0; t < NT; t++) begin
          int sc;
          sc = (ph + t * ((STALL_CASES + 1) / NT)) % (STALL_CASES + 1);
          if (ph < STALL_CASES + 1 && at == 0) begin
            for (int r = 0; r < NUM_RES; r++) c_limit[t][r] = pool_cap(r);
            for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
            case (sc)
              0, 2, 8: mix[t][OC_MUL] = 1;
              1, 7:    mix[t][OC_FPU] = 1;
              3, 6:    mix[t][OC_LOAD] = 1;
              4:       mix[t][OC_STORE] = 1;
              5:       mix[t][OC_ALU] = 1;
              default: begin
                mix[t][OC_ALU]    = 50;
                mix[t][OC_BRANCH] = 10;
                mix[t][OC_LOAD]   = 20;
                mix[t][OC_STORE]  = 10;
                mix[t][OC_FPU]    = 10;
              end
            endcase
          end
          if (ph < STALL_CASES + 1 && at == 60) begin
            case (sc)
              0: c_limit[t][RES_IREG] = 0;
              1: c_limit[t][RES_FREG] = 0;
              2: c_limit[t][RES_Q0+Q_INT_A] = 0;
              3: c_limit[t][RES_LDC] = 0;
              4: c_limit[t][RES_STC] = 0;
              5: c_limit[t][RES_ROB] = 0;
              6: begin
                c_limit[t][RES_LDC]      = 0;
                c_limit[t][RES_Q0+Q_MEM] = 0;
              end
              7: begin
                c_limit[t][RES_Q0+Q_FP] = 0;
                c_limit[t][RES_FREG]    = 0;
              end
              8: c_limit[t][RES_ROB] = 0;
              default: ;
            endcase
          end
          // the tail segment fills first, or the register limit would stop it
          if (ph < STALL_CASES + 1 && at == 100 && sc == 8) c_limit[t][RES_IREG] = 0;
          case (sc)
            0:       stall_want[t] = STALL_IREG;
            1:       stall_want[t] = STALL_FREG;
            2:       stall_want[t] = STALL_IQ;
            3:       stall_want[t] = STALL_LDQ;
            4:       stall_want[t] = STALL_STQ;
            5:       stall_want[t] = STALL_ROB;
            6:       stall_want[t] = STALL_IQ;
            7:       stall_want[t] = STALL_FREG;
            8:       stall_want[t] = STALL_ROB;
            default: stall_want[t] = STALL_NONE;
          endcase
          if (!(ph < STALL_CASES + 1 && at >= 150)) stall_want[t] = STALL_NONE;
        end
        // open every resource again so that the model drains
        if (cyc == run_cycles) begin
          for (int t = 0; t < NT; t++) begin
            for (int r = 0; r < NUM_RES; r++) c_limit[t][r] = pool_cap(r);
          end
          if (stall_hits < 300 * NT) begin
            tb_error($sformatf("setup: only %0d cycles checked the stall reason", stall_hits));
          end
          $display("rank 0 picks cut at a ROB segment: %0d", rob_cut_hits);
          if (rob_cut_hits == 0) tb_error("setup: no pick of rank 0 cut at a ROB segment");
        end
      end

      // The front end comes in bursts, so that the queue drains in between
      // and its room does not end the fit first.
      "stall_inserts": begin
        if ((cyc - 1) % INSERT_PHASE == 0 && cyc <= 4 * INSERT_PHASE) begin
          for (int k = 0; k < MIX_N; k++) mix[0][k] = 0;
          mix[0][INSERT_CLASS[((cyc - 1) / INSERT_PHASE) % 4]] = 1;
        end
        fe_full[0] = (cyc - 1) % INSERT_BURST < INSERT_BURST / 3;
        if (cyc == run_cycles) begin
          for (int p = 0; p < 4; p++) begin
            $display("insert rule checks, class %0d: %0d", INSERT_CLASS[p], insert_hits[p]);
            if (insert_hits[p] < INSERT_MIN)
              tb_error($sformatf("setup: only %0d groups of class %0d met the insert rule", insert_hits[p],
                                 INSERT_CLASS[p]));
          end
        end
      end

      "stall_stop": begin
        int k;
        case (stop_step)
          // Run, then stop with staging full just after a pick, so that slow
          // ops are in flight. The second stop comes as staging runs empty,
          // while its last ops are still in flight.
          0: begin
            if (stop_no == 1 && cyc == stop_next - 60) begin
              fe_pm[NEW]   = 0;
              fe_full[NEW] = 1'b0;
            end
            if (stop_no == 1 ? cyc > stop_next - 60 && staged[NEW].size() == 0 :
                               cyc >= stop_next && rn1_count(NEW) != 0) begin
              if ((stop_no == 1) != (staged[NEW].size() == 0)) begin
                tb_error($sformatf("setup: stop %0d begins with %0d ops staged", stop_no,
                                   staged[NEW].size()));
              end
              if (stop_no == 2 && inflight[NEW] == 0) tb_error("setup: flushed stop with nothing in flight");
              c_state[NEW]     = TS_STOPPING;
              stop_at[stop_no] = cyc;
              stop_mark        = off_checks;
              stop_step        = 1;
            end
          end

          // a drain ends once nothing renamed is in flight, a flush at once,
          // and either way the kill is at the next unretired op
          1: begin
            if (pipe_ops(NEW) + rn1_count(NEW) == 0 && (stop_no == 2 || inflight[NEW] == 0)) begin
              k = next_seq[NEW];
              if (staged[NEW].size() != 0) k = staged[NEW][0].seq;
              for (int n = rob[NEW].size() - 1; n >= 0; n--) if (!rob[NEW][n].killed) k = rob[NEW][n].seq;
              schedule_kill(NEW, k);
              stop_kill[stop_no] = cyc;
              stop_next          = cyc + 6;
              stop_step          = 2;
            end else if (cyc - stop_at[stop_no] > STOP_BOUND) begin
              tb_error($sformatf("setup: stop %0d did not drain", stop_no));
              stop_step = 4;
            end
          end

          2: begin
            if (cyc == stop_next) begin
              c_state[NEW] = TS_PARKED;
              stop_next    = cyc + STOP_PARK;
              stop_step    = 3;
            end
          end

          3: begin
            if (cyc == stop_next) begin
              c_state[NEW] = TS_ACTIVE;
              for (int r = 0; r < 16; r++) stop_seen[stop_no][r] = off_checks[r] - stop_mark[r];
              fe_pm[NEW]   = 900;
              fe_full[NEW] = 1'b1;
              stop_no++;
              stop_next    = cyc + STOP_RUN;
              stop_step    = (stop_no == STOPS) ? 4 : 0;
            end
          end

          default: ;
        endcase

        // Stops 0 and 2 count thread state from the first STOPPING cycle up
        // to and including the kill, stop 1 never
        if (cyc == run_cycles) begin
          if (stop_step != 4 || stop_no != STOPS) tb_error($sformatf("setup: only %0d stops ran", stop_no));
          for (int n = 0; n < stop_no; n++) begin
            int span;
            span = stop_kill[n] - stop_at[n] + 1;
            $display("stop %0d: %0d cycles to the kill, thread state %0d, recovery %0d, no ops %0d", n, span,
                     stop_seen[n][STALL_STATE], stop_seen[n][STALL_RECOV], stop_seen[n][STALL_EMPTY]);
            if (stop_seen[n][STALL_STATE] != ((n == 1) ? 0 : span))
              tb_error($sformatf("stop %0d: %0d thread-state cycles checked in a stop of %0d", n,
                                 stop_seen[n][STALL_STATE], span));
            if (n == 1 && stop_seen[n][STALL_EMPTY] < span + STOP_PARK / 2)
              tb_error($sformatf("stop 1: only %0d empty cycles checked", stop_seen[n][STALL_EMPTY]));
            if (stop_seen[n][STALL_RECOV] == 0) tb_error($sformatf("stop %0d: no recovery cycle checked", n));
            if (n != 2 && span < 10) tb_error($sformatf("setup: drain of stop %0d took only %0d cycles", n, span));
          end
        end
      end

      // the specification's rename rates, with every front end full
      "rename_rate": begin
        if (cyc == run_cycles) begin
          real rate;
          real target;
          rate   = real'(n_window) / real'(run_cycles - warmup);
          target = (NT == 4) ? 5.4 : 3.6;
          $display("rename rate %0.2f ops per cycle", rate);
          if (rate_threads == NT && rate < target) tb_error($sformatf("rename rate %0.2f below %0.1f", rate, target));
        end
      end

      // groups of every thread count up to four
      "group_ranks": begin
        if (cyc == run_cycles - 1) begin
          for (int n = 1; n <= NT; n++) $display("groups of %0d threads: %0d", n, group_threads[n]);
          for (int n = 2; n <= ((NT < 4) ? NT : 4); n++) begin
            if (group_threads[n] == 0) tb_error($sformatf("no group of %0d threads", n));
          end
          $display("ROB segments opened behind rank 0: %0d", later_segs);
          if (later_segs == 0) tb_error("no thread behind rank 0 opened a ROB segment");
        end
      end

      // The kill point is the oldest op of the thread not yet in the ROB, as
      // after a mispredict of its youngest op there. The kill then leaves no
      // op of the thread in RN1, RN2 or DS, where the zero tail room would
      // count as an empty tail segment.
      "kill_rob_limit": begin
        for (int t = 0; t < NT; t++) begin
          bit clear;
          if (draining || c_state[t] != TS_ACTIVE || staged[t].size() == 0) continue;
          clear = rn1_count(t) == 0;
          for (int i = 0; i < W; i++) if (rn2[i] != null && rn2[i].tid == t) clear = 1'b0;
          if (clear && rand_range(0, 999) < 60) schedule_kill(t, staged[t][0].seq);
        end
        if (cyc == run_cycles) begin
          $display("picks after a zero ROB allowance: %0d", zero_allow_picks);
          if (zero_allow_picks == 0) tb_error("no pick followed a zero ROB allowance");
        end
      end

      "case2_move_pin": begin
        if (fifo[0].size() < min_free) min_free = fifo[0].size();
        if (cyc == run_cycles - 1 && min_free > W) begin
          tb_error($sformatf("setup: the free list never ran low (%0d left)", min_free));
        end
      end

      "case4_guard_band", "case6_limit_sum": begin
        if (cyc == warmup) for (int t = 0; t < NT; t++) renamed_mark[t] = renamed_n[t];
        if (cyc == run_cycles - 1) begin
          int t;
          t = (test_name == "case4_guard_band") ? 0 : NEW;
          if (renamed_n[t] - renamed_mark[t] < 100) begin
            tb_error($sformatf("thread %0d renamed only %0d ops", t, renamed_n[t] - renamed_mark[t]));
          end
        end
      end

      default: ;
    endcase
  endtask

  task automatic configure();
    config_defaults();
    case (test_name)
      "random_fair": begin
        config_fair();
        check_starve = 1'b1;
        run_cycles   = 6000;
      end

      "random_shared": begin
        run_cycles = 6000;
      end

      "case1_new_reserve": begin
        for (int t = 0; t < NT; t++) begin
          for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
          mix[t][OC_MUL] = 1;
        end
        c_state[NEW] = TS_OFFLINE;
        fe_pm[NEW]   = 0;
        c_reserve[NEW][RES_Q0+Q_INT_A] = Q_ENTRIES[Q_INT_A] / 4 + 4;
        q_stall[Q_INT_A] = 1'b1;
        kill_pm       = 0;
        kill_young_pm = 0;
        hold_pm       = 0;
        phase_at[0]   = 250;
        phase_at[1]   = 400;
        phase_at[2]   = 550;
        phase_at[3]   = 1200;
        run_cycles    = 1300;
      end

      "case2_move_pin": begin
        for (int t = 0; t < NT; t++) begin
          for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
          mix[t][OC_ALU] = 1;
          lat_lo[t] = 20;
          lat_hi[t] = 40;
        end
        dst_regs      = 4;
        kill_pm       = 2;
        mispredict_pm = 0;
        min_free      = 1 << 20;
        run_cycles    = 3000;
      end

      "case4_guard_band": begin
        c_limit[0][RES_IREG] = FLOOR[RES_IREG];
        for (int t = 0; t < NT; t++) begin
          for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
          mix[t][OC_ALU] = 1;
          lat_lo[t] = (t == 0) ? 1 : 30;
          lat_hi[t] = (t == 0) ? 3 : 60;
          starve_chk[t] = (t == 0);
        end
        check_starve = 1'b1;
        kill_pm      = 0;
        mispredict_pm = 0;
        run_cycles   = 3000;
      end

      "case6_limit_sum": begin
        config_fair();
        for (int t = 0; t < NT; t++) begin
          c_limit[t][RES_IREG] = spec_pool(0) / NT + ((t == NEW) ? spec_pool(0) % NT : 0);
          for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
          mix[t][OC_ALU] = 1;
          lat_lo[t] = (t == NEW) ? 40 : 400;
          lat_hi[t] = (t == NEW) ? 80 : 500;
        end
        check_starve  = 1'b1;
        kill_pm       = 0;
        kill_young_pm = 0;
        mispredict_pm = 0;
        hold_pm       = 0;
        warmup        = 600;
        run_cycles    = 3000;
      end

      "stall_reasons": begin
        for (int t = 0; t < NT; t++) begin
          fe_full[t]    = 1'b1;
          stall_want[t] = STALL_NONE;
        end
        kill_pm       = 0;
        kill_young_pm = 0;
        mispredict_pm = 0;
        hold_pm       = 0;
        run_cycles    = (STALL_CASES + 1) * STALL_PHASE + 10;
      end

      // Thread 0 runs alone with every pool open, so that only the slots and
      // the four inserts of a queue can end its fit.
      "stall_inserts": begin
        if (W <= INS_MAX) tb_error("setup: a group of this build holds no more ops than one queue's inserts");
        for (int t = 1; t < NT; t++) begin
          c_state[t] = TS_OFFLINE;
          fe_pm[t]   = 0;
        end
        fe_pm[0]   = 0;
        lat_lo[0]  = 1;
        lat_hi[0]  = 4;
        for (int q = 0; q < NUM_QUEUES; q++) issue_pm[q] = 1000;
        for (int p = 0; p < 4; p++) insert_hits[p] = 0;
        kill_pm       = 0;
        kill_young_pm = 0;
        mispredict_pm = 0;
        hold_pm       = 0;
        run_cycles    = 4 * INSERT_PHASE + 10;
      end

      // The stopped thread holds one ROB segment of slow multiplies, so its
      // staging is full when the stop begins and its drain takes a while.
      "stall_stop": begin
        for (int k = 0; k < MIX_N; k++) mix[NEW][k] = 0;
        mix[NEW][OC_MUL]      = 1;
        fe_full[NEW]          = 1'b1;
        lat_lo[NEW]           = 20;
        lat_hi[NEW]           = 40;
        c_limit[NEW][RES_ROB] = 1;
        kill_pm       = 0;
        kill_young_pm = 0;
        mispredict_pm = 0;
        hold_pm       = 0;
        stop_step     = 0;
        stop_no       = 0;
        stop_next     = 300;
        run_cycles    = 300 + STOPS * (STOP_RUN + STOP_PARK + STOP_BOUND);
      end

      // every thread keeps its staging full of an integer kernel's mix, with
      // limits that an apply accepts, so that no pool is oversubscribed
      "rename_rate": begin
        if (!$value$plusargs("threads=%d", rate_threads)) rate_threads = NT;
        if (rate_threads > 1) config_fair();
        // measurement only: each thread may fill every issue queue, so that
        // the cost of the thread's own queue room can be told from packing
        if ($test$plusargs("open_iq")) begin
          for (int t = 0; t < NT; t++) begin
            for (int q = 0; q < NUM_QUEUES; q++) c_limit[t][RES_Q0+q] = pool_cap(RES_Q0+q);
          end
        end
        for (int q = 0; q < NUM_QUEUES; q++) issue_pm[q] = 1000;
        for (int t = 0; t < NT; t++) begin
          for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
          mix[t][OC_ALU]    = 50;
          mix[t][OC_BRANCH] = 12;
          mix[t][OC_MUL]    = 2;
          mix[t][OC_LOAD]   = 22;
          mix[t][OC_STORE]  = 10;
          mix[t][MIX_ZERO]  = 2;
          mix[t][MIX_MOVE]  = 2;
          fe_full[t]        = 1'b1;
          lat_lo[t]         = 1;
          lat_hi[t]         = 4;
          if (t >= rate_threads) begin
            c_state[t] = TS_OFFLINE;
            fe_pm[t]   = 0;
            fe_full[t] = 1'b0;
          end
        end
        check_starve  = 1'b1;
        kill_pm       = 0;
        kill_young_pm = 0;
        mispredict_pm = 0;
        hold_pm       = 0;
        run_cycles    = 4000;
      end

      // short windows on every thread, so that groups take several threads
      "group_ranks": begin
        for (int q = 0; q < NUM_QUEUES; q++) issue_pm[q] = 1000;
        for (int t = 0; t < NT; t++) begin
          for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
          mix[t][OC_ALU]   = 3;
          mix[t][OC_LOAD]  = 1;
          mix[t][OC_STORE] = 1;
          fe_pm[t]  = 250;
          lat_lo[t] = 1;
          lat_hi[t] = 3;
        end
        check_starve  = 1'b1;
        kill_pm       = 0;
        kill_young_pm = 0;
        mispredict_pm = 0;
        hold_pm       = 0;
        run_cycles    = 3000;
      end

      // every thread busy under the smallest legal bound
      "starve_low": begin
        for (int q = 0; q < NUM_QUEUES; q++) issue_pm[q] = 1000;
        for (int t = 0; t < NT; t++) begin
          for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
          mix[t][OC_ALU] = 1;
          fe_full[t] = 1'b1;
          lat_lo[t]  = 1;
          lat_hi[t]  = 3;
        end
        c_bound       = 6'(NT);
        check_starve  = 1'b1;
        kill_pm       = 0;
        kill_young_pm = 0;
        mispredict_pm = 0;
        hold_pm       = 0;
        run_cycles    = 4000;
      end

      // a light thread stays behind heavy ones that always fill the group
      "starve_bound": begin
        for (int q = 0; q < NUM_QUEUES; q++) issue_pm[q] = 1000;
        for (int t = 0; t < NT; t++) begin
          for (int k = 0; k < MIX_N; k++) mix[t][k] = 0;
          mix[t][OC_ALU]  = 4;
          mix[t][OC_LOAD] = (t == NEW) ? 0 : 2;
          mix[t][OC_FPU]  = (t == NEW) ? 0 : 2;
          c_weight[t] = (t == NEW) ? 4'd1 : 4'd15;
          fe_full[t]  = (t != NEW);
          lat_lo[t]   = (t == NEW) ? 50 : 1;
          lat_hi[t]   = (t == NEW) ? 80 : 3;
        end
        c_bound       = 6'd32;
        check_starve  = 1'b1;
        kill_pm       = 0;
        kill_young_pm = 0;
        mispredict_pm = 0;
        hold_pm       = 0;
        run_cycles    = 3000;
      end

      // Thread 0 runs alone at its ROB limit and is killed at staged ops,
      // which needs no walk. Its fits open three cycles after the kill, and
      // its tail room reads zero in the cycle after the kill. Branches
      // mispredict as well, and their recoveries walk. No other thread runs,
      // because the stall reason of a fit's rest taken at rank 0 stays the
      // slots that ended the whole fit, where the testbench expects ROB.
      "kill_rob_limit": begin
        for (int t = 1; t < NT; t++) begin
          c_state[t] = TS_OFFLINE;
          fe_pm[t]   = 0;
        end
        c_limit[0][RES_ROB]  = FLOOR[RES_ROB];
        c_limit[0][RES_CKPT] = FLOOR[RES_CKPT];
        fe_full[0] = 1'b1;
        lat_lo[0]  = 4;
        lat_hi[0]  = 20;
        kill_pm       = 0;
        kill_young_pm = 0;
        mispredict_pm = 200;
        hold_pm       = 0;
        short_hold    = 1'b1;
        tail_zero     = 1'b1;
        run_cycles    = 4000;
      end

      "r6_kill_giveback": begin
        for (int t = 0; t < NT; t++) begin
          mix[t][OC_LOAD]  = 25;
          mix[t][OC_STORE] = 15;
        end
        kill_pm       = 15;
        kill_young_pm = 60;
        run_cycles    = 4000;
      end

      "r7_credit_return": begin
        for (int t = 0; t < NT; t++) begin
          mix[t][OC_LOAD]  = 35;
          mix[t][OC_STORE] = 25;
          mix[t][OC_AMO]   = 2;
        end
        issue_pm[Q_MEM] = 120;
        kill_pm       = 25;
        kill_young_pm = 5;
        run_cycles    = 4000;
      end

      // thread 0 has no checkpoints and renames past its open branches
      "branch_cap": begin
        c_limit[0][RES_CKPT] = 0;
        for (int t = 0; t < NT; t++) begin
          mix[t][OC_BRANCH] = 40;
          lat_lo[t] = 10;
          lat_hi[t] = 40;
        end
        check_starve  = 1'b1;
        mispredict_pm = 20;
        run_cycles    = 4000;
      end

      "serial_ops": begin
        for (int t = 0; t < NT; t++) begin
          mix[t][OC_SYS] = 8;
          mix[t][OC_AMO] = 6;
        end
        run_cycles = 4000;
      end

      default: begin
        $display("unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  // ===========================================================================
  // Leak check after a drain
  // ===========================================================================
  task automatic final_checks();
    for (int t = 0; t < NT; t++) begin
      for (int r = 1; r < NUM_RES; r++) begin
        if (stat_i.occ[t][r] != '0) begin
          tb_error($sformatf("thread %0d still holds %0d of resource %0d after the drain", t, stat_i.occ[t][r], r));
        end
      end
      if (int'(stat_i.occ[t][RES_ROB]) != segs_of(head_ent[t], tail_ent[t])) begin
        tb_error($sformatf("thread %0d ROB segments %0d, expected %0d", t, stat_i.occ[t][RES_ROB],
                           segs_of(head_ent[t], tail_ent[t])));
      end
    end
    if (int'(allow_i.pool[RES_LDC]) != LD_CREDITS) begin
      tb_error($sformatf("load credits %0d after the drain (slots open %0d)", allow_i.pool[RES_LDC], ld_open));
    end
    if (int'(allow_i.pool[RES_STC]) != ST_CREDITS) tb_error($sformatf("store credits %0d after the drain", allow_i.pool[RES_STC]));
    if (int'(allow_i.pool[RES_CKPT]) != CKPTS) tb_error($sformatf("checkpoints %0d after the drain", allow_i.pool[RES_CKPT]));
    if (int'(allow_i.pool[RES_ROB]) != ROB_SEGS - segs_total()) tb_error("ROB pool wrong after the drain");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (int'(allow_i.pool[RES_Q0+q]) != Q_ENTRIES[q]) tb_error($sformatf("queue %0d pool %0d after the drain", q, allow_i.pool[RES_Q0+q]));
    end
    if (int'(allow_i.pool[RES_IREG]) != ((spec_pool(0) < fifo[0].size()) ? spec_pool(0) : fifo[0].size())) begin
      tb_error($sformatf("integer register pool %0d after the drain", allow_i.pool[RES_IREG]));
    end
    for (int t = 0; t < NT; t++) begin
      if (renamed_stat[t] != renamed_n[t]) begin
        tb_error($sformatf("thread %0d renamed count %0d, expected %0d", t, renamed_stat[t], renamed_n[t]));
      end
    end
    if (test_name == "branch_cap" && n_fallback_more == 0) begin
      tb_error("no branch renamed while another of its thread was open without a checkpoint");
    end
    if (fallback_pulses != n_fallback) begin
      tb_error($sformatf("%0d fallback pulses for %0d fallback branches", fallback_pulses, n_fallback));
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_fair";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("debug_from=%d", debug_from)) debug_from = -1;
    if (!$value$plusargs("debug_to=%d", debug_to)) debug_to = -1;
    if ($test$plusargs("nokill")) begin
      nokill = 1'b1;
    end
    void'($urandom(seed));
    errors          = 0;
    cyc             = 0;
    draining        = 1'b0;
    fallback_pulses = 0;
    init_model();
    configure();
    for (int t = 0; t < NT; t++) begin
      for (int r = 0; r < NUM_RES; r++) limit_seen[t][r] = c_limit[t][r];
    end
    if (nokill) begin
      kill_pm       = 0;
      kill_young_pm = 0;
      mispredict_pm = 0;
    end
    if (test_name == "case2_move_pin") begin
      int keep;
      keep = 40;
      while (fifo[0].size() > keep) begin
        void'(fifo[0].pop_front());
        pinned[0]++;
      end
    end

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    wait (cyc >= run_cycles);
    draining = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_stall[q] = 1'b0;
      if (issue_pm[q] < 300) issue_pm[q] = 300;
    end
    for (int t = 0; t < NT; t++) begin
      lat_lo[t] = 1;
      lat_hi[t] = 4;
    end
    begin
      int limit_cyc;
      limit_cyc = cyc + 3000;
      while (!idle_model() && cyc < limit_cyc) @(posedge clk);
      if (!idle_model()) tb_error("the model did not drain");
    end
    repeat (10) @(posedge clk);
    final_checks();

    $display("test %s seed %0d: %0d cycles, %0d ops picked, %0d kills, %0d fallbacks (%0d behind another), longest wait %0d",
             test_name, seed, cyc, n_picked, n_kills, n_fallback, n_fallback_more, max_wait_all());
    if ($test$plusargs("group_stats")) begin
      for (int n = 0; n <= W; n++) $display("groups of %0d: %0d", n, group_hist[n]);
      $display("short groups at the lane limit %0d, with two threads %0d", lost_lanes, lost_threads);
      $display("short groups with every lane used %0d", lost_full);
      for (int r = 0; r < 16; r++) begin
        if (fit_stops[r] != 0) $display("fits of ranked threads ending on reason %0d: %0d", r, fit_stops[r]);
      end
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("PASS %s", test_name);
    $finish;
  end

  function automatic int max_wait_all();
    int m;
    m = 0;
    for (int t = 0; t < NT; t++) if (max_wait[t] > m) m = max_wait[t];
    return m;
  endfunction

endmodule
