// =============================================================================
// sf_tb_kill_cancel.svh : kills aimed at the cancel of a missed load
// =============================================================================

// A load on its port in cycle I is answered in I+3, and a miss or bank
// conflict answer puts its shadow bit on skill_mask in I+4. Both are fixed by
// the interface, but the delay from a released refill to its trap and from a
// stop request to its flush kill are not. Each round therefore assumes one
// delay, taken in turn from OFFSET_MIN to OFFSET_MAX on the even rounds of
// its kind and the delay seen most often so far on the odd ones, and every
// round sees the delay again at the ports. A short delay waits for a load of
// the thread on its port and triggers the kill to land four cycles after it,
// and a longer one triggers first. From then until the kill every load of the
// thread is made to miss or conflict, and the kill bus tells whether the
// kill met a cancel.
class sf_tb_kill_cancel;

  localparam int LOAD_TO_CANCEL = 4;
  localparam int RECENT_CYCLES  = 8;
  localparam int FOLLOW_CYCLES  = 2000;
  localparam int AIM_BOUND      = 3000;
  localparam int AIM_WAIT       = 1500;
  localparam int OFFSET_MIN     = 1;
  localparam int OFFSET_MAX     = 8;

  localparam int MEET_EXC     = 0;
  localparam int MEET_PARK    = 1;
  localparam int MEET_OFFLINE = 2;
  localparam int MEET_OTHER   = 3;

  typedef struct {
    int     tid;
    seq_t   seq;
    int     port;
    longint at;
    bit     load;
  } sent_t;

  typedef struct {
    int     tid;
    seq_t   seq;
    int     kind;
  } answer_t;

  // A killed op and the accepted count of its thread at the kill
  typedef struct {
    int     tid;
    seq_t   first;
    seq_t   seq;
    longint accepted;
    int     restarts;
    longint at;
  } killed_t;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_state      state;
  sf_tb_exec       units;
  sf_tb_reconfig   reconfig;

  sent_t           recent [$];
  answer_t         answered [$];
  answer_t         answered_before [$];
  killed_t         watch [$];

  // Open round of each group, its assumed delay and trigger
  bit              open [3];
  bit              waiting [3];
  bit              forcing [3];
  int              offset [3];
  longint          opened_at [3];
  longint          trigger_at [3];
  int              thread [3];
  int              stop_kind;
  sf_tb_op         exc_op;
  seq_t            exc_seq;
  int              next_kind;

  // Delays seen at the ports and the sweep of assumed ones
  longint          seen [3][OFFSET_MAX+1];
  longint          aims [3];
  int              sweep_next [3];
  longint          offset_aims [3][OFFSET_MAX+1];
  longint          offset_met [3][OFFSET_MAX+1];

  // Rounds and meetings by kind, forced loads by answer
  longint          meets [4];
  longint          rounds [3];
  longint          rounds_met [3];
  longint          met_by_answer [2];
  longint          forced;
  longint          killed_followed;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_exec units, sf_tb_reconfig reconfig);
    this.vif      = vif;
    this.cfg      = cfg;
    this.state    = cfg.state;
    this.units    = units;
    this.reconfig = reconfig;
  endfunction

  function void reset();
    recent.delete();
    answered.delete();
    answered_before.delete();
    watch.delete();
    foreach (open[g]) begin
      open[g]       = 1'b0;
      waiting[g]    = 1'b0;
      forcing[g]    = 1'b0;
      aims[g]       = 0;
      sweep_next[g] = OFFSET_MIN;
      for (int d = 0; d <= OFFSET_MAX; d++) begin
        seen[g][d]        = 0;
        offset_aims[g][d] = 0;
        offset_met[g][d]  = 0;
      end
    end
    stop_kind        = MEET_PARK;
    exc_op           = null;
    next_kind        = 0;
    meets            = '{0, 0, 0, 0};
    rounds           = '{0, 0, 0};
    rounds_met       = '{0, 0, 0};
    met_by_answer    = '{0, 0};
    forced           = 0;
    killed_followed  = 0;
  endfunction

  function bit enabled();
    return cfg.aim_exc >= 0 || reconfig.scenario == "kill_cancel";
  endfunction

  // Loads of the thread are made to miss or conflict
  function bit aimed(int t);
    foreach (forcing[g]) if (forcing[g] && thread[g] == t) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units have taken the packets and answered
  // ---------------------------------------------------------------------------
  function void step();
    if (!enabled()) return;
    answered_before = answered;
    answered.delete();
    while (recent.size() > 0 && recent[0].at < tb_cycle - 64'(RECENT_CYCLES)) void'(recent.pop_front());

    check_packets();
    for (int p = 0; p < NUM_PORTS; p++)
      if (vif.is_valid[p]) begin
        sent_t s;
        s.tid  = int'(vif.is_pkt[p].tid);
        s.seq  = vif.is_pkt[p].seq;
        s.port = p;
        s.at   = tb_cycle;
        s.load = vif.is_pkt[p].cls inside {OC_LOAD, OC_AMO};
        recent.push_back(s);
      end
    take_answers();
    for (int t = 0; t < NUM_THREADS; t++)
      if (vif.kill_valid[t]) kill(t);
    if (cfg.aim_exc >= 0) aim_exception(cfg.aim_exc);
    if (reconfig.scenario == "kill_cancel") aim_stop();
    force_loads();
  endfunction

  // Loads answered with a miss or bank conflict this cycle were on their
  // port three cycles ago
  function void take_answers();
    for (int l = 0; l < NUM_LD_PORTS; l++) begin
      if (!vif.ld_resp_valid[l] || vif.ld_resp_kind[l] == LR_HIT) continue;
      foreach (recent[i])
        if (recent[i].load && recent[i].port == LD_PORT[l] &&
            recent[i].at == tb_cycle - (64'(LOAD_TO_CANCEL) - 1) &&
            recent[i].tid == int'(vif.ld_resp_tid[l])) begin
          answer_t a;
          a.tid  = recent[i].tid;
          a.seq  = recent[i].seq;
          a.kind = (vif.ld_resp_kind[l] == LR_BANK) ? 1 : 0;
          answered.push_back(a);
        end
    end
  endfunction

  // Miss and bank conflict answers alternate over the forced loads
  function void force_loads();
    foreach (units.new_loads[i]) begin
      sf_tb_op load = units.new_loads[i];
      if (load.held || !aimed(load.tid)) continue;
      if (open[MEET_EXC] && load.tid == thread[MEET_EXC] &&
          (load.seq == exc_seq || !seq_at_or_after(load.seq, exc_seq)))
        continue;
      next_kind ^= 1;
      load.force_kind = next_kind != 0 ? int'(LR_MISS) : int'(LR_BANK);
      forced++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Kills
  // ---------------------------------------------------------------------------
  function int kill_kind(int t);
    if (vif.trap_valid[t] && vif.trap_kind[t] == TRAP_EXC) return MEET_EXC;
    if (vif.trap_valid[t] && vif.trap_kind[t] == TRAP_PARK) return MEET_PARK;
    if (!vif.trap_valid[t] && reconfig.offline_level[t] && reconfig.flush_due(t) &&
        sfm_ctl_stop_pending(t) == 0)
      return MEET_OFFLINE;
    return MEET_OTHER;
  endfunction

  function void kill(int t);
    int  kind  = kill_kind(t);
    int  cause = -1;
    bit  met   = 1'b0;

    foreach (answered_before[i])
      if (answered_before[i].tid == t && seq_at_or_after(answered_before[i].seq, vif.kill_seq[t])) begin
        met   = 1'b1;
        cause = answered_before[i].kind;
      end
    close_rounds(t, kind, met);
    if (!met) return;

    // The kill removes the cancelled load, so its shadow bit goes out and
    // nothing of the thread from the kill point is issued again
    if (vif.skill_mask == '0)
      tb_error($sformatf("thread %0d killed at seq %0d in the cycle after its load's miss answer, with no shadow kill",
                         t, vif.kill_seq[t]));
    if (vif.trap_valid[t] && vif.trap_seq[t] != vif.kill_seq[t])
      tb_error($sformatf("thread %0d: trap names seq %0d, its kill meeting a load cancel starts at seq %0d",
                         t, vif.trap_seq[t], vif.kill_seq[t]));
    meets[kind]++;
    met_by_answer[cause]++;
    if (cfg.verbose)
      $display("[tb] cycle %0d: kill of thread %0d at seq %0d meets a load cancel, skill_mask %b",
               tb_cycle, t, vif.kill_seq[t], vif.skill_mask);

    foreach (recent[i])
      if (recent[i].tid == t && seq_at_or_after(recent[i].seq, vif.kill_seq[t])) begin
        killed_t k;
        k.tid      = t;
        k.first    = vif.kill_seq[t];
        k.seq      = recent[i].seq;
        k.accepted = state.accepted[t];
        k.restarts = state.restarts[t];
        k.at       = tb_cycle;
        watch.push_back(k);
        killed_followed++;
      end
  endfunction

  // An exception round ends with the kill that removes its held load, and a
  // stop round with the flush kill. The older excepting op wins over the
  // cancel, so the exception kill starts at the held load.
  function void close_rounds(int t, int kind, bit met);
    if (open[MEET_EXC] && t == thread[MEET_EXC] && seq_at_or_after(exc_seq, vif.kill_seq[t])) begin
      if (kind == MEET_EXC) begin
        rounds[MEET_EXC]++;
        if (met) rounds_met[MEET_EXC]++;
        if (vif.kill_seq[t] != exc_seq)
          tb_error($sformatf("thread %0d: exception kill at seq %0d, the excepting oldest load is seq %0d",
                             t, vif.kill_seq[t], exc_seq));
      end
      close(MEET_EXC, kind == MEET_EXC, met);
    end
    if (open[stop_kind] && t == thread[stop_kind] && reconfig.flush_due(t) &&
        kind == stop_kind) begin
      rounds[kind]++;
      if (met) rounds_met[kind]++;
      close(kind, 1'b1, met);
    end
  endfunction

  // The delay is seen from the trigger to the kill
  function void close(int g, bit seen_kill, bit met);
    longint delay = tb_cycle - trigger_at[g];
    if (seen_kill && !waiting[g] && delay >= 64'(OFFSET_MIN) && delay <= 64'(OFFSET_MAX)) seen[g][int'(delay)]++;
    if (met && !waiting[g]) offset_met[g][offset[g]]++;
    open[g]    = 1'b0;
    waiting[g] = 1'b0;
    forcing[g] = 1'b0;
  endfunction

  // A killed op may leave a port again only once the front end has sent an
  // op with its number after the kill. A thread that went offline numbers
  // from zero again, and its old ops are no longer followed.
  function bit sent_again(killed_t k);
    seq_t distance = k.seq - k.first;
    return state.accepted[k.tid] - k.accepted > longint'(distance);
  endfunction

  function void check_packets();
    killed_t keep [$];

    foreach (watch[i]) begin
      killed_t k = watch[i];
      if (state.restarts[k.tid] != k.restarts || sent_again(k) ||
          tb_cycle - k.at > 64'(FOLLOW_CYCLES))
        continue;
      for (int p = 0; p < NUM_PORTS; p++)
        if (vif.is_valid[p] && int'(vif.is_pkt[p].tid) == k.tid && vif.is_pkt[p].seq == k.seq)
          tb_error($sformatf("port %0d: thread %0d seq %0d, killed in cycle %0d with a load cancel, issued again before the front end sent it again",
                             p, k.tid, k.seq, k.at));
      keep.push_back(k);
    end
    watch = keep;
  endfunction

  // ---------------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------------
  function int next_offset(int g);
    longint most = 0;
    int     best = -1;
    for (int d = OFFSET_MIN; d <= OFFSET_MAX; d++)
      if (seen[g][d] > most) begin
        most = seen[g][d];
        best = d;
      end
    if (aims[g] % 2 == 1 && best >= 0) return best;
    return sweep_next[g];
  endfunction

  function void begin_round(int g, int t);
    offset[g] = next_offset(g);
    if (aims[g] % 2 == 0 || offset[g] == sweep_next[g])
      sweep_next[g] = (sweep_next[g] >= OFFSET_MAX) ? OFFSET_MIN : sweep_next[g] + 1;
    aims[g]++;
    offset_aims[g][offset[g]]++;
    open[g]      = 1'b1;
    waiting[g]   = 1'b1;
    forcing[g]   = 1'b0;
    thread[g]    = t;
    opened_at[g] = tb_cycle;
  endfunction

  // A load of the thread on its port now, or none. An exception round takes
  // only loads younger than the held one.
  function bit load_on_port(int g);
    foreach (units.new_loads[i]) begin
      sf_tb_op load = units.new_loads[i];
      if (load.tid != thread[g] || load.held) continue;
      if (g == MEET_EXC && (load.seq == exc_seq || !seq_at_or_after(load.seq, exc_seq))) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Cycle of the trigger for the assumed delay, or -1 while the round waits
  // for a load. The earliest trigger is first_trigger cycles from now.
  function longint trigger_cycle(int g, int first_trigger);
    if (LOAD_TO_CANCEL - offset[g] < first_trigger) return tb_cycle + 64'(first_trigger);
    if (load_on_port(g)) return tb_cycle + 64'(LOAD_TO_CANCEL) - 64'(offset[g]);
    if (tb_cycle - opened_at[g] > 64'(AIM_WAIT)) return tb_cycle + 64'(first_trigger);
    return -1;
  endfunction

  // Exception rounds. The thread's excepting loads are answered with a miss
  // and their refill is held, and a round starts once one is the oldest op
  // of its thread. A refill released now goes out in the next cycle.
  function sf_tb_op held_oldest(int t);
    foreach (units.ops[i]) begin
      sf_tb_op op = units.ops[i];
      if (op.tid == t && op.held && op.refill_at > tb_cycle && op.exc >= 0 &&
          sfm_is_oldest(t, int'(op.seq)) != 0)
        return op;
    end
    return null;
  endfunction

  function void aim_exception(int t);
    longint at;

    if (!open[MEET_EXC]) begin
      exc_op = held_oldest(t);
      if (exc_op == null) return;
      exc_seq = exc_op.seq;
      begin_round(MEET_EXC, t);
    end
    if (tb_cycle - opened_at[MEET_EXC] > 64'(AIM_BOUND)) begin
      tb_error($sformatf("thread %0d: no kill removed the excepting load seq %0d within %0d cycles of its aim",
                         t, exc_seq, AIM_BOUND));
      close(MEET_EXC, 1'b0, 1'b0);
      return;
    end
    if (!waiting[MEET_EXC]) return;

    at = trigger_cycle(MEET_EXC, 1);
    if (at < 0) begin
      if (exc_op.refill_at <= tb_cycle + 1) exc_op.refill_at = tb_cycle + 2;
      return;
    end
    units.release_refill(exc_op, at);
    trigger_at[MEET_EXC] = at;
    waiting[MEET_EXC]    = 1'b0;
    forcing[MEET_EXC]    = 1'b1;
  endfunction

  // Stop rounds. The scenario parks or takes a thread offline once the
  // request cycle is set, and a request set now goes out in this cycle.
  function void aim_stop();
    longint at;

    if (!open[MEET_PARK] && !open[MEET_OFFLINE]) begin
      if (!reconfig.stop_unaimed(reconfig.target)) return;
      stop_kind = reconfig.stop_park ? MEET_PARK : MEET_OFFLINE;
      begin_round(stop_kind, reconfig.target);
    end
    if (!waiting[stop_kind]) return;

    at = trigger_cycle(stop_kind, 0);
    if (at < 0) return;
    reconfig.request_at = at;
    trigger_at[stop_kind] = at;
    waiting[stop_kind]    = 1'b0;
    forcing[stop_kind]    = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  function void check_kind(string name, int kind, int least);
    if (meets[kind] == 0 || meets[kind] < 64'(least))
      tb_error($sformatf("%s kills met a load cancel of their thread %0d times in %0d rounds, at least %0d needed",
                         name, meets[kind], rounds[kind], least > 1 ? least : 1));
  endfunction

  function string offsets(int g);
    string text = "";
    for (int d = OFFSET_MIN; d <= OFFSET_MAX; d++)
      text = {text, $sformatf(" %0d:%0d/%0d/%0d", d, offset_aims[g][d], offset_met[g][d], seen[g][d])};
    return text;
  endfunction

  function void report();
    string build = EDGE_BUILD ? "edge" : "main";
    if (!enabled()) return;
    $display("MEASURE %s %s kill_cancel_meets exception %0d park %0d offline %0d other %0d",
             cfg.test_name, build, meets[MEET_EXC], meets[MEET_PARK], meets[MEET_OFFLINE],
             meets[MEET_OTHER]);
    $display("MEASURE %s %s kill_cancel_rounds_met exception %0d of %0d park %0d of %0d offline %0d of %0d",
             cfg.test_name, build, rounds_met[MEET_EXC], rounds[MEET_EXC], rounds_met[MEET_PARK],
             rounds[MEET_PARK], rounds_met[MEET_OFFLINE], rounds[MEET_OFFLINE]);
    $display("MEASURE %s %s kill_cancel_met_by miss %0d bank %0d forced_loads %0d killed_ops_followed %0d",
             cfg.test_name, build, met_by_answer[0], met_by_answer[1], forced, killed_followed);
    $display("MEASURE %s %s kill_cancel_offsets_aimed_met_seen exception%s park%s offline%s",
             cfg.test_name, build, offsets(MEET_EXC), offsets(MEET_PARK), offsets(MEET_OFFLINE));
    if (cfg.aim_exc >= 0) check_kind("exception", MEET_EXC, cfg.expect_exc_meets);
    if (reconfig.scenario == "kill_cancel") begin
      check_kind("park flush", MEET_PARK, cfg.expect_park_meets);
      check_kind("offline flush", MEET_OFFLINE, cfg.expect_offline_meets);
    end
  endfunction

endclass
