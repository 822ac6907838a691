// =============================================================================
// sf_tb_kill_cancel.svh : kills aimed at the cancel of a missed load
// =============================================================================

// A load on its port in cycle I is answered in I+3, and a miss or bank
// conflict answer puts its shadow bit on skill_mask in I+4. A kill of the
// load's thread from an older op in I+4 meets that cancel. Exception kills
// are aimed here from the held refill of an older excepting load, and stop
// kills from the reconfiguration scenario kill_cancel. Every kill that meets
// a cancel is counted by kind, and the ops on the ports of the killed thread
// up to that kill must not be issued again before the front end sends them
// again.
class sf_tb_kill_cancel;

  localparam int LOAD_TO_CANCEL = 4;
  localparam int RECENT_CYCLES  = 8;
  localparam int FOLLOW_CYCLES  = 2000;
  localparam int PROBE_BOUND    = 64;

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

  // Exception aims, the refill-to-trap delay learnt from one release
  int              trap_delay;
  int              probe_tid;
  seq_t            probe_seq;
  longint          probe_cycle;
  longint          aim_kill_at;
  int              next_kind;

  longint          meets [4];
  longint          exc_aims;
  longint          exc_aims_met;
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
    trap_delay      = -1;
    probe_tid       = -1;
    aim_kill_at     = -1;
    next_kind       = 0;
    meets           = '{0, 0, 0, 0};
    exc_aims        = 0;
    exc_aims_met    = 0;
    killed_followed = 0;
  endfunction

  function bit enabled();
    return cfg.aim_exc >= 0 || reconfig.scenario == "kill_cancel";
  endfunction

  // Miss and bank conflict answers alternate over the aims
  function int aim_kind();
    next_kind ^= 1;
    return next_kind ? LR_MISS : LR_BANK;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units have taken the packets and answered
  // ---------------------------------------------------------------------------
  function void step();
    if (!enabled()) return;
    answered_before = answered;
    answered.delete();
    while (recent.size() > 0 && recent[0].at < tb_cycle - RECENT_CYCLES) void'(recent.pop_front());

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
  endfunction

  // Loads answered with a miss or bank conflict this cycle were on their
  // port three cycles ago
  function void take_answers();
    for (int l = 0; l < NUM_LD_PORTS; l++) begin
      if (!vif.ld_resp_valid[l] || vif.ld_resp_kind[l] == LR_HIT) continue;
      foreach (recent[i])
        if (recent[i].load && recent[i].port == LD_PORT[l] &&
            recent[i].at == tb_cycle - (LOAD_TO_CANCEL - 1) &&
            recent[i].tid == int'(vif.ld_resp_tid[l])) begin
          answer_t a;
          a.tid = recent[i].tid;
          a.seq = recent[i].seq;
          answered.push_back(a);
        end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Kills
  // ---------------------------------------------------------------------------
  function int kill_kind(int t);
    if (vif.trap_valid[t] && vif.trap_kind[t] == TRAP_EXC) return MEET_EXC;
    if (vif.trap_valid[t] && vif.trap_kind[t] == TRAP_PARK) return MEET_PARK;
    if (!vif.trap_valid[t] && reconfig.offline_level[t] && reconfig.flush_due(t)) return MEET_OFFLINE;
    return MEET_OTHER;
  endfunction

  function void kill(int t);
    bit met = 1'b0;

    if (aim_kill_at == tb_cycle && t == cfg.aim_exc && kill_kind(t) == MEET_EXC) exc_aims_met++;
    foreach (answered_before[i])
      if (answered_before[i].tid == t && seq_at_or_after(answered_before[i].seq, vif.kill_seq[t]))
        met = 1'b1;
    if (!met) return;

    if (vif.skill_mask == '0)
      tb_error($sformatf("thread %0d killed at seq %0d in the cycle after its load's miss answer, with no shadow kill",
                         t, vif.kill_seq[t]));
    meets[kill_kind(t)]++;
    if (cfg.verbose)
      $display("[tb] cycle %0d: kill of thread %0d at seq %0d meets a load cancel, skill_mask %b",
               tb_cycle, t, vif.kill_seq[t], vif.skill_mask);

    // Ops of the thread on the ports up to now, from the kill point on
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
          tb_cycle - k.at > FOLLOW_CYCLES)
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
  // Exception aims
  // ---------------------------------------------------------------------------
  // The thread's excepting loads are answered with a miss and their refill is
  // held. Once one is the oldest op of its thread, a younger load on its port
  // is made to miss or conflict, and the held refill is released so that the
  // trap and its kill land in the cycle of that load's cancel.
  function sf_tb_op held_oldest(int t);
    foreach (units.ops[i]) begin
      sf_tb_op op = units.ops[i];
      if (op.tid == t && op.held && op.refill_at > tb_cycle && op.exc >= 0 &&
          sfm_is_oldest(t, int'(op.seq)))
        return op;
    end
    return null;
  endfunction

  function void aim_exception(int t);
    sf_tb_op held;

    if (probe_tid >= 0) begin
      if (vif.trap_valid[t] && vif.trap_seq[t] == probe_seq) begin
        trap_delay = int'(tb_cycle - probe_cycle);
        probe_tid  = -1;
        $display("[tb] cycle %0d: a trap follows its refill by %0d cycles", tb_cycle, trap_delay);
      end else if (tb_cycle - probe_cycle > PROBE_BOUND || vif.kill_valid[t]) begin
        probe_tid = -1;
      end
      return;
    end
    if (aim_kill_at >= tb_cycle) return;

    held = held_oldest(t);
    if (held == null) return;
    if (trap_delay < 0) begin
      units.release_refill(held, tb_cycle + 1);
      probe_tid   = t;
      probe_seq   = held.seq;
      probe_cycle = tb_cycle + 1;
      return;
    end
    if (trap_delay >= LOAD_TO_CANCEL) return;

    foreach (units.new_loads[i]) begin
      sf_tb_op load = units.new_loads[i];
      if (load.tid != t || load.held || !seq_at_or_after(load.seq, held.seq) ||
          load.seq == held.seq)
        continue;
      load.force_kind = aim_kind();
      units.release_refill(held, tb_cycle + LOAD_TO_CANCEL - trap_delay);
      aim_kill_at = tb_cycle + LOAD_TO_CANCEL;
      exc_aims++;
      return;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  function void report();
    string build = EDGE_BUILD ? "edge" : "main";
    if (!enabled()) return;
    $display("MEASURE %s %s kill_cancel_meets exception %0d park %0d offline %0d other %0d",
             cfg.test_name, build, meets[MEET_EXC], meets[MEET_PARK], meets[MEET_OFFLINE],
             meets[MEET_OTHER]);
    $display("MEASURE %s %s exception_aims %0d landed %0d killed_ops_followed %0d",
             cfg.test_name, build, exc_aims, exc_aims_met, killed_followed);
    if (meets[MEET_EXC] < cfg.expect_exc_meets)
      tb_error($sformatf("an exception kill met a load cancel of its thread %0d times, %0d needed",
                         meets[MEET_EXC], cfg.expect_exc_meets));
    if (meets[MEET_PARK] < cfg.expect_park_meets)
      tb_error($sformatf("a park flush kill met a load cancel of its thread %0d times, %0d needed",
                         meets[MEET_PARK], cfg.expect_park_meets));
    if (meets[MEET_OFFLINE] < cfg.expect_offline_meets)
      tb_error($sformatf("an offline flush kill met a load cancel of its thread %0d times, %0d needed",
                         meets[MEET_OFFLINE], cfg.expect_offline_meets));
  endfunction

endclass
