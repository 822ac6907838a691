// =============================================================================
// sf_tb_stall.svh : stall-reason counters against known conditions
// =============================================================================

// The counters are read twice through APB, and each check is on the count
// between the two reads. Both reads of a counter sit at the same place in
// their burst, so every counter spans the same number of cycles. The
// register specification does not order the reasons, so a check asks only
// what holds under any order:
//
//   idle thread      nothing staged, so no reason from 2 to 12
//   held thread      held at its own limit of one resource, so that reason
//                    counts and no other resource reason does, except the
//                    issue queue within the bound of the insert rule below
//   grant cut        no load or store credit reaches the engine, so a
//                    thread with a memory op next counts a credit reason in
//                    every cycle
//   every thread     no recovery reason without a kill, no thread-state
//                    reason while the thread stays ACTIVE
//   parked thread    parked with ops staged, so the thread-state reason
//                    counts in every cycle from its first STOPPING cycle up
//                    to its flush kill
class sf_tb_stall;

  localparam logic [11:0] COUNTER_BASE  = 12'h800;
  localparam logic [11:0] THREAD_STRIDE = 12'h080;
  localparam int          COUNT_STALL   = 16;
  localparam int          REASONS       = 12;

  // Reasons
  localparam int          R_EMPTY       = 1;
  localparam int          R_ROB         = 2;
  localparam int          R_QUEUE       = 5;
  localparam int          R_LD_CREDIT   = 6;
  localparam int          R_ST_CREDIT   = 7;
  localparam int          R_RECOVERY    = 9;
  localparam int          R_STATE       = 12;

  // Expectations per thread
  localparam int          EXPECT_NONE   = 0;
  localparam int          EXPECT_IDLE   = 1;

  // A held thread must count its reason in this share of the cycles
  localparam int          HELD_MIN_PERMILLE = 50;

  // Inserts of one issue queue a group takes, and the staging depth
  localparam int          QUEUE_INSERTS = 4;
  localparam int          STAGED_MAX    = 2 * WIDTH;

  // The credit pool drains within this many cycles of a grant cut
  localparam int          CUT_SETTLE    = 400;
  localparam int          CUT_MARGIN    = 150;

  // Cycles after the set-up before the first read, so lowered limits hold
  localparam int          LIMIT_SETTLE  = 200;

  // A request acts in the second cycle after it, and the ends of a stop are
  // judged within this many cycles
  localparam int          STOP_DELAY    = 2;
  localparam int          STOP_SLACK    = 2;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_apb        apb;

  bit              enabled;
  int              expect_reason [NUM_THREADS];
  longint          first_at;
  longint          second_at;
  longint          first_sent_at;
  bit              first_sent;
  bit              second_sent;
  sf_tb_apb_xfer   first  [NUM_THREADS][REASONS+1];
  sf_tb_apb_xfer   second [NUM_THREADS][REASONS+1];
  longint          kills_at_first;
  longint          kills_at_second;
  longint          accepted_first  [NUM_THREADS];
  longint          accepted_second [NUM_THREADS];
  bit              fed_second      [NUM_THREADS];
  bit              checked;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_apb apb);
    this.vif = vif;
    this.cfg = cfg;
    this.apb = apb;
    enabled  = (cfg.stall_expect != "") || (cfg.grant_cut_length > 0);
    foreach (expect_reason[t]) expect_reason[t] = EXPECT_NONE;
    if (cfg.stall_expect != "") sf_tb_parse_list(cfg.stall_expect, expect_reason);
  endfunction

  function void reset();
    first_at    = -1;
    second_at   = -1;
    first_sent  = 1'b0;
    second_sent = 1'b0;
    checked     = 1'b0;
    foreach (first[t, r]) begin
      first[t][r]  = null;
      second[t][r] = null;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read times
  // ---------------------------------------------------------------------------
  // A grant cut is read inside the cut, once the credits left in the engine
  // have been taken. Otherwise the reads span the traffic after the set-up.
  function void plan(longint config_cycle);
    if (!enabled) return;
    if (cfg.grant_cut_length > 0) begin
      first_at  = config_cycle + 64'(cfg.grant_cut_start) + 64'(CUT_SETTLE);
      second_at = config_cycle + 64'(cfg.grant_cut_start) + 64'(cfg.grant_cut_length) - 64'(CUT_MARGIN);
    end else begin
      first_at  = config_cycle + 64'(LIMIT_SETTLE);
      second_at = config_cycle + 64'(LIMIT_SETTLE) + 64'(cfg.stall_span);
    end
    if (second_at <= first_at + 2 * REASONS * cfg.mode)
      tb_error("stall-counter reads overlap, lengthen the span or the grant cut");
  endfunction

  function void read_all(ref sf_tb_apb_xfer reads [NUM_THREADS][REASONS+1]);
    for (int t = 0; t < cfg.mode; t++)
      for (int r = 1; r <= REASONS; r++)
        reads[t][r] = apb.read(COUNTER_BASE + 12'(THREAD_STRIDE * t + 4 * (COUNT_STALL + r)));
  endfunction

  // Both bursts start on an idle APB queue, so they line up
  function void step();
    if (!enabled || first_at < 0) return;
    if (!first_sent && tb_cycle >= first_at && apb.idle()) begin
      read_all(first);
      first_sent     = 1'b1;
      first_sent_at  = tb_cycle;
      kills_at_first = cfg.state.total_kills();
      accepted_first = cfg.state.accepted;
    end
    if (first_sent && !second_sent && tb_cycle >= second_at && apb.idle()) begin
      read_all(second);
      second_sent     = 1'b1;
      kills_at_second = cfg.state.total_kills();
      accepted_second = cfg.state.accepted;
      foreach (fed_second[t]) fed_second[t] = sfm_fe_remaining(t) > 0;
    end
  endfunction

  function bit done();
    if (!enabled) return 1'b1;
    if (!second_sent) return 1'b0;
    for (int t = 0; t < cfg.mode; t++)
      if (!second[t][REASONS].done) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function void report();
    string build = EDGE_BUILD ? "edge" : "main";

    if (!enabled || checked) return;
    checked = 1'b1;
    if (!done()) begin
      tb_error("stall-reason counters were not read twice, so nothing was checked");
      return;
    end

    for (int t = 0; t < cfg.mode; t++) begin
      longint count [REASONS+1];
      longint span  = second[t][1].done_cycle - first[t][1].done_cycle;
      longint total = 0;
      longint spread;
      string  line  = "";

      for (int r = 1; r <= REASONS; r++) begin
        count[r] = longint'(64'(second[t][r].rdata) - 64'(first[t][r].rdata));
        total   += count[r];
        line     = {line, $sformatf(" %0d", count[r])};
        if (second[t][r].done_cycle - first[t][r].done_cycle != span)
          tb_error($sformatf("stall reads of thread %0d are not aligned", t));
      end
      $display("MEASURE %s %s thread%0d_stall_span %0d reasons%s", cfg.test_name, build, t,
               span, line);

      // At most one reason a cycle. The counters are read one after another,
      // so their windows are shifted and together cover the span plus the
      // spread of the reads.
      spread = 0;
      for (int r = 2; r <= REASONS; r++)
        if (first[t][r].done_cycle - first[t][1].done_cycle > spread)
          spread = first[t][r].done_cycle - first[t][1].done_cycle;
      if (total > span + spread)
        tb_error($sformatf("thread %0d counted %0d stall cycles in %0d cycles (reads %0d cycles apart)",
                           t, total, span, spread));

      // No recovery without a kill, no state reason while active
      if (kills_at_second == 0 && count[R_RECOVERY] != 0)
        tb_error($sformatf("thread %0d counted %0d recovery stalls with no kill since reset",
                           t, count[R_RECOVERY]));
      if (cfg.state.stop_at[t] >= 0) check_stop(t, count);
      else if (count[R_STATE] != 0)
        tb_error($sformatf("thread %0d counted %0d thread-state stalls while ACTIVE", t,
                           count[R_STATE]));

      // A held or starved thread must still have had ops to offer
      if (cfg.state.running[t] && !fed_second[t] &&
          (cfg.grant_cut_length > 0 || expect_reason[t] > EXPECT_IDLE)) begin
        tb_error($sformatf("thread %0d ran out of program before the second read, so its stalls prove nothing",
                           t));
        continue;
      end

      if (cfg.grant_cut_length > 0 && cfg.state.running[t]) check_cut(t, count, span);
      case (expect_reason[t])
        EXPECT_NONE: ;
        EXPECT_IDLE: check_idle(t, count);
        default:     check_held(t, expect_reason[t], count, span);
      endcase
    end
  endfunction

  function void check_stop(int t, longint count [REASONS+1]);
    longint stop_at  = cfg.state.stop_at[t];
    longint kill_at  = cfg.state.stop_kill_at[t];
    longint expected = kill_at - (stop_at + 64'(STOP_DELAY)) + 1;

    if (kill_at < 0 || !cfg.state.stop_report[t]) begin
      tb_error($sformatf("the stop of thread %0d did not end in a park flush", t));
      return;
    end
    if (!cfg.state.stop_staged[t]) begin
      tb_error($sformatf("in_ready[%0d] was high in the last ACTIVE cycle, so staging may have been empty",
                         t));
      return;
    end
    if (stop_at <= first[t][R_STATE].done_cycle ||
        kill_at + 2 > second[t][R_STATE].done_cycle - 1) begin
      tb_error($sformatf("the stop of thread %0d does not lie between its counter reads", t));
      return;
    end
    $display("MEASURE %s %s thread%0d_stop_cycles %0d thread_state_stalls %0d", cfg.test_name,
             EDGE_BUILD ? "edge" : "main", t, expected, count[R_STATE]);
    if (count[R_STATE] < expected - 64'(STOP_SLACK) || count[R_STATE] > expected + 64'(STOP_SLACK))
      tb_error($sformatf("thread %0d counted %0d thread-state stalls in a stop of %0d cycles with ops staged",
                         t, count[R_STATE], expected));
  endfunction

  // Nothing staged, so the thread never had more ops than slots
  function void check_idle(int t, longint count [REASONS+1]);
    for (int r = R_EMPTY + 1; r <= REASONS; r++)
      if (count[r] != 0)
        tb_error($sformatf("thread %0d with nothing staged counted %0d cycles of stall reason %0d",
                           t, count[r], r));
  endfunction

  // The two credit reasons count as one, because the next memory op of the
  // thread decides between them
  static function bit same_group(int a, int b);
    if (a inside {R_LD_CREDIT, R_ST_CREDIT}) return b inside {R_LD_CREDIT, R_ST_CREDIT};
    return a == b;
  endfunction

  function void check_held(int t, int reason, longint count [REASONS+1], longint span);
    longint held = 0;

    for (int r = R_ROB; r <= R_ST_CREDIT; r++) begin
      if (same_group(reason, r)) held += count[r];
      else if (r == R_QUEUE) check_inserts(t, count[r]);
      else if (count[r] != 0)
        tb_error($sformatf("thread %0d held at reason %0d counted %0d cycles of resource reason %0d",
                           t, reason, count[r], r));
    end
    if (held * 1000 < span * HELD_MIN_PERMILLE)
      tb_error($sformatf("thread %0d held at reason %0d counted it in %0d of %0d cycles", t,
                         reason, held, span));
  endfunction

  // The four inserts a group takes of each queue end a fit whatever the
  // queue's room, so a held thread can count the issue-queue reason. Each
  // such count ends a fit that renamed four ops of one queue, which bounds
  // the count by the ops renamed in the window of its counter. That window
  // starts later than the accepted counts by the offset of its read, in
  // which the thread renames at most a group a cycle. A build whose groups
  // hold no more ops than four never meets the rule.
  function void check_inserts(int t, longint queue_count);
    longint offset  = first[t][R_QUEUE].done_cycle - first_sent_at;
    longint renamed = accepted_second[t] - accepted_first[t] + 64'(STAGED_MAX) + offset * WIDTH;

    if (WIDTH <= QUEUE_INSERTS) renamed = 0;
    $display("MEASURE %s %s thread%0d_queue_stalls %0d renamed_bound %0d", cfg.test_name,
             EDGE_BUILD ? "edge" : "main", t, queue_count, renamed);
    if (queue_count * QUEUE_INSERTS > renamed)
      tb_error($sformatf("thread %0d counted %0d issue-queue stalls, more than the four inserts a fit of %0d renamed ops allow",
                         t, queue_count, renamed));
  endfunction

  // A thread blocked for the whole span on a credit counts it every cycle.
  // One that still took ops had credits left, so the test proves nothing.
  function void check_cut(int t, longint count [REASONS+1], longint span);
    if (accepted_second[t] != accepted_first[t]) begin
      tb_error($sformatf("thread %0d took %0d ops during the grant cut, so it was not starved",
                         t, accepted_second[t] - accepted_first[t]));
      return;
    end
    if (count[R_LD_CREDIT] + count[R_ST_CREDIT] != span)
      tb_error($sformatf("thread %0d counted %0d credit stalls in %0d cycles of a grant cut", t,
                         count[R_LD_CREDIT] + count[R_ST_CREDIT], span));
  endfunction

endclass
