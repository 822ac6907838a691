// =============================================================================
// tb_sched.sv : busy table and replay unit testbench
// =============================================================================

module tb_sched;
  import sf_build_pkg::*;
  import sf_pkg::*;
  import sched_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the units
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sf_sched_if sched ();
  sf_busy_ds_if busy_ds ();
  sf_kill_if kill ();
  sf_ctl_if ctl ();
  sf_stat_if stat ();

  // only its lane valid bits are driven, for the busy checker
  sf_rn_if rn_grp ();

  stim_t   cur;
  shadow_t skill_mask;

  assign sched.iss_valid        = cur.iss_valid;
  assign sched.iss_pkt          = cur.iss_pkt;
  assign kill.valid             = cur.kill_valid;
  assign kill.seq               = cur.kill_seq;
  assign busy_ds.src_tag        = cur.src_tag;
  assign rn_grp.valid           = cur.ds_valid;
  assign busy_ds.dst_valid      = cur.dst_valid;
  assign busy_ds.dst_tag        = cur.dst_tag;
  assign busy_ds.dst_prod_valid = cur.dst_prod_valid;
  assign busy_ds.dst_prod_b     = cur.dst_prod_b;
  assign busy_ds.dst_prod_idx   = cur.dst_prod_idx;
  assign ctl.replay_thresh      = cur.thresh;
  assign ctl.state              = '0;
  assign ctl.init               = '0;
  assign ctl.weight             = '0;
  assign ctl.starve_bound       = '0;
  assign ctl.limit              = '0;
  assign ctl.reserve            = '0;
  assign ctl.fence              = '0;

  sf_busy u_busy (
      .clk         (clk),
      .rst_n       (rst_n),
      .busy_ds     (busy_ds.busy),
      .sched       (sched.busy),
      .kill        (kill.dst),
      .refill_valid(cur.refill_valid),
      .refill_tid  ('0),
      .refill_tag  (cur.refill_tag),
      .div_acc     (cur.dv_acc[0]),
      .div_acc_lat (cur.dv_lat[0]),
      .div_rej     (cur.dv_rej[0]),
      .fdiv_acc    (cur.dv_acc[1]),
      .fdiv_acc_lat(cur.dv_lat[1]),
      .fdiv_rej    (cur.dv_rej[1])
  );

  sf_replay u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .sched        (sched.replay),
      .kill         (kill.dst),
      .ctl          (ctl.unit),
      .stat         (stat.replay),
      .ld_resp_valid(cur.resp_valid),
      .ld_resp_kind (cur.resp_kind),
      .skill_mask   (skill_mask)
  );

  // ---------------------------------------------------------------------------
  // Observed outputs, kept per cycle
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_WK-1:0]                     wk_valid;
    ptag_t [NUM_WK-1:0]                    wk_tag;
    shadow_t [NUM_WK-1:0]                  wk_shadow;
    shadow_t                               cancel;
    shadow_t                               clear;
    shadow_t                               done;
    shadow_t                               replay;
    logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] block;
    logic [1:0]                            iq_acc;
    logic [1:0]                            iq_rej;
    logic [NUM_THREADS-1:0]                throttle;
    logic [NUM_THREADS-1:0][REPLAY_W-1:0]  replayed;
    logic [WIDTH-1:0][NSRC-1:0]            src_ready;
    shadow_t [WIDTH-1:0][NSRC-1:0]         src_shadow;
    logic [WIDTH-1:0][NSRC-1:0]            src_prod_valid;
    logic [WIDTH-1:0][NSRC-1:0]            src_prod_b;
    iq_idx_t [WIDTH-1:0][NSRC-1:0]         src_prod_idx;
  } obs_t;

  sched_ref       model;
  sched_out       exp;
  wake_log        wlog;
  obs_t           hist        [longint];
  longint         cyc;
  int             errors;
  int             checks;
  string          test_name;
  bit             random_mode;
  int             reset_cycles;
  stim_t          nxt;
  logic     [7:0] thresh;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR [%s] cycle %0d: %s", test_name, cyc, msg);
  endfunction

  function automatic void expect_that(bit cond, string msg);
    checks++;
    if (!cond) fail(msg);
  endfunction

  function automatic stim_t idle();
    stim_t s;
    s        = '0;
    s.thresh = thresh;
    for (int k = 0; k < NUM_LD_PORTS; k++) s.resp_kind[k] = LR_HIT;
    return s;
  endfunction

  function automatic obs_t observe();
    obs_t o;
    o.wk_valid       = sched.wk_valid;
    o.wk_tag         = sched.wk_tag;
    o.wk_shadow      = sched.wk_shadow;
    o.cancel         = sched.cancel_mask;
    o.clear          = sched.clear_mask;
    o.done           = sched.ld_done;
    o.replay         = sched.ld_replay;
    o.block          = sched.block;
    o.iq_acc         = {sched.fdiv_acc, sched.div_acc};
    o.iq_rej         = {sched.fdiv_rej, sched.div_rej};
    o.throttle       = sched.throttle;
    o.replayed       = stat.replayed;
    o.src_ready      = busy_ds.src_ready;
    o.src_shadow     = busy_ds.src_shadow;
    o.src_prod_valid = busy_ds.src_prod_valid;
    o.src_prod_b     = busy_ds.src_prod_b;
    o.src_prod_idx   = busy_ds.src_prod_idx;
    return o;
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison with the reference model
  // ---------------------------------------------------------------------------
  function automatic void compare(obs_t o);
    shadow_t got[ptag_t];

    for (int l = 0; l < NUM_WK; l++) begin
      if (!o.wk_valid[l]) continue;
      if (got.exists(o.wk_tag[l]) && o.wk_tag[l].preg != '0)
        fail($sformatf("two lanes wake tag %0d/%0d", o.wk_tag[l].fp, o.wk_tag[l].preg));
      got[o.wk_tag[l]] = o.wk_shadow[l];
    end
    foreach (exp.wake[t]) begin
      checks++;
      if (!got.exists(t)) fail($sformatf("missing wakeup of tag %0d/%0d", t.fp, t.preg));
      else if (got[t] !== exp.wake[t])
        fail($sformatf(
             "wakeup of tag %0d/%0d shadow %b, expected %b", t.fp, t.preg, got[t], exp.wake[t]));
    end
    foreach (got[t]) begin
      if (!exp.wake.exists(t)) fail($sformatf("unexpected wakeup of tag %0d/%0d", t.fp, t.preg));
    end

    checks++;
    if (o.cancel !== exp.cancel)
      fail($sformatf("cancel_mask %b, expected %b", o.cancel, exp.cancel));
    if (o.clear !== exp.clear) fail($sformatf("clear_mask %b, expected %b", o.clear, exp.clear));
    if (o.done !== exp.done) fail($sformatf("ld_done %b, expected %b", o.done, exp.done));
    if (o.replay !== exp.replay) fail($sformatf("ld_replay %b, expected %b", o.replay, exp.replay));
    if (skill_mask !== exp.cancel)
      fail($sformatf("skill_mask %b, expected %b", skill_mask, exp.cancel));
    if (sched.slot_now !== exp.slot)
      fail($sformatf("slot_now %0d, expected %0d", sched.slot_now, exp.slot));
    if (o.throttle !== exp.throttle)
      fail($sformatf("throttle %b, expected %b", o.throttle, exp.throttle));
    if (o.replayed !== exp.replayed)
      fail($sformatf("replayed %h, expected %h", o.replayed, exp.replayed));
    if (o.iq_acc !== exp.iq_acc)
      fail($sformatf("divider accept to queue %b, expected %b", o.iq_acc, exp.iq_acc));
    if (o.iq_rej !== exp.iq_rej)
      fail($sformatf("divider reject to queue %b, expected %b", o.iq_rej, exp.iq_rej));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (o.block[p] !== exp.block[p])
        fail($sformatf("block of port %0d %b, expected %b", p, o.block[p], exp.block[p]));
    end

    for (int i = 0; i < WIDTH; i++) begin
      for (int j = 0; j < NSRC; j++) begin
        if ($isunknown(exp.src_ready[i][j])) continue;
        // only the FP table serves a third source, so an integer one reads nothing
        if (j == 2 && !cur.src_tag[i][j].fp && cur.src_tag[i][j].preg != '0) continue;
        checks++;
        if (o.src_ready[i][j] !== exp.src_ready[i][j] || o.src_shadow[i][j] !== exp.src_shadow[i][j])
          fail($sformatf(
               "lookup %0d.%0d of %0d/%0d ready %b shadow %b, expected %b %b",
               i,
               j,
               cur.src_tag[i][j].fp,
               cur.src_tag[i][j].preg,
               o.src_ready[i][j],
               o.src_shadow[i][j],
               exp.src_ready[i][j],
               exp.src_shadow[i][j]
               ));
        if (o.src_prod_valid[i][j] !== exp.src_prod_valid[i][j])
          fail($sformatf(
               "lookup %0d.%0d producer record %b, expected %b",
               i,
               j,
               o.src_prod_valid[i][j],
               exp.src_prod_valid[i][j]
               ));
        if (exp.src_prod_valid[i][j] &&
            (o.src_prod_b[i][j] !== exp.src_prod_b[i][j] || o.src_prod_idx[i][j] !== exp.src_prod_idx[i][j]))
          fail($sformatf("lookup %0d.%0d producer entry differs", i, j));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle and reset
  // ---------------------------------------------------------------------------
  // Every cycle is run by one process, so that the per-cycle work exists
  // once rather than at every place a test waits for a cycle.
  event tick_go;
  event tick_done;

  task automatic tick();
    ->tick_go;
    @(tick_done);
  endtask

  initial begin : cycle_engine
    obs_t o;
    forever begin
      @(tick_go);
      #1;
      o = observe();
      if (random_mode) random_pick();
      model.step(cur, exp);
      compare(o);
      hist[cyc] = o;
      if (random_mode) tally(o);
      for (int l = 0; l < NUM_WK; l++)
      if (o.wk_valid[l]) wlog.add(cyc, o.wk_tag[l], o.wk_shadow[l]);
      @(negedge clk);
      cyc++;
      cur = nxt;
      nxt = idle();
      if (random_mode) random_inputs();
      ->tick_done;
    end
  end

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic start(string name);
    test_name   = name;
    random_mode = 1'b0;
    rst_n       = 1'b0;
    cur         = idle();
    nxt         = idle();
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    hist.delete();
    wlog.clear_all();
    cyc = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic ptag_t itag(int r);
    ptag_t t;
    t.fp   = 1'b0;
    t.preg = preg_t'(r);
    return t;
  endfunction

  function automatic ptag_t ftag(int r);
    ptag_t t;
    t.fp   = 1'b1;
    t.preg = preg_t'(r);
    return t;
  endfunction

  function automatic pkt_t op(op_class_e cls, int tid, int seq, ptag_t dst, shadow_t mask,
                              bit has_dst = 1'b1);
    pkt_t p;
    p           = '0;
    p.cls       = cls;
    p.tid       = tid_t'(tid);
    p.seq       = seq_t'(seq);
    p.dst.valid = has_dst;
    p.dst.tag   = dst;
    p.shadow    = mask;
    return p;
  endfunction

  // the packet goes out in the current cycle, so it was picked the cycle before
  function automatic void issue(int port, pkt_t p);
    cur.iss_valid[port] = 1'b1;
    cur.iss_pkt[port]   = p;
  endfunction

  // shadow bit of a load whose packet is on the port in cycle t1
  function automatic int own_bit(int port, longint t1);
    return sched_ref::ld_rank(port) * SHADOW_SLOTS + int'((t1 - 1) % 64'(SHADOW_SLOTS));
  endfunction

  function automatic shadow_t bit_mask(int b);
    shadow_t m;
    m    = '0;
    m[b] = 1'b1;
    return m;
  endfunction

  function automatic int port_of(op_class_e cls, int skip1 = -1, int skip2 = -1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (PORT_CLASSES[p][cls] && p != skip1 && p != skip2) return p;
    end
    return -1;
  endfunction

  function automatic void respond(int ld, ld_resp_e kind);
    cur.resp_valid[ld] = 1'b1;
    cur.resp_kind[ld]  = kind;
  endfunction

  function automatic void kill_from(int tid, int seq);
    cur.kill_valid[tid] = 1'b1;
    cur.kill_seq[tid]   = seq_t'(seq);
  endfunction

  function automatic void lookup(int slot, int src, ptag_t tag);
    cur.ds_valid[slot]     = 1'b1;
    cur.src_tag[slot][src] = tag;
  endfunction

  // cycles in [from, to] in which the tag was on a wakeup lane
  function automatic int wakes(ptag_t tag, longint from, longint to, output shadow_t shadow);
    return wlog.count(tag, from, to, shadow);
  endfunction

  function automatic bit woke_at(ptag_t tag, longint c);
    shadow_t s;
    return wakes(tag, c, c, s) == 1;
  endfunction

  // the tag wakes exactly once in the window, in cycle at
  function automatic void expect_wake_once(ptag_t tag, longint at, longint from, longint to,
                                           string what);
    shadow_t s;
    expect_that(wakes(tag, from, to, s) == 1 && woke_at(tag, at), $sformatf(
                "%s: tag %0d/%0d should wake once, in cycle %0d", what, tag.fp, tag.preg, at));
  endfunction

  function automatic void expect_no_wake(ptag_t tag, longint from, longint to, string what);
    shadow_t s;
    expect_that(
        wakes(tag, from, to, s) == 0, $sformatf(
        "%s: tag %0d/%0d should not wake in cycles %0d to %0d", what, tag.fp, tag.preg, from, to));
  endfunction

  // events seen in random traffic, to show what it covered
  int seen_cancel;
  int seen_clear;
  int seen_replay;
  int seen_kill;
  int seen_acc;
  int seen_rej;
  int seen_wake;
  int seen_throttle;

  function automatic void tally(obs_t o);
    seen_cancel += $countones(o.cancel);
    seen_clear += $countones(o.clear);
    seen_replay += $countones(o.replay);
    seen_kill += $countones(cur.kill_valid);
    seen_acc += $countones(o.iq_acc);
    seen_rej += $countones(o.iq_rej);
    seen_wake += $countones(o.wk_valid);
    seen_throttle += $countones(o.throttle);
  endfunction

  // The replay checker's re-issue rules hold only where the testbench issues
  // as a queue would, so a case turns them on for itself.
  function automatic void set_queue_rules(bit on);
    u_replay.u_sf_replay_chk.queue_rules = on;
  endfunction

  `include "tb_sched_directed.svh"
  `include "tb_sched_random.svh"

  // ---------------------------------------------------------------------------
  // Test list
  // ---------------------------------------------------------------------------
  initial begin
    model  = new();
    exp    = new();
    wlog   = new();
    errors = 0;
    checks = 0;
    thresh = 8'd255;
    rst_n  = 1'b0;
    cur    = idle();
    nxt    = idle();
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;

    test_wake_timing();
    test_load_outcomes(LR_HIT);
    test_load_outcomes(LR_MISS);
    test_load_outcomes(LR_BANK);
    test_kill_in_cancel_cycle();
    test_kill_other_thread();
    test_divider_accept();
    test_divider_reject();
    test_fdivider();
    test_slot_reservation();
    test_mul_slot();
    test_ds_lookup();
    test_producer_record();
    test_cex_ds_clear();
    test_cex_ds_cancel();
    test_cex_kill_first();
    test_cex_drop_wake();
    test_cex_div_confirmed_at_pick();
    test_cex_div_report_gate();
    test_cex_div_cancelled_in_flight();
    test_cex_packet_strip();
    test_cex_rebroadcast();
    test_cex_throttle_wake();
    test_cex_ds_wake_bypass();
    test_atomic(LR_HIT);
    test_atomic(LR_MISS);
    test_atomic(LR_BANK);
    test_replay_count_wide();
    test_refill_x0_pair();
    test_refill_late();
    test_ds_empty_lanes();
    test_random(32'd1, 4000);
    test_random(32'd7, 4000);

    $display("tb_sched: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_sched: FAILED");
    $display("tb_sched: PASSED");
    $finish;
  end

endmodule
