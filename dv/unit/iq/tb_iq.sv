// =============================================================================
// tb_iq.sv : issue-queue unit testbench against the reference model
// =============================================================================

module tb_iq;
  import sf_build_pkg::*;
  import sf_pkg::*;
  import sf_iq_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sf_iq_ds_if iq_ds ();
  sf_sched_if sched ();
  sf_kill_if kill ();
  sf_ctl_if ctl ();
  sf_stat_if stat ();

  sf_iq u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .iq_ds(iq_ds.iq),
      .sched(sched.iq),
      .kill (kill.dst),
      .ctl  (ctl.unit),
      .stat (stat.iq)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  localparam int TAG_POOL = 24;

  iq_model                 model;
  int                      errors;
  int                      checks;
  int                      cycles_run;
  int                      seq_next         [NUM_THREADS];
  string                   test_name;

  // responses owed by the load-store queue and the dividers, by cycle
  logic    [ SHADOW_W-1:0] owe_done         [longint];
  logic    [ SHADOW_W-1:0] owe_replay       [longint];
  logic    [          3:0] owe_div          [longint];

  // random traffic knobs
  int                      ds_rate;
  int                      kill_rate;
  int                      keep_killed_rate;
  int                      ready_rate;
  int                      spec_rate;
  int                      cancel_rate;
  int                      clear_rate;
  int                      wk_rate;
  int                      block_rate;
  int                      fence_rate;
  int                      replay_rate;
  int                      reject_rate;
  int                      reset_rate;
  logic    [NUM_PORTS-1:0] fence_now;

  function automatic bit chance(int per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR [%s] cycle %0d: %s", test_name, model.cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Driving and checking
  // ---------------------------------------------------------------------------
  function automatic in_t idle();
    in_t in;
    in = '{default: '0};
    in.slot_now = SLOT_NOW_W'(model.cycle % SHADOW_SLOTS);
    in.fence = fence_now;
    return in;
  endfunction

  task automatic drive(in_t in);
    iq_ds.valid          = in.ds_valid;
    iq_ds.queue          = in.ds_queue;
    iq_ds.port           = in.ds_port;
    iq_ds.tid            = in.ds_tid;
    iq_ds.seq            = in.ds_seq;
    iq_ds.rob            = in.ds_rob;
    iq_ds.cls            = in.ds_cls;
    iq_ds.func           = in.ds_func;
    iq_ds.src            = in.ds_src;
    iq_ds.src_ready      = in.ds_ready;
    iq_ds.src_shadow     = in.ds_shadow;
    iq_ds.src_prod_valid = in.ds_prod_valid;
    iq_ds.src_prod_b     = in.ds_prod_b;
    iq_ds.src_prod_idx   = in.ds_prod_idx;
    iq_ds.dst            = in.ds_dst;
    iq_ds.ckpt_valid     = in.ds_ckpt_valid;
    iq_ds.ckpt           = in.ds_ckpt;
    sched.wk_valid       = in.wk_valid;
    sched.wk_tag         = in.wk_tag;
    sched.wk_shadow      = in.wk_shadow;
    sched.block          = in.block;
    sched.div_acc        = in.div_acc;
    sched.div_rej        = in.div_rej;
    sched.fdiv_acc       = in.fdiv_acc;
    sched.fdiv_rej       = in.fdiv_rej;
    sched.slot_now       = in.slot_now;
    sched.cancel_mask    = in.cancel_mask;
    sched.clear_mask     = in.clear_mask;
    sched.ld_done        = in.ld_done;
    sched.ld_replay      = in.ld_replay;
    sched.throttle       = '0;
    kill.valid           = in.kill_valid;
    kill.seq             = in.kill_seq;
    ctl.fence            = in.fence;
    ctl.state            = '{default: TS_ACTIVE};
    ctl.init             = '0;
    ctl.weight           = '0;
    ctl.starve_bound     = '0;
    ctl.limit            = '0;
    ctl.reserve          = '0;
    ctl.replay_thresh    = '0;
  endtask

  function automatic void check_regs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      checks++;
      if (sched.iss_valid[p] !== model.iss_valid[p]) begin
        fail($sformatf("port %0d valid %0b, model %0b", p, sched.iss_valid[p], model.iss_valid[p]));
      end else if (model.iss_valid[p] && sched.iss_pkt[p] !== model.iss_pkt[p]) begin
        fail($sformatf(
             "port %0d packet t%0d s%0d cls %0d shadow %h, model t%0d s%0d cls %0d shadow %h",
             p,
             sched.iss_pkt[p].tid,
             sched.iss_pkt[p].seq,
             sched.iss_pkt[p].cls,
             sched.iss_pkt[p].shadow,
             model.iss_pkt[p].tid,
             model.iss_pkt[p].seq,
             model.iss_pkt[p].cls,
             model.iss_pkt[p].shadow
             ));
      end
      if (stat.port_busy[p] !== model.port_busy(p)) begin
        fail($sformatf("port %0d busy %0b, model %0b", p, stat.port_busy[p], model.port_busy(p)));
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (iq_ds.free_cnt[q] !== cnt_t'(model.free_cnt[q])) begin
        fail($sformatf(
             "queue %0d free count %0d, model %0d", q, iq_ds.free_cnt[q], model.free_cnt[q]));
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (iq_ds.occ[q][t] !== cnt_t'(model.occ[q][t])) begin
          fail($sformatf(
               "queue %0d thread %0d occupancy %0d, model %0d",
               q,
               t,
               iq_ds.occ[q][t],
               model.occ[q][t]
               ));
        end
      end
    end
    if (int'(iq_ds.ld_credit_ret) != model.ld_ret || int'(iq_ds.st_credit_ret) != model.st_ret) begin
      fail($sformatf(
           "credit returns ld %0d st %0d, model ld %0d st %0d",
           iq_ds.ld_credit_ret,
           iq_ds.st_credit_ret,
           model.ld_ret,
           model.st_ret
           ));
    end
  endfunction

  // answers owed to the picks of the last step
  function automatic void owe_answers();
    foreach (model.picks[i]) begin
      pick_t k;
      k = model.picks[i];
      if (is_load(k.cls)) begin
        longint at;
        at = k.cycle + 5;
        if (!owe_done.exists(at)) owe_done[at] = '0;
        if (!owe_replay.exists(at)) owe_replay[at] = '0;
        if (chance(replay_rate)) owe_replay[at][k.own] = 1'b1;
        else owe_done[at][k.own] = 1'b1;
      end else begin
        longint at;
        bit     reject;
        at = k.cycle + 3;
        if (!owe_div.exists(at)) owe_div[at] = '0;
        reject = chance(reject_rate);
        if (k.cls == OC_DIV) owe_div[at][reject?1 : 0] = 1'b1;
        else owe_div[at][reject?3 : 2] = 1'b1;
      end
    end
  endfunction

  function automatic void add_answers(ref in_t in);
    longint c;
    c = model.cycle;
    if (owe_done.exists(c)) begin
      in.ld_done |= owe_done[c];
      owe_done.delete(c);
    end
    if (owe_replay.exists(c)) begin
      in.ld_replay |= owe_replay[c];
      owe_replay.delete(c);
    end
    if (owe_div.exists(c)) begin
      in.div_acc  = owe_div[c][0];
      in.div_rej  = owe_div[c][1];
      in.fdiv_acc = owe_div[c][2];
      in.fdiv_rej = owe_div[c][3];
      owe_div.delete(c);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle engine
  // ---------------------------------------------------------------------------
  // Tests hand one cycle of inputs to this process, which drives them at the
  // falling edge, compares the returned entries, clocks and compares the
  // registered outputs. Keeping the work in one place keeps the build small.
  in_t  cycle_in;
  bit   cycle_rst;
  bit   cycle_req;
  event cycle_end;

  always begin : engine
    @(negedge clk);
    if (cycle_req) begin
      cycle_req = 1'b0;
      if (cycle_rst) begin
        in_t junk;
        junk          = '{default: '0};
        junk.ds_valid = '1;
        rst_n         = 1'b0;
        drive(junk);
        @(posedge clk);
        #1;
        model.reset();
        check_regs();
      end else begin
        rst_n = 1'b1;
        drive(cycle_in);
        #1;
        model.step(cycle_in);
        for (int s = 0; s < WIDTH; s++) begin
          if (cycle_in.ds_valid[s] && int'(iq_ds.idx[s]) != model.idx[s]) begin
            fail($sformatf("slot %0d entry %0d, model %0d", s, iq_ds.idx[s], model.idx[s]));
          end
        end
        owe_answers();
        @(posedge clk);
        #1;
        check_regs();
      end
      cycles_run++;
      ->cycle_end;
    end
  end

  task automatic cycle(in_t in);
    cycle_in  = in;
    cycle_rst = 1'b0;
    cycle_req = 1'b1;
    @(cycle_end);
  endtask

  task automatic start(string name);
    test_name = name;
    $display("test: %s", name);
    do_reset(2);
  endtask

  task automatic do_reset(int cycles);
    for (int i = 0; i < cycles; i++) begin
      cycle_rst = 1'b1;
      cycle_req = 1'b1;
      @(cycle_end);
    end
    fence_now = '0;
    owe_done.delete();
    owe_replay.delete();
    owe_div.delete();
    for (int t = 0; t < NUM_THREADS; t++) seq_next[t] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Building dispatch groups
  // ---------------------------------------------------------------------------
  // ops of one thread take consecutive sequence numbers, as in program order
  function automatic seq_t add_op(ref in_t in, input int slot, input int port, input int tid,
                                  input op_class_e cls);
    int q;
    q                      = PORT_QUEUE[port];
    in.ds_valid[slot]      = 1'b1;
    in.ds_queue[slot]      = queue_t'(q);
    in.ds_port[slot]       = port_t'(port);
    in.ds_tid[slot]        = tid_t'(tid);
    in.ds_seq[slot]        = seq_t'(seq_next[tid]);
    in.ds_rob[slot]        = rob_id_t'($urandom);
    in.ds_cls[slot]        = cls;
    in.ds_func[slot]       = func_t'($urandom);
    in.ds_dst[slot]        = '{valid: 1'b1, tag: '{fp: 1'b0, preg: preg_t'(40 + slot)}};
    in.ds_ckpt_valid[slot] = 1'b0;
    in.ds_ckpt[slot]       = '0;
    for (int i = 0; i < NSRC; i++) begin
      in.ds_src[slot][i]        = '0;
      in.ds_ready[slot][i]      = 1'b0;
      in.ds_shadow[slot][i]     = '0;
      in.ds_prod_valid[slot][i] = 1'b0;
      in.ds_prod_b[slot][i]     = 1'b0;
      in.ds_prod_idx[slot][i]   = '0;
    end
    seq_next[tid] = (seq_next[tid] + 1) % (1 << SEQ_W);
    return in.ds_seq[slot];
  endfunction

  function automatic void set_src(ref in_t in, input int slot, input int i, input int preg,
                                  input bit ready, input shadow_t shadow);
    in.ds_src[slot][i]    = '{valid: 1'b1, tag: '{fp: 1'b0, preg: preg_t'(preg)}};
    in.ds_ready[slot][i]  = ready;
    in.ds_shadow[slot][i] = shadow;
  endfunction

  function automatic void set_prod(ref in_t in, input int slot, input int i, input bit queue_b,
                                   input int entry);
    in.ds_prod_valid[slot][i] = 1'b1;
    in.ds_prod_b[slot][i]     = queue_b;
    in.ds_prod_idx[slot][i]   = iq_idx_t'(entry);
  endfunction

  function automatic void wake(ref in_t in, input int lane, input int preg, input shadow_t shadow);
    in.wk_valid[lane]  = 1'b1;
    in.wk_tag[lane]    = '{fp: 1'b0, preg: preg_t'(preg)};
    in.wk_shadow[lane] = shadow;
  endfunction

  // the packet that left a port in the cycle just run
  function automatic bit issued(int port, int tid, seq_t seq);
    return sched.iss_valid[port] && sched.iss_pkt[port].tid == tid_t'(tid) && sched.iss_pkt[port].seq == seq;
  endfunction

  function automatic void expect_issue(int port, int tid, seq_t seq, string what);
    checks++;
    if (!issued(port, tid, seq))
      fail($sformatf("%s: expected t%0d s%0d on port %0d", what, tid, seq, port));
  endfunction

  function automatic void expect_quiet(int port, string what);
    checks++;
    if (sched.iss_valid[port])
      fail($sformatf(
           "%s: port %0d issued t%0d s%0d",
           what,
           port,
           sched.iss_pkt[port].tid,
           sched.iss_pkt[port].seq
           ));
  endfunction

  function automatic void expect_free(int q, int n, string what);
    checks++;
    if (int'(iq_ds.free_cnt[q]) != n)
      fail($sformatf("%s: queue %0d free %0d, expected %0d", what, q, iq_ds.free_cnt[q], n));
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------
  localparam int PORT_A0 = Q_PORT0[Q_INT_A];
  localparam int PORT_B0 = Q_PORT0[Q_INT_B];
  localparam int PORT_B1 = Q_PORT0[Q_INT_B] + 1;
  localparam int PORT_MEM_ST = Q_PORT0[Q_MEM] + 2;

  // oldest ready first, across dispatch cycles
  task automatic test_age_order();
    in_t  in;
    seq_t s  [3];
    start("age order");
    for (int k = 0; k < 3; k++) begin
      in = idle();
      in.block[PORT_B0][OC_ALU] = 1'b1;
      s[k] = add_op(in, 0, PORT_B0, 0, OC_ALU);
      set_src(in, 0, 0, 1, k != 0, '0);
      cycle(in);
      expect_quiet(PORT_B0, "blocked port");
    end
    in = idle();
    cycle(in);
    expect_issue(PORT_B0, 0, s[1], "oldest ready");
    in = idle();
    wake(in, 0, 1, '0);
    cycle(in);
    expect_issue(PORT_B0, 0, s[2], "next oldest ready");
    in = idle();
    cycle(in);
    expect_issue(PORT_B0, 0, s[0], "woken oldest");
    in = idle();
    cycle(in);
    expect_quiet(PORT_B0, "drained");
    expect_free(Q_INT_B, Q_ENTRIES[Q_INT_B], "freed at pick");
  endtask

  // same-cycle writes ordered by rotating thread priority, then slot
  task automatic test_same_cycle_order();
    in_t    in;
    seq_t   s    [2][4];
    int     tid  [2][4];
    int     order[2][4];
    longint at;
    start("same-cycle order");

    // the same group twice, a cycle apart, so only the rotation differs
    for (int g = 0; g < 2; g++) begin
      in = idle();
      in.block[PORT_B0][OC_ALU] = 1'b1;
      at = model.cycle;
      for (int k = 0; k < 4; k++) begin
        tid[g][k] = (NUM_THREADS == 4) ? ((k * 3 + 2) % 4) : (k % 2);
        s[g][k] = add_op(in, k, PORT_B0, tid[g][k], OC_ALU);
        order[g][k] = k;
      end

      // expected order: thread rank in the write cycle, then slot
      for (int a = 0; a < 4; a++) begin
        for (int b = a + 1; b < 4; b++) begin
          int ka;
          int kb;
          int rank_a;
          int rank_b;
          ka = order[g][a];
          kb = order[g][b];
          rank_a = thread_rank(tid[g][ka], at);
          rank_b = thread_rank(tid[g][kb], at);
          if (rank_b < rank_a || (rank_b == rank_a && kb < ka)) begin
            order[g][a] = kb;
            order[g][b] = ka;
          end
        end
      end
      cycle(in);
    end

    in = idle();
    in.block[PORT_B0][OC_ALU] = 1'b1;
    cycle(in);
    for (int g = 0; g < 2; g++) begin
      for (int k = 0; k < 4; k++) begin
        in = idle();
        cycle(in);
        expect_issue(PORT_B0, tid[g][order[g][k]], s[g][order[g][k]], $sformatf(
                     "group %0d position %0d", g, k));
      end
    end
  endtask

  // one-cycle producers wake their consumers through the entry record
  task automatic test_producer_wakeup();
    in_t  in;
    seq_t p;
    seq_t c1;
    seq_t c2;
    seq_t m;
    start("producer wakeup");
    in = idle();
    in.block[PORT_A0][OC_ALU] = 1'b1;
    p = add_op(in, 0, PORT_A0, 1, OC_ALU);
    set_src(in, 0, 0, 3, 1'b1, '0);
    c1 = add_op(in, 1, PORT_B0, 1, OC_ALU);
    set_src(in, 1, 0, 40, 1'b0, '0);
    set_prod(in, 1, 0, 1'b0, 0);
    c2 = add_op(in, 2, PORT_B1, 1, OC_ALU);
    set_src(in, 2, 1, 41, 1'b0, '0);
    set_prod(in, 2, 1, 1'b1, 0);
    m = add_op(in, 3, Q_PORT0[Q_MEM], 1, OC_LOAD);
    set_src(in, 3, 0, 42, 1'b0, '0);
    set_prod(in, 3, 0, 1'b1, 1);
    cycle(in);
    in = idle();
    cycle(in);
    expect_issue(PORT_A0, 1, p, "producer");
    in = idle();
    cycle(in);
    expect_issue(PORT_B0, 1, c1, "first consumer back to back");
    in = idle();
    cycle(in);
    expect_issue(PORT_B1, 1, c2, "second consumer back to back");
    in = idle();
    cycle(in);
    expect_issue(Q_PORT0[Q_MEM], 1, m, "load consumer back to back");
  endtask

  // tag wakeup, speculative mask, cancel and re-arm, hit clear and free
  task automatic test_cancel_rearm();
    in_t     in;
    seq_t    c;
    seq_t    d;
    shadow_t b;
    start("cancel and re-arm");
    b  = shadow_t'(1) << 5;
    in = idle();
    c  = add_op(in, 0, PORT_B0, 2 % NUM_THREADS, OC_ALU);
    set_src(in, 0, 0, 7, 1'b0, '0);
    d = add_op(in, 1, PORT_B1, 2 % NUM_THREADS, OC_ALU);
    set_src(in, 1, 0, 8, 1'b0, '0);
    cycle(in);
    in = idle();
    wake(in, 3, 7, b);
    cycle(in);
    expect_quiet(PORT_B0, "not yet woken");
    in = idle();
    cycle(in);
    expect_issue(PORT_B0, 2 % NUM_THREADS, c, "woken by tag");
    checks++;
    if (sched.iss_pkt[PORT_B0].shadow != b) fail("packet lacks the source mask");
    in = idle();
    in.cancel_mask = b;
    cycle(in);
    in = idle();
    cycle(in);
    expect_quiet(PORT_B0, "cancelled source is not ready");
    expect_free(Q_INT_B, Q_ENTRIES[Q_INT_B] - 2, "re-armed entry kept");
    in = idle();
    wake(in, 0, 7, b);
    cycle(in);
    in = idle();
    cycle(in);
    expect_issue(PORT_B0, 2 % NUM_THREADS, c, "reissued once");
    in = idle();
    in.clear_mask = b;
    cycle(in);
    expect_quiet(PORT_B0, "no third issue");
    in = idle();
    cycle(in);
    expect_free(Q_INT_B, Q_ENTRIES[Q_INT_B] - 1, "freed by the hit");
    // a cancel in the cycle the entry would be picked
    in = idle();
    wake(in, 1, 8, b);
    cycle(in);
    in = idle();
    in.cancel_mask = b;
    cycle(in);
    expect_quiet(PORT_B1, "no pick in the cancel cycle");
    in = idle();
    cycle(in);
    expect_quiet(PORT_B1, "still cancelled");
    in = idle();
    wake(in, 1, 8, '0);
    cycle(in);
    in = idle();
    cycle(in);
    expect_issue(PORT_B1, 2 % NUM_THREADS, d, "issued after the new wakeup");
  endtask

  // kills free entries, beat cancels, and give back unsent credits
  task automatic test_kill();
    in_t     in;
    seq_t    s   [4];
    seq_t    st;
    shadow_t b;
    int      tid;
    start("kill");
    tid = NUM_THREADS - 1;
    b   = shadow_t'(1) << 2;
    in  = idle();
    void'(add_op(in, 0, Q_PORT0[Q_MEM], tid, OC_LOAD));
    set_src(in, 0, 0, 9, 1'b0, '0);
    for (int k = 0; k < 3; k++) begin
      s[k] = add_op(in, k + 1, Q_PORT0[Q_MEM] + 1, tid, OC_LOAD);
      set_src(in, k + 1, 0, 10 + k, k == 0, (k == 0) ? b : '0);
    end
    cycle(in);
    in = idle();
    in.cancel_mask = b;
    in.kill_valid[tid] = 1'b1;
    in.kill_seq[tid] = s[0];
    cycle(in);
    expect_quiet(Q_PORT0[Q_MEM] + 1, "killed and cancelled entry not picked");
    seq_next[tid] = int'(s[0]);
    in = idle();
    for (int k = 0; k < 3; k++) wake(in, k, 10 + k, '0);
    cycle(in);
    checks++;
    if (iq_ds.ld_credit_ret != 3)
      fail($sformatf("returned %0d load credits, expected 3", iq_ds.ld_credit_ret));
    in = idle();
    cycle(in);
    expect_quiet(Q_PORT0[Q_MEM] + 1, "killed entries never issue");
    expect_free(Q_MEM, Q_ENTRIES[Q_MEM] - 1, "survivor kept");

    // store address packet dropped by a kill
    in = idle();
    st = add_op(in, 0, PORT_MEM_ST, tid, EDGE_BUILD ? OC_STORE : OC_STA);
    set_src(in, 0, 0, 20, 1'b1, '0);
    if (EDGE_BUILD) set_src(in, 0, 1, 21, 1'b1, '0);
    cycle(in);
    in = idle();
    cycle(in);
    expect_issue(PORT_MEM_ST, tid, st, "store address");
    in = idle();
    in.kill_valid[tid] = 1'b1;
    in.kill_seq[tid] = st;
    seq_next[tid] = int'(st);
    cycle(in);
    in = idle();
    cycle(in);
    checks++;
    if (iq_ds.st_credit_ret != 1) fail("store credit of a dropped packet not returned");
  endtask

  // a fenced port's entries go to its sibling
  task automatic test_fence();
    in_t  in;
    seq_t s  [2];
    start("fence");
    in   = idle();
    s[0] = add_op(in, 0, PORT_B1, 0, OC_ALU);
    set_src(in, 0, 0, 1, 1'b1, '0);
    s[1] = add_op(in, 1, PORT_B1, 0, OC_ALU);
    set_src(in, 1, 0, 1, 1'b1, '0);
    in.block[PORT_B1][OC_ALU] = 1'b1;
    cycle(in);
    fence_now[PORT_B1] = 1'b1;
    in = idle();
    cycle(in);
    expect_issue(PORT_B0, 0, s[0], "taken over by the sibling");
    expect_quiet(PORT_B1, "fenced port stops");
    fence_now[PORT_B1] = 1'b0;
    in = idle();
    cycle(in);
    expect_issue(PORT_B1, 0, s[1], "own port after unfence");
  endtask

  // divides stay until the divider accepts them, and re-arm on a reject
  task automatic test_divide();
    in_t  in;
    seq_t d;
    seq_t f;
    int   free_before;
    start("divide");
    reject_rate = 0;
    in = idle();
    d = add_op(in, 0, P_DIV, 0, OC_DIV);
    set_src(in, 0, 0, 4, 1'b1, '0);
    f = add_op(in, 1, P_FDIV, 0, OC_FDIV);
    set_src(in, 1, 0, 5, 1'b1, '0);
    cycle(in);
    free_before = int'(iq_ds.free_cnt[Q_INT_A]);
    in = idle();
    cycle(in);
    expect_issue(P_DIV, 0, d, "divide");
    expect_issue(P_FDIV, 0, f, "FP divide");
    owe_div.delete();
    for (int k = 0; k < 2; k++) begin
      in = idle();
      cycle(in);
      expect_quiet(P_DIV, "divide kept, not reissued");
      checks++;
      if (!stat.port_busy[P_DIV]) fail("divide port not busy");
    end
    in = idle();
    in.div_rej = 1'b1;
    in.fdiv_acc = 1'b1;
    in.block[P_DIV][OC_DIV] = 1'b1;
    cycle(in);
    expect_free(Q_INT_A, free_before, "rejected divide kept");
    in = idle();
    in.block[P_DIV][OC_DIV] = 1'b1;
    cycle(in);
    expect_quiet(P_DIV, "blocked while the divider is busy");
    in = idle();
    cycle(in);
    expect_issue(P_DIV, 0, d, "rejected divide reissued");
    owe_div.delete();
    for (int k = 0; k < 2; k++) begin
      in = idle();
      cycle(in);
    end
    in = idle();
    in.div_acc = 1'b1;
    cycle(in);
    in = idle();
    cycle(in);
    expect_free(Q_INT_A, Q_ENTRIES[Q_INT_A], "accepted divide freed");
    expect_free(Q_FP, Q_ENTRIES[Q_FP], "accepted FP divide freed");
    reject_rate = 300;
  endtask

  // loads wait for their own response; a bank conflict reissues them
  task automatic test_load();
    in_t  in;
    seq_t l;
    int   own;
    start("load");
    replay_rate = 0;
    in = idle();
    l = add_op(in, 0, Q_PORT0[Q_MEM], 1, OC_LOAD);
    set_src(in, 0, 0, 6, 1'b1, '0);
    cycle(in);
    in  = idle();
    own = int'(in.slot_now);
    cycle(in);
    expect_issue(Q_PORT0[Q_MEM], 1, l, "load");
    owe_done.delete();
    for (int k = 0; k < 4; k++) begin
      in = idle();
      in.ld_done = SHADOW_W'(1) << ((own + 1) % SHADOW_SLOTS);
      cycle(in);
    end
    expect_free(Q_MEM, Q_ENTRIES[Q_MEM] - 1, "load kept until its own response");
    in = idle();
    in.ld_replay = SHADOW_W'(1) << own;
    cycle(in);
    in  = idle();
    own = int'(in.slot_now);
    cycle(in);
    expect_issue(Q_PORT0[Q_MEM], 1, l, "replayed load");
    owe_done.delete();

    // the bit's previous owner answers in the cycle after the pick
    in = idle();
    in.ld_done = SHADOW_W'(1) << own;
    cycle(in);
    for (int k = 0; k < 3; k++) begin
      in = idle();
      cycle(in);
    end
    expect_free(Q_MEM, Q_ENTRIES[Q_MEM] - 1, "load kept past the previous owner's response");
    in = idle();
    in.ld_done = SHADOW_W'(1) << own;
    cycle(in);
    in = idle();
    cycle(in);
    expect_free(Q_MEM, Q_ENTRIES[Q_MEM], "load freed by its response");
    replay_rate = 100;
  endtask

  // events that land in the write cycle of the consumer
  task automatic test_write_cycle();
    in_t     in;
    seq_t    c;
    seq_t    d;
    seq_t    p;
    seq_t    w;
    shadow_t b;
    start("write cycle");
    b  = shadow_t'(1) << 6;
    in = idle();
    c  = add_op(in, 0, PORT_B0, 0, OC_ALU);
    set_src(in, 0, 0, 30, 1'b1, b);
    d = add_op(in, 1, PORT_B1, 0, OC_ALU);
    set_src(in, 1, 0, 31, 1'b1, shadow_t'(1) << 1);
    in.cancel_mask = b;
    in.clear_mask  = shadow_t'(1) << 1;
    cycle(in);
    in = idle();
    cycle(in);
    expect_quiet(PORT_B0, "source cancelled in its write cycle");
    expect_issue(PORT_B1, 0, d, "source cleared in its write cycle");
    checks++;
    if (sched.iss_pkt[PORT_B1].shadow != '0) fail("cleared bit kept on a new entry");
    in = idle();
    cycle(in);
    expect_free(Q_INT_B, Q_ENTRIES[Q_INT_B] - 1, "cleared op freed at pick");
    in = idle();
    wake(in, 0, 30, '0);
    cycle(in);
    in = idle();
    cycle(in);
    expect_issue(PORT_B0, 0, c, "cancelled source woken later");
    // a consumer written in its producer's grant cycle waits for the tag
    in = idle();
    p  = add_op(in, 0, PORT_A0, 0, OC_ALU);
    set_src(in, 0, 0, 32, 1'b1, '0);
    cycle(in);
    in = idle();
    w  = add_op(in, 0, PORT_B0, 0, OC_ALU);
    set_src(in, 0, 0, 40, 1'b0, '0);
    set_prod(in, 0, 0, 1'b0, 0);
    cycle(in);
    expect_issue(PORT_A0, 0, p, "producer picked in the write cycle");
    in = idle();
    wake(in, 0, 40, '0);
    cycle(in);
    expect_quiet(PORT_B0, "grant of the write cycle does not wake");
    in = idle();
    cycle(in);
    expect_issue(PORT_B0, 0, w, "woken by the tag a cycle later");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function automatic int pick_port_for(int q);
    int tries;
    tries = 0;
    while (tries < 8) begin
      int p;
      p = Q_PORT0[q] + int'($urandom % Q_PORTS[q]);
      if (!fence_now[p]) return p;
      tries++;
    end
    return -1;
  endfunction

  function automatic op_class_e pick_class(int p);
    op_class_e list[$];
    for (int c = 0; c < NUM_CLASSES; c++) if (PORT_CLASSES[p][c]) list.push_back(op_class_e'(c));
    if (PORT_CLASSES[p][OC_STA] && PORT_CLASSES[p][OC_STD]) begin
      list.delete();
      list.push_back(OC_STORE);
    end
    return list[$urandom%list.size()];
  endfunction

  function automatic shadow_t random_mask();
    shadow_t m;
    m = shadow_t'(1) << ($urandom % SHADOW_W);
    if (chance(300)) m |= shadow_t'(1) << ($urandom % SHADOW_W);
    return m;
  endfunction

  // a waiting source's tag, so that random wakeups make progress
  function automatic bit waiting_tag(output ptag_t tag);
    for (int tries = 0; tries < 6; tries++) begin
      int q;
      int e;
      int i;
      q = $urandom % NUM_QUEUES;
      e = $urandom % Q_ENTRIES[q];
      i = $urandom % Q_SRCS[q];
      if (model.ent[q][e].valid && model.ent[q][e].src[i].tag.valid && !model.ent[q][e].src[i].ready) begin
        tag = model.ent[q][e].src[i].tag.tag;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic in_t random_in();
    in_t in;
    int  per_queue  [NUM_QUEUES];
    int  killed_tid;
    in = idle();

    // kill
    killed_tid = -1;
    if (chance(kill_rate)) begin
      int t;
      int back;
      t    = $urandom % NUM_THREADS;
      back = 1 + ($urandom % 24);
      in.kill_valid[t] = 1'b1;
      in.kill_seq[t]   = seq_t'((seq_next[t] - back + (1 << SEQ_W)) % (1 << SEQ_W));
      killed_tid = t;
    end

    // dispatch group
    for (int q = 0; q < NUM_QUEUES; q++) per_queue[q] = 0;
    for (int s = 0; s < WIDTH; s++) begin
      int q;
      int p;
      int t;
      q = $urandom % NUM_QUEUES;
      if (!chance(
              ds_rate
          ) || per_queue[q] >= MAX_LANES || per_queue[q] >= model.free_entries(
              q
          )) begin
        in.ds_queue[s] = queue_t'($urandom % NUM_QUEUES);
        in.ds_port[s]  = port_t'($urandom);
        in.ds_tid[s]   = tid_t'($urandom);
        in.ds_seq[s]   = seq_t'($urandom);
        continue;
      end
      p = pick_port_for(q);
      if (p < 0) continue;
      t = $urandom % NUM_THREADS;
      if (t == killed_tid && !chance(keep_killed_rate)) continue;
      per_queue[q]++;
      void'(add_op(in, s, p, t, pick_class(p)));
      in.ds_ckpt_valid[s] = chance(200);
      in.ds_ckpt[s] = ckpt_id_t'($urandom);
      in.ds_dst[s] = '{
          valid: chance(800),
          tag: '{fp: $urandom % 2, preg: preg_t'($urandom % TAG_POOL)}
      };
      for (int i = 0; i < Q_SRCS[q]; i++) begin
        if (!chance(850)) continue;
        set_src(in, s, i, $urandom % TAG_POOL, chance(ready_rate), '0);
        in.ds_src[s][i].tag.fp = $urandom % 2;
        if (in.ds_ready[s][i] && chance(spec_rate)) in.ds_shadow[s][i] = random_mask();
        if (!in.ds_ready[s][i] && chance(500)) begin
          int pq;
          int e;
          pq = chance(500) ? Q_INT_B : Q_INT_A;
          e  = $urandom % Q_ENTRIES[pq];
          if (model.ent[pq][e].valid && !model.ent[pq][e].issued)
            set_prod(in, s, i, pq == Q_INT_B, e);
        end
      end
    end

    if (killed_tid >= 0) seq_next[killed_tid] = int'(in.kill_seq[killed_tid]);

    // tag wakeups, with the ALU results of the last cycle re-broadcast
    for (int w = 0; w < NWK; w++) begin
      ptag_t tag;
      if (!chance(wk_rate)) continue;
      if (chance(700) && waiting_tag(tag)) in.wk_tag[w] = tag;
      else in.wk_tag[w] = '{fp: $urandom % 2, preg: preg_t'($urandom % TAG_POOL)};
      in.wk_valid[w]  = 1'b1;
      in.wk_shadow[w] = chance(spec_rate / 2) ? random_mask() : '0;
    end
    for (int p = Q_PORT0[Q_INT_A]; p < Q_PORT0[Q_INT_B] + Q_PORTS[Q_INT_B]; p++) begin
      int lane;
      lane = NWK - 1 - (p - Q_PORT0[Q_INT_A]);
      if (model.iss_valid[p] && model.iss_pkt[p].dst.valid && chance(800)) begin
        in.wk_valid[lane]  = 1'b1;
        in.wk_tag[lane]    = model.iss_pkt[p].dst.tag;
        in.wk_shadow[lane] = model.iss_pkt[p].shadow;
      end
    end

    // hit clears and cancels
    for (int b = 0; b < SHADOW_W; b++) begin
      if (chance(cancel_rate)) in.cancel_mask[b] = 1'b1;
      else if (chance(clear_rate)) in.clear_mask[b] = 1'b1;
    end

    // ports and classes held by the busy table
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) in.block[p][c] = chance(block_rate);
    end

    add_answers(in);
    return in;
  endfunction

  // fences only ports whose sibling runs every class of theirs
  function automatic void random_fence();
    int p;
    int sib;
    p   = $urandom % NUM_PORTS;
    sib = PORT_SIBLING[p];
    if (sib < 0) return;
    if ((PORT_CLASSES[p] & ~PORT_CLASSES[sib]) != '0) return;
    if (fence_now[sib]) return;
    fence_now[p] = !fence_now[p];
  endfunction

  task automatic test_random(string name, int seed, int cycles);
    void'($urandom(seed));
    start(name);
    for (int i = 0; i < cycles; i++) begin
      in_t in;
      if (chance(fence_rate)) random_fence();
      if (chance(reset_rate)) do_reset(1 + $urandom % 2);
      in = random_in();
      cycle(in);
    end
  endtask

  function automatic void set_knobs(int ds, int kill_pm, int ready, int spec, int cancel,
                                    int clear);
    ds_rate          = ds;
    kill_rate        = kill_pm;
    keep_killed_rate = 300;
    ready_rate       = ready;
    spec_rate        = spec;
    cancel_rate      = cancel;
    clear_rate       = clear;
    wk_rate          = 350;
    block_rate       = 30;
    fence_rate       = 10;
    replay_rate      = 100;
    reject_rate      = 300;
    reset_rate       = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string required[$];
    errors     = 0;
    checks     = 0;
    cycles_run = 0;
    fence_now  = '0;
    model      = new();
    rst_n      = 1'b0;
    set_knobs(500, 20, 500, 300, 20, 150);

    test_age_order();
    test_same_cycle_order();
    test_producer_wakeup();
    test_cancel_rearm();
    test_kill();
    test_fence();
    test_divide();
    test_load();
    test_write_cycle();

    set_knobs(600, 20, 500, 300, 20, 150);
    test_random("random mixed", 11, 2500);
    set_knobs(800, 60, 300, 600, 40, 100);
    test_random("random kills and cancels", 23, 2000);
    set_knobs(900, 5, 700, 200, 10, 300);
    test_random("random full queues", 37, 2000);
    set_knobs(600, 30, 500, 400, 30, 150);
    reset_rate = 3;
    test_random("random with resets", 41, 1500);

    required = '{
        "producer_wakeup",
        "tag_wakeup",
        "rearm_cancel",
        "rearm_divide",
        "rearm_load",
        "cancel_blocks_pick",
        "cancelled_grant",
        "producer_drop",
        "kill_entry",
        "kill_beats_cancel",
        "killed_grant",
        "credit_ld",
        "credit_st",
        "same_cycle_threads",
        "fence_takeover",
        "write_cycle_cancel",
        "write_cycle_clear",
        "write_in_grant_cycle",
        "free_at_pick",
        "free_kept"
    };
    foreach (required[i]) begin
      if (!model.cov.exists(required[i])) begin
        errors++;
        $display("ERROR: behaviour never reached: %s", required[i]);
      end
    end
    foreach (model.cov[name]) $display("covered %-22s %0d", name, model.cov[name]);

    if (errors != 0) begin
      $display("FAIL: sf_iq, %0d errors in %0d checks over %0d cycles", errors, checks, cycles_run);
      $fatal(1, "sf_iq unit test failed");
    end
    $display("PASS: sf_iq, %0d checks over %0d cycles", checks, cycles_run);
    $finish;
  end

endmodule
