// =============================================================================
// tb_iq.sv : issue-queue unit testbench against the reference model
// =============================================================================

module tb_iq;
  import sf_build_pkg::*;
  import sf_pkg::*;
  import sf_iq_model_pkg::*;
  import sf_iq_stim_pkg::*;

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
  iq_model model;
  iq_stim  stim;
  int      errors;
  int      checks;
  int      cycles_run;
  string   test_name;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR [%s] cycle %0d: %s", test_name, model.cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Driving and checking
  // ---------------------------------------------------------------------------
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

    iq_ds.std_valid          = HAS_STD ? in.ds_std_valid : '0;
    iq_ds.std_src            = HAS_STD ? in.ds_std_src : '0;
    iq_ds.std_src_ready      = HAS_STD ? in.ds_std_ready : '0;
    iq_ds.std_src_shadow     = HAS_STD ? in.ds_std_shadow : '0;
    iq_ds.std_src_prod_valid = HAS_STD ? in.ds_std_prod_valid : '0;
    iq_ds.std_src_prod_b     = HAS_STD ? in.ds_std_prod_b : '0;
    iq_ds.std_src_prod_idx   = HAS_STD ? in.ds_std_prod_idx : '0;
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

  // ---------------------------------------------------------------------------
  // Cycle engine
  // ---------------------------------------------------------------------------
  // Tests hand one cycle of inputs to this process through the stimulus
  // object. It drives them at the falling edge, compares the returned
  // entries at the rising edge, before the flops take the edge, and compares
  // the registered outputs just after it. Every extra time step costs a full
  // evaluation of the unit.
  always begin : engine
    @(negedge clk);
    if (stim != null && stim.cycle_req) begin
      stim.cycle_req = 1'b0;
      if (stim.cycle_rst) begin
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
        drive(stim.cycle_in);
        @(posedge clk);
        model.step(stim.cycle_in);
        for (int s = 0; s < WIDTH; s++) begin
          if (stim.cycle_in.ds_valid[s] && int'(iq_ds.idx[s]) != model.idx[s]) begin
            fail($sformatf("slot %0d entry %0d, model %0d", s, iq_ds.idx[s], model.idx[s]));
          end
        end
        stim.owe_answers();
        #1;
        check_regs();
      end
      cycles_run++;
      ->stim.cycle_end;
    end
  end

  task automatic start(string name);
    test_name = name;
    $display("test: %s", name);
    stim.reset_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Building dispatch groups
  // ---------------------------------------------------------------------------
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
      in = stim.idle();
      in.block[PORT_B0][OC_ALU] = 1'b1;
      s[k] = stim.add_op(in, 0, PORT_B0, 0, OC_ALU);
      stim.set_src(in, 0, 0, 1, k != 0, '0);
      stim.cycle(in);
      expect_quiet(PORT_B0, "blocked port");
    end
    // the sibling is blocked, so it takes no spare pick
    in = stim.idle();
    in.block[PORT_B1][OC_ALU] = 1'b1;
    stim.cycle(in);
    expect_issue(PORT_B0, 0, s[1], "oldest ready");
    in = stim.idle();
    in.block[PORT_B1][OC_ALU] = 1'b1;
    stim.wake(in, 0, 1, '0);
    stim.cycle(in);
    expect_issue(PORT_B0, 0, s[2], "next oldest ready");
    in = stim.idle();
    in.block[PORT_B1][OC_ALU] = 1'b1;
    stim.cycle(in);
    expect_issue(PORT_B0, 0, s[0], "woken oldest");
    in = stim.idle();
    stim.cycle(in);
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
      in = stim.idle();
      in.block[PORT_B0][OC_ALU] = 1'b1;
      at = model.cycle;
      for (int k = 0; k < 4; k++) begin
        tid[g][k] = (NUM_THREADS == 4) ? ((k * 3 + 2) % 4) : (k % 2);
        s[g][k] = stim.add_op(in, k, PORT_B0, tid[g][k], OC_ALU);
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
      stim.cycle(in);
    end

    in = stim.idle();
    in.block[PORT_B0][OC_ALU] = 1'b1;
    stim.cycle(in);
    for (int g = 0; g < 2; g++) begin
      for (int k = 0; k < 4; k++) begin
        in = stim.idle();
        in.block[PORT_B1][OC_ALU] = 1'b1;
        stim.cycle(in);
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
    in = stim.idle();
    in.block[PORT_A0][OC_ALU] = 1'b1;
    p = stim.add_op(in, 0, PORT_A0, 1, OC_ALU);
    stim.set_src(in, 0, 0, 3, 1'b1, '0);
    c1 = stim.add_op(in, 1, PORT_B0, 1, OC_ALU);
    stim.set_src(in, 1, 0, 40, 1'b0, '0);
    stim.set_prod(in, 1, 0, 1'b0, 0);
    c2 = stim.add_op(in, 2, PORT_B1, 1, OC_ALU);
    stim.set_src(in, 2, 1, 41, 1'b0, '0);
    stim.set_prod(in, 2, 1, 1'b1, 0);
    m = stim.add_op(in, 3, Q_PORT0[Q_MEM], 1, OC_LOAD);
    stim.set_src(in, 3, 0, 42, 1'b0, '0);
    stim.set_prod(in, 3, 0, 1'b1, 1);
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_A0, 1, p, "producer");
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B0, 1, c1, "first consumer back to back");
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B1, 1, c2, "second consumer back to back");
    in = stim.idle();
    stim.cycle(in);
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
    in = stim.idle();
    c  = stim.add_op(in, 0, PORT_B0, 2 % NUM_THREADS, OC_ALU);
    stim.set_src(in, 0, 0, 7, 1'b0, '0);
    d = stim.add_op(in, 1, PORT_B1, 2 % NUM_THREADS, OC_ALU);
    stim.set_src(in, 1, 0, 8, 1'b0, '0);
    stim.cycle(in);
    in = stim.idle();
    stim.wake(in, 3, 7, b);
    stim.cycle(in);
    expect_quiet(PORT_B0, "not yet woken");
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B0, 2 % NUM_THREADS, c, "woken by tag");
    checks++;
    if (sched.iss_pkt[PORT_B0].shadow != b) fail("packet lacks the source mask");
    in = stim.idle();
    in.cancel_mask = b;
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    expect_quiet(PORT_B0, "cancelled source is not ready");
    expect_free(Q_INT_B, Q_ENTRIES[Q_INT_B] - 2, "re-armed entry kept");
    in = stim.idle();
    stim.wake(in, 0, 7, b);
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B0, 2 % NUM_THREADS, c, "reissued once");
    in = stim.idle();
    in.clear_mask = b;
    stim.cycle(in);
    expect_quiet(PORT_B0, "no third issue");
    in = stim.idle();
    stim.cycle(in);
    expect_free(Q_INT_B, Q_ENTRIES[Q_INT_B] - 1, "freed by the hit");
    // a cancel in the cycle the entry would be picked
    in = stim.idle();
    stim.wake(in, 1, 8, b);
    stim.cycle(in);
    in = stim.idle();
    in.cancel_mask = b;
    stim.cycle(in);
    expect_quiet(PORT_B1, "no pick in the cancel cycle");
    in = stim.idle();
    stim.cycle(in);
    expect_quiet(PORT_B1, "still cancelled");
    in = stim.idle();
    stim.wake(in, 1, 8, '0);
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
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
    in  = stim.idle();
    void'(stim.add_op(in, 0, Q_PORT0[Q_MEM], tid, OC_LOAD));
    stim.set_src(in, 0, 0, 9, 1'b0, '0);
    for (int k = 0; k < 3; k++) begin
      s[k] = stim.add_op(in, k + 1, Q_PORT0[Q_MEM] + 1, tid, OC_LOAD);
      stim.set_src(in, k + 1, 0, 10 + k, k == 0, (k == 0) ? b : '0);
    end
    stim.cycle(in);
    in = stim.idle();
    in.cancel_mask = b;
    in.kill_valid[tid] = 1'b1;
    in.kill_seq[tid] = s[0];
    stim.cycle(in);
    expect_quiet(Q_PORT0[Q_MEM] + 1, "killed and cancelled entry not picked");
    stim.seq_next[tid] = int'(s[0]);
    in = stim.idle();
    for (int k = 0; k < 3; k++) stim.wake(in, k, 10 + k, '0);
    stim.cycle(in);
    checks++;
    if (iq_ds.ld_credit_ret != 3)
      fail($sformatf("returned %0d load credits, expected 3", iq_ds.ld_credit_ret));
    in = stim.idle();
    stim.cycle(in);
    expect_quiet(Q_PORT0[Q_MEM] + 1, "killed entries never issue");
    expect_free(Q_MEM, Q_ENTRIES[Q_MEM] - 1, "survivor kept");

    // store address packet dropped by a kill
    in = stim.idle();
    st = stim.add_op(in, 0, PORT_MEM_ST, tid, EDGE_BUILD ? OC_STORE : OC_STA);
    stim.set_src(in, 0, 0, 20, 1'b1, '0);
    if (EDGE_BUILD) stim.set_src(in, 0, 1, 21, 1'b1, '0);
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_MEM_ST, tid, st, "store address");
    in = stim.idle();
    in.kill_valid[tid] = 1'b1;
    in.kill_seq[tid] = st;
    stim.seq_next[tid] = int'(st);
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    checks++;
    if (iq_ds.st_credit_ret != 1) fail("store credit of a dropped packet not returned");
  endtask

  // a port with nothing of its own takes the youngest of its sibling's ops
  task automatic test_spare();
    in_t  in;
    seq_t s  [3];
    seq_t m  [2];
    start("spare pick");
    in = stim.idle();
    in.block[PORT_B0][OC_ALU] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      s[k] = stim.add_op(in, k, PORT_B0, 1, OC_ALU);
      stim.set_src(in, k, 0, 2, 1'b1, '0);
    end
    stim.cycle(in);
    expect_quiet(PORT_B1, "no sibling request to pass");
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B0, 1, s[0], "owner takes the oldest");
    expect_issue(PORT_B1, 1, s[2], "sibling takes the youngest");
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B0, 1, s[1], "owner takes the last");
    expect_quiet(PORT_B1, "a lone op stays with its owner");
    in = stim.idle();
    stim.cycle(in);
    expect_free(Q_INT_B, Q_ENTRIES[Q_INT_B], "spare picks freed");

    // a class the sibling cannot run stays with its owner
    in = stim.idle();
    in.block[P_MUL][OC_MUL] = 1'b1;
    for (int k = 0; k < 2; k++) begin
      m[k] = stim.add_op(in, k, P_MUL, 1, OC_MUL);
      stim.set_src(in, k, 0, 2, 1'b1, '0);
    end
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    expect_issue(P_MUL, 1, m[0], "multiply on its port");
    expect_quiet(PORT_A0 + 1, "no multiply on the sibling");
    in = stim.idle();
    stim.cycle(in);
    expect_issue(P_MUL, 1, m[1], "second multiply on its port");
  endtask

  // a fenced port's entries go to its sibling
  task automatic test_fence();
    in_t  in;
    seq_t s  [2];
    start("fence");
    in   = stim.idle();
    s[0] = stim.add_op(in, 0, PORT_B1, 0, OC_ALU);
    stim.set_src(in, 0, 0, 1, 1'b1, '0);
    s[1] = stim.add_op(in, 1, PORT_B1, 0, OC_ALU);
    stim.set_src(in, 1, 0, 1, 1'b1, '0);
    in.block[PORT_B1][OC_ALU] = 1'b1;
    stim.cycle(in);
    stim.fence_now[PORT_B1] = 1'b1;
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B0, 0, s[0], "taken over by the sibling");
    expect_quiet(PORT_B1, "fenced port stops");
    stim.fence_now[PORT_B1] = 1'b0;
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B1, 0, s[1], "own port after unfence");
  endtask

  // divides stay until the divider accepts them, and re-arm on a reject
  task automatic test_divide();
    in_t  in;
    seq_t d;
    seq_t f;
    int   free_before;
    start("divide");
    stim.reject_rate = 0;
    in = stim.idle();
    d = stim.add_op(in, 0, P_DIV, 0, OC_DIV);
    stim.set_src(in, 0, 0, 4, 1'b1, '0);
    f = stim.add_op(in, 1, P_FDIV, 0, OC_FDIV);
    stim.set_src(in, 1, 0, 5, 1'b1, '0);
    stim.cycle(in);
    free_before = int'(iq_ds.free_cnt[Q_INT_A]);
    in = stim.idle();
    stim.cycle(in);
    expect_issue(P_DIV, 0, d, "divide");
    expect_issue(P_FDIV, 0, f, "FP divide");
    stim.owe_div.delete();
    for (int k = 0; k < 2; k++) begin
      in = stim.idle();
      stim.cycle(in);
      expect_quiet(P_DIV, "divide kept, not reissued");
      checks++;
      if (!stat.port_busy[P_DIV]) fail("divide port not busy");
    end
    in = stim.idle();
    in.div_rej = 1'b1;
    in.fdiv_acc = 1'b1;
    in.block[P_DIV][OC_DIV] = 1'b1;
    stim.cycle(in);
    expect_free(Q_INT_A, free_before, "rejected divide kept");
    in = stim.idle();
    in.block[P_DIV][OC_DIV] = 1'b1;
    stim.cycle(in);
    expect_quiet(P_DIV, "blocked while the divider is busy");
    in = stim.idle();
    stim.cycle(in);
    expect_issue(P_DIV, 0, d, "rejected divide reissued");
    stim.owe_div.delete();
    for (int k = 0; k < 2; k++) begin
      in = stim.idle();
      stim.cycle(in);
    end
    in = stim.idle();
    in.div_acc = 1'b1;
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    expect_free(Q_INT_A, Q_ENTRIES[Q_INT_A], "accepted divide freed");
    expect_free(Q_FP, Q_ENTRIES[Q_FP], "accepted FP divide freed");
    stim.reject_rate = 300;
  endtask

  // loads wait for their own response; a bank conflict reissues them
  task automatic test_load();
    in_t  in;
    seq_t l;
    int   own;
    start("load");
    stim.replay_rate = 0;
    in = stim.idle();
    l = stim.add_op(in, 0, Q_PORT0[Q_MEM], 1, OC_LOAD);
    stim.set_src(in, 0, 0, 6, 1'b1, '0);
    stim.cycle(in);
    in  = stim.idle();
    own = int'(in.slot_now);
    stim.cycle(in);
    expect_issue(Q_PORT0[Q_MEM], 1, l, "load");
    stim.owe_done.delete();
    for (int k = 0; k < 4; k++) begin
      in = stim.idle();
      in.ld_done = SHADOW_W'(1) << ((own + 1) % SHADOW_SLOTS);
      stim.cycle(in);
    end
    expect_free(Q_MEM, Q_ENTRIES[Q_MEM] - 1, "load kept until its own response");
    in = stim.idle();
    in.ld_replay = SHADOW_W'(1) << own;
    stim.cycle(in);
    in  = stim.idle();
    own = int'(in.slot_now);
    stim.cycle(in);
    expect_issue(Q_PORT0[Q_MEM], 1, l, "replayed load");
    stim.owe_done.delete();

    // the bit's previous owner answers in the cycle after the pick
    in = stim.idle();
    in.ld_done = SHADOW_W'(1) << own;
    stim.cycle(in);
    for (int k = 0; k < 3; k++) begin
      in = stim.idle();
      stim.cycle(in);
    end
    expect_free(Q_MEM, Q_ENTRIES[Q_MEM] - 1, "load kept past the previous owner's response");
    in = stim.idle();
    in.ld_done = SHADOW_W'(1) << own;
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    expect_free(Q_MEM, Q_ENTRIES[Q_MEM], "load freed by its response");
    stim.replay_rate = 100;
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
    in = stim.idle();
    c  = stim.add_op(in, 0, PORT_B0, 0, OC_ALU);
    stim.set_src(in, 0, 0, 30, 1'b1, b);
    d = stim.add_op(in, 1, PORT_B1, 0, OC_ALU);
    stim.set_src(in, 1, 0, 31, 1'b1, shadow_t'(1) << 1);
    in.cancel_mask = b;
    in.clear_mask  = shadow_t'(1) << 1;
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    expect_quiet(PORT_B0, "source cancelled in its write cycle");
    expect_issue(PORT_B1, 0, d, "source cleared in its write cycle");
    checks++;
    if (sched.iss_pkt[PORT_B1].shadow != '0) fail("cleared bit kept on a new entry");
    in = stim.idle();
    stim.cycle(in);
    expect_free(Q_INT_B, Q_ENTRIES[Q_INT_B] - 1, "cleared op freed at pick");
    in = stim.idle();
    stim.wake(in, 0, 30, '0);
    stim.cycle(in);
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B0, 0, c, "cancelled source woken later");
    // a consumer written in its producer's grant cycle waits for the tag
    in = stim.idle();
    p  = stim.add_op(in, 0, PORT_A0, 0, OC_ALU);
    stim.set_src(in, 0, 0, 32, 1'b1, '0);
    stim.cycle(in);
    in = stim.idle();
    w  = stim.add_op(in, 0, PORT_B0, 0, OC_ALU);
    stim.set_src(in, 0, 0, 40, 1'b0, '0);
    stim.set_prod(in, 0, 0, 1'b0, 0);
    stim.cycle(in);
    expect_issue(PORT_A0, 0, p, "producer picked in the write cycle");
    in = stim.idle();
    stim.wake(in, 0, 40, '0);
    stim.cycle(in);
    expect_quiet(PORT_B0, "grant of the write cycle does not wake");
    in = stim.idle();
    stim.cycle(in);
    expect_issue(PORT_B0, 0, w, "woken by the tag a cycle later");
  endtask

  task automatic test_random(string name, int seed, int cycles);
    void'($urandom(seed));
    start(name);
    stim.run_random(cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string required[$];
    errors     = 0;
    checks     = 0;
    cycles_run = 0;
    model      = new();
    stim       = new(model);
    rst_n      = 1'b0;
    stim.set_knobs(500, 20, 500, 300, 20, 150);

    test_age_order();
    test_same_cycle_order();
    test_producer_wakeup();
    test_cancel_rearm();
    test_kill();
    test_spare();
    test_fence();
    test_divide();
    test_load();
    test_write_cycle();

    stim.set_knobs(600, 20, 500, 300, 20, 150);
    test_random("random mixed", 11, 1400);
    stim.set_knobs(800, 60, 300, 600, 40, 100);
    test_random("random kills and cancels", 23, 1100);
    stim.set_knobs(900, 5, 700, 200, 10, 300);
    test_random("random full queues", 37, 1100);
    stim.set_knobs(600, 30, 500, 400, 30, 150);
    stim.reset_rate = 3;
    test_random("random with resets", 41, 900);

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
        "spare_pick",
        "spare_held",
        "write_cycle_cancel",
        "write_cycle_clear",
        "write_in_grant_cycle",
        "free_at_pick",
        "free_kept"
    };
    if (HAS_STD) begin
      required.push_back("data_lane_paired");
      required.push_back("data_lane_alone");
    end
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
