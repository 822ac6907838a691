// =============================================================================
// sf_tb_rob_kill.svh : kills against reorder buffer room and free counts
// =============================================================================

// An op holds the entry that its packets show from its first packet until it
// retires or is killed, and its segment is the entry shifted right by three.
// Only ops seen on a port are followed, so the segments counted for a thread
// are a lower bound of those it holds. Two ops never hold one entry, two
// threads never hold one segment, and a thread never holds more segments than
// its limit in force.
class sf_tb_rob_kill;

  localparam int SEG_SHIFT      = 3;
  localparam int KEY_SPAN       = 1024;
  localparam int NEAR_FULL      = ROB_SEGS - ROB_SEGS / 8;
  localparam int PROGRESS_BOUND = 3000;
  localparam int AIM_GAP        = 4;
  localparam int PRIME_WAIT     = 256;
  localparam int FILL_BOUND     = 600;
  localparam int DRAIN_BOUND    = 2000;
  localparam int REFILL_WINDOW  = 40;
  localparam int FOLLOW_CYCLES  = 64;
  localparam int BRANCH_WAIT    = 32;
  localparam int LOAD_ROUNDS    = 6;
  localparam int DELAY_MIN      = 1;
  localparam int DELAY_MAX      = 8;
  localparam int LOAD_FAULT     = 13;

  // Aimed cases
  localparam int BURST_ONE    = 0;
  localparam int BURST_TWO    = 1;
  localparam int BURST_ALL    = 2;
  localparam int AT_LIMIT     = 3;
  localparam int AT_RESERVE   = 4;
  localparam int WHOLE_WINDOW = 5;
  localparam int REFILL_LIMIT = 6;
  localparam int MISP_EXC_1   = 7;
  localparam int MISP_EXC_2   = 8;
  localparam int EXC_MISP_1   = 9;
  localparam int EXC_MISP_2   = 10;
  localparam int FULL_KILL    = 11;
  localparam int FULL_REFILL  = 12;
  localparam int EMPTY_KILL   = 13;
  localparam int REFILL_KILL  = 14;
  localparam int CASES        = 15;

  // Cycles from a branch packet to the exception kill it is aimed beside
  localparam int PAIR_LEAD [4] = '{4, 5, 2, 1};

  typedef enum int {
    HOLD,
    FREE
  } phase_e;

  typedef enum int {
    PAIR_IDLE,
    PAIR_BRANCH,
    PAIR_PICK,
    PAIR_FOLLOW,
    PAIR_FREE
  } pair_e;

  typedef enum int {
    DRAIN_FILL,
    DRAIN_KILL,
    DRAIN_REFILL,
    DRAIN_EMPTY
  } drain_e;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_state      state;
  sf_tb_exec       units;
  sf_tb_apb        apb;

  string           scenario;
  bit              enabled;
  int              expect_count;
  int              hold_cycles;
  int              free_cycles;
  int              target;
  int              neighbour;
  int              limit   [NUM_THREADS];
  int              reserve [NUM_THREADS];

  // Entries and segments held
  int              owner     [int];
  int              entry_of  [int];
  int              seg_users [int];
  int              seg_owner [int];
  int              segments  [NUM_THREADS];
  int              prior     [NUM_THREADS];
  bit              armed     [NUM_THREADS];
  int              peak      [NUM_THREADS];
  int              total_peak;

  // Occupancy reads
  sf_tb_apb_xfer   occ_read;
  int              occ_thread;
  bit              occ_armed [NUM_THREADS];
  int              occ_max   [NUM_THREADS];
  longint          occ_reads;

  // End of the test
  bit              end_started;
  bit              end_finished;
  longint          end_start;
  sf_tb_apb_xfer   end_read [NUM_THREADS];
  bit              end_ok   [NUM_THREADS];
  int              end_value [NUM_THREADS];

  // Hold phases
  bit              started;
  phase_e          phase;
  longint          phase_start;
  longint          last_branch [NUM_THREADS];

  // Bursts at the ports
  longint          burst_last;
  longint          burst_first;
  int              burst_mask;
  int              burst_len;
  bit              burst_near;
  int              resolve_mask;
  int              resolve_mask_before;
  longint          accepted_before [NUM_THREADS];
  longint          last_take [NUM_THREADS];

  // Burst aims
  bit              aim_open;
  int              aim_kind;
  int              aim_current;
  int              aim_thread;
  int              aim_covered;
  longint          aim_last;
  longint          aims [CASES];

  // Limit aims
  bit              watch_refill;
  longint          full_since;

  // Pair rounds
  pair_e           pair_state;
  int              pair_kind;
  int              pair_delay;
  longint          pair_pick_at;
  longint          pair_release_at;
  longint          pair_round_start;
  sf_tb_op         pair_load;
  seq_t            pair_seq;
  int              load_rounds;
  longint          pair_rounds;
  int              sweep_next;
  longint          delay_seen [DELAY_MAX+1];
  longint          delay_aims [DELAY_MAX+1];
  sf_tb_op         late [$];
  longint          late_resolved;
  longint          mispredict_kill_at [NUM_THREADS];
  longint          resolved_at [NUM_THREADS][$];
  seq_t            resolved_seq [NUM_THREADS][$];

  // Drain rounds
  drain_e          drain_state;
  drain_e          drain_shown;
  int              victim;
  longint          released_at;
  bit              released_empty;
  int              first_forced;
  longint          drain_rounds;
  longint          victim_round [NUM_THREADS];

  // Results
  longint          reached [CASES];

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_exec units, sf_tb_apb apb);
    this.vif     = vif;
    this.cfg     = cfg;
    this.state   = cfg.state;
    this.units   = units;
    this.apb     = apb;
    scenario     = "";
    expect_count = 1;
    hold_cycles  = 600;
    free_cycles  = 150;
    target       = 0;
    neighbour    = 1;
    void'($value$plusargs("rob_kill=%s", scenario));
    void'($value$plusargs("expect_rob_kill=%d", expect_count));
    void'($value$plusargs("rob_kill_hold=%d", hold_cycles));
    void'($value$plusargs("rob_kill_free=%d", free_cycles));
    void'($value$plusargs("rob_kill_target=%d", target));
    void'($value$plusargs("rob_kill_neighbour=%d", neighbour));
    enabled      = scenario != "";
    end_finished = !enabled;
    if (enabled && !(scenario inside {"burst", "limit", "pair", "drain"}))
      $fatal(1, "+rob_kill=%s is not burst, limit, pair or drain", scenario);
    foreach (limit[t]) begin
      limit[t]   = ROB_SEGS;
      reserve[t] = 0;
    end
  endfunction

  function void set_partition(int tid, int segment_limit, int segment_reserve);
    limit[tid]   = segment_limit;
    reserve[tid] = segment_reserve;
  endfunction

  function void reset();
    owner.delete();
    entry_of.delete();
    seg_users.delete();
    seg_owner.delete();
    foreach (segments[t]) begin
      segments[t]        = 0;
      prior[t]          = 0;
      armed[t]           = 1'b0;
      peak[t]            = 0;
      occ_armed[t]       = 1'b0;
      occ_max[t]         = 0;
      end_read[t]        = null;
      end_ok[t]          = 1'b0;
      end_value[t]       = -1;
      last_branch[t]     = -1;
      accepted_before[t] = 0;
      last_take[t]       = -1;
      victim_round[t]    = -2;
      mispredict_kill_at[t] = -1;
      resolved_at[t].delete();
      resolved_seq[t].delete();
    end
    total_peak      = 0;
    occ_read        = null;
    occ_thread      = 0;
    occ_reads       = 0;
    end_started     = 1'b0;
    end_finished    = !enabled;
    end_start       = -1;
    started         = 1'b0;
    phase           = FREE;
    phase_start     = tb_cycle;
    burst_last      = -2;
    burst_first     = -1;
    burst_mask      = 0;
    burst_len       = 0;
    burst_near      = 1'b0;
    resolve_mask    = 0;
    resolve_mask_before = 0;
    aim_open        = 1'b0;
    aim_kind        = 0;
    aim_current     = 0;
    aim_thread      = -1;
    aim_covered     = 0;
    aim_last        = -1000;
    watch_refill    = 1'b0;
    full_since      = -1;
    pair_state      = PAIR_FREE;
    pair_kind       = 0;
    pair_delay      = DELAY_MIN;
    pair_load       = null;
    load_rounds     = 0;
    pair_rounds     = 0;
    sweep_next      = DELAY_MIN;
    late.delete();
    late_resolved   = 0;
    drain_state     = DRAIN_FILL;
    victim          = 0;
    released_at     = -1;
    released_empty  = 1'b0;
    first_forced    = 0;
    drain_rounds    = 0;
    for (int d = 0; d <= DELAY_MAX; d++) begin
      delay_seen[d] = 0;
      delay_aims[d] = 0;
    end
    for (int c = 0; c < CASES; c++) begin
      reached[c] = 0;
      aims[c]    = 0;
    end
  endfunction

  function bit done();
    return end_finished;
  endfunction

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  static function int op_key(int tid, seq_t seq);
    return tid * KEY_SPAN + int'(seq);
  endfunction

  function void claim(int tid, seq_t seq, int entry);
    int key     = op_key(tid, seq);
    int segment = entry >> SEG_SHIFT;

    if (entry_of.exists(key)) begin
      if (entry_of[key] != entry)
        tb_error($sformatf("thread %0d seq %0d issued again with ROB entry %0d, its first packet had %0d",
                           tid, seq, entry, entry_of[key]));
      return;
    end
    if (owner.exists(entry)) begin
      tb_error($sformatf("ROB entry %0d given to thread %0d seq %0d while thread %0d seq %0d holds it",
                         entry, tid, seq, owner[entry] / KEY_SPAN, owner[entry] % KEY_SPAN));
      return;
    end
    if (seg_users.exists(segment) && seg_owner[segment] != tid) begin
      tb_error($sformatf("ROB segment %0d holds ops of threads %0d and %0d", segment,
                         seg_owner[segment], tid));
      return;
    end
    owner[entry]  = key;
    entry_of[key] = entry;
    if (!seg_users.exists(segment)) begin
      seg_users[segment] = 0;
      seg_owner[segment] = tid;
      segments[tid]++;
    end
    seg_users[segment]++;
  endfunction

  function void release_op(int key);
    int entry;
    int segment;

    if (!entry_of.exists(key)) return;
    entry   = entry_of[key];
    segment = entry >> SEG_SHIFT;
    entry_of.delete(key);
    owner.delete(entry);
    seg_users[segment]--;
    if (seg_users[segment] == 0) begin
      seg_users.delete(segment);
      seg_owner.delete(segment);
      segments[key / KEY_SPAN]--;
    end
  endfunction

  function void release_from(int tid, seq_t kill_seq);
    int keys [$];
    foreach (entry_of[k])
      if (k / KEY_SPAN == tid && seq_at_or_after(seq_t'(k % KEY_SPAN), kill_seq)) keys.push_back(k);
    foreach (keys[i]) release_op(keys[i]);
  endfunction

  function int total();
    int sum = 0;
    foreach (segments[t]) sum += segments[t];
    return sum;
  endfunction

  function int total_before();
    int sum = 0;
    foreach (prior[t]) sum += prior[t];
    return sum;
  endfunction

  function bit live(int t);
    return t < state.mode && state.running[t] && sfm_done(t) == 0;
  endfunction

  // Packets first, then the kills and retires of the cycle. A packet killed
  // in its own port cycle is left out.
  function void follow_entries();
    for (int p = 0; p < NUM_PORTS; p++) begin
      pkt_t k = vif.is_pkt[p];
      if (!vif.is_valid[p] || int'(k.tid) >= NUM_THREADS) continue;
      if (vif.kill_valid[k.tid] && seq_at_or_after(k.seq, vif.kill_seq[k.tid])) continue;
      claim(int'(k.tid), k.seq, int'(k.rob));
    end

    foreach (segments[t]) prior[t] = segments[t];
    for (int t = 0; t < NUM_THREADS; t++)
      if (vif.kill_valid[t]) release_from(t, vif.kill_seq[t]);
    for (int w = 0; w < WIDTH; w++)
      if (vif.rt_valid[w] && int'(vif.rt[w].tid) < NUM_THREADS)
        release_op(op_key(int'(vif.rt[w].tid), vif.rt[w].seq));

    // Limits bind once the thread is under the limit that the set-up applied
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!state.config_done) continue;
      if (segments[t] <= limit[t]) armed[t] = 1'b1;
      if (armed[t] && segments[t] > peak[t]) peak[t] = segments[t];
      if (armed[t] && segments[t] > limit[t])
        tb_error($sformatf("thread %0d holds ops in %0d ROB segments, its limit is %0d", t,
                           segments[t], limit[t]));
    end
    if (total() > total_peak) total_peak = total();
  endfunction

  // ---------------------------------------------------------------------------
  // Occupancy through APB
  // ---------------------------------------------------------------------------
  function logic [11:0] occ_addr(int t);
    return 12'(sfr_thread_addr("OCC", t, 0));
  endfunction

  function void sample_occupancy();
    if (occ_read != null) begin
      int value;
      if (!occ_read.done) return;
      value = int'(occ_read.rdata);
      occ_reads++;
      if (value <= limit[occ_thread]) occ_armed[occ_thread] = 1'b1;
      if (occ_armed[occ_thread] && value > occ_max[occ_thread]) occ_max[occ_thread] = value;
      if (occ_armed[occ_thread] && value > limit[occ_thread])
        tb_error($sformatf("thread %0d: ROB occupancy reads %0d, its limit is %0d", occ_thread,
                           value, limit[occ_thread]));
      occ_read   = null;
      occ_thread = (occ_thread + 1) % state.mode;
    end
    if (!state.config_done || end_started || programs_over()) return;
    occ_read = apb.read(occ_addr(occ_thread));
  endfunction

  function bit programs_over();
    for (int t = 0; t < NUM_THREADS; t++)
      if (state.running[t] && sfm_done(t) == 0) return 1'b0;
    return 1'b1;
  endfunction

  // Once every program has retired, each thread may keep at most the segment
  // of its last retired op. The walker's releases cannot be seen, so the
  // reads go on until the count falls, within the progress bound.
  function void end_step();
    bit all_ok = 1'b1;

    if (end_finished) return;
    if (!end_started) begin
      if (!programs_over() || !state.config_done || occ_read != null) return;
      end_started = 1'b1;
      end_start   = tb_cycle;
      release_holds();
    end
    for (int t = 0; t < state.mode; t++) begin
      if (end_ok[t]) continue;
      if (end_read[t] != null && end_read[t].done) begin
        end_value[t] = int'(end_read[t].rdata);
        end_ok[t]    = end_value[t] <= 1;
        end_read[t]  = null;
      end
      if (!end_ok[t] && end_read[t] == null) end_read[t] = apb.read(occ_addr(t));
      all_ok &= end_ok[t];
    end
    if (all_ok) begin
      end_finished = 1'b1;
      return;
    end
    if (tb_cycle - end_start > 64'(PROGRESS_BOUND)) begin
      for (int t = 0; t < state.mode; t++)
        if (!end_ok[t])
          tb_error($sformatf("thread %0d: ROB occupancy reads %0d %0d cycles after the last retire, at most 1 allowed",
                             t, end_value[t], PROGRESS_BOUND));
      end_finished = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Holds and stimulus
  // ---------------------------------------------------------------------------
  function void release_holds();
    for (int t = 0; t < NUM_THREADS; t++) begin
      state.refill_hold[t] = 1'b0;
      state.hold[t]        = 1'b0;
    end
  endfunction

  // New loads of a held thread miss, and their refills wait for the release
  function void force_misses();
    foreach (units.new_loads[i]) begin
      sf_tb_op load = units.new_loads[i];
      if (state.refill_hold[load.tid] && !load.held) load.force_kind = int'(LR_MISS);
    end
  endfunction

  function bit force_branch(sf_tb_op b);
    if (b.id < 0) return 1'b0;
    return sfm_rec_mispredict(b.id) != 0 || sfm_force_mispredict(b.id) != 0;
  endfunction

  // Missed load of the thread that is its oldest op and still waits
  function sf_tb_op held_load(int t);
    foreach (units.ops[i]) begin
      sf_tb_op op = units.ops[i];
      if (op.tid == t && op.missed && !op.held && op.cls inside {OC_LOAD, OC_AMO} &&
          sfm_is_oldest(t, int'(op.seq)) != 0)
        return op;
    end
    return null;
  endfunction

  // The refill goes out with a load fault, so the thread is killed from the
  // load once it is the oldest op and complete
  function void release_faulting(sf_tb_op load, longint at);
    load.exc       = LOAD_FAULT;
    load.held      = 1'b1;
    load.refill_at = at;
  endfunction

  function void follow_branches();
    foreach (units.new_branches[i]) last_branch[units.new_branches[i].tid] = tb_cycle;
  endfunction

  function void step_phase();
    case (phase)
      HOLD: if (tb_cycle - phase_start >= 64'(hold_cycles)) begin
        phase       = FREE;
        phase_start = tb_cycle;
        release_holds();
      end
      FREE: if (tb_cycle - phase_start >= 64'(free_cycles)) begin
        phase       = HOLD;
        phase_start = tb_cycle;
        for (int t = 0; t < state.mode; t++) state.refill_hold[t] = live(t);
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units
  // ---------------------------------------------------------------------------
  function void step();
    if (!enabled) return;
    follow_entries();
    follow_branches();
    foreach (last_take[t]) if (state.accepted[t] != accepted_before[t]) last_take[t] = tb_cycle - 1;
    if (scenario == "pair") resolve_late();
    follow_resolutions();
    follow_bursts();
    follow_kills();

    if (state.config_done && !end_started) begin
      if (!started) begin
        started     = 1'b1;
        phase_start = tb_cycle;
      end
      case (scenario)
        "burst": begin
          step_phase();
          if (phase == HOLD) aim_burst();
        end
        "limit": begin
          step_phase();
          follow_refill();
          if (phase == HOLD) aim_limit();
        end
        "pair":  step_pair();
        "drain": step_drain();
        default: ;
      endcase
      force_misses();
    end

    sample_occupancy();
    end_step();
    foreach (accepted_before[t]) accepted_before[t] = state.accepted[t];
  endfunction

  // ---------------------------------------------------------------------------
  // Kills and resolutions at the ports
  // ---------------------------------------------------------------------------
  function void follow_resolutions();
    resolve_mask_before = resolve_mask;
    resolve_mask        = 0;
    for (int l = 0; l < NUM_BR_PORTS; l++) begin
      int t;
      if (!vif.br_valid[l] || !vif.br_mispredict[l]) continue;
      t = int'(vif.br_tid[l]);
      if (t >= NUM_THREADS) continue;
      resolve_mask |= 1 << t;
      resolved_at[t].push_back(tb_cycle);
      resolved_seq[t].push_back(vif.br_seq[l]);
    end
    for (int t = 0; t < NUM_THREADS; t++)
      while (resolved_at[t].size() > 0 && resolved_at[t][0] < tb_cycle - 2) begin
        void'(resolved_at[t].pop_front());
        void'(resolved_seq[t].pop_front());
      end

    // One thread resolving mispredicts in two cycles in a row, near full
    // with another thread taking ops
    if (scenario == "burst" && total() >= NEAR_FULL)
      for (int t = 0; t < state.mode; t++)
        if (resolve_mask[t] && resolve_mask_before[t] && others_took(1 << t, tb_cycle - 4))
          reached[BURST_ONE]++;
  endfunction

  // Another thread took ops at the inputs from the given cycle on
  function bit others_took(int mask, longint since);
    for (int u = 0; u < state.mode; u++)
      if (!mask[u] && last_take[u] >= since) return 1'b1;
    return 1'b0;
  endfunction

  // A burst is a run of cycles in a row with a kill in each
  function void follow_bursts();
    int mask = 0;

    for (int t = 0; t < state.mode; t++) if (vif.kill_valid[t]) mask |= 1 << t;
    if (mask != 0) begin
      if (burst_last == tb_cycle - 1) begin
        burst_mask |= mask;
        burst_len++;
      end else begin
        burst_first = tb_cycle;
        burst_mask  = mask;
        burst_len   = 1;
        burst_near  = total_before() >= NEAR_FULL;
      end
      burst_last = tb_cycle;
      return;
    end
    if (burst_len == 0 || scenario != "burst") begin
      burst_len = 0;
      return;
    end

    if (burst_len >= 2 && burst_near) begin
      int threads = $countones(burst_mask);
      bit others  = others_took(burst_mask, burst_first - 1);
      if (threads == 2 && (others || state.mode == 2)) reached[BURST_TWO]++;
      if (threads == state.mode) reached[BURST_ALL]++;
      if (threads == 1 && others) reached[BURST_ONE]++;
      if (cfg.verbose)
        $display("[tb] cycle %0d: kill burst of %0d cycles on threads %b with %0d segments held",
                 burst_first, burst_len, burst_mask[NUM_THREADS-1:0], total());
    end
    burst_len = 0;
  endfunction

  function void follow_kills();
    for (int t = 0; t < NUM_THREADS; t++) begin
      bit exception;
      bit mispredict;

      if (!vif.kill_valid[t]) continue;
      exception  = vif.trap_valid[t] && vif.trap_kind[t] == TRAP_EXC;
      mispredict = !vif.trap_valid[t] && units.mispredict_kill_at[t] == tb_cycle;

      case (scenario)
        "limit": if (t == target) limit_kill(exception);
        "pair":  if (t == target && exception) pair_kill(t);
        "drain": drain_kill(t, exception);
        default: ;
      endcase
      if (mispredict) mispredict_kill_at[t] = tb_cycle;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Burst aims
  // ---------------------------------------------------------------------------
  // A burst starts on a branch packet of any thread while the buffer is near
  // full, and goes on in the next cycles with branches of the threads that
  // the kind still needs. A cycle without one ends it. Once every thread sits
  // at its limit, or no aim was possible for a while, every thread is killed
  // from its oldest load, so that all of them fill again at once.
  function void aim_burst();
    sf_tb_op picks [$];

    if (all_at_limit()) begin
      if (full_since < 0) full_since = tb_cycle;
    end else begin
      full_since = -1;
    end
    if ((full_since >= 0 && tb_cycle - full_since >= 4 && tb_cycle - aim_last >= 16) ||
        tb_cycle - aim_last > 64'(PRIME_WAIT)) begin
      prime();
      return;
    end

    foreach (units.new_branches[i])
      if (units.new_branches[i].tid < state.mode) picks.push_back(units.new_branches[i]);
    picks.shuffle();

    if (aim_open) begin
      bit forced = 1'b0;
      aim_open = 1'b0;
      foreach (picks[i]) begin
        sf_tb_op b = picks[i];
        bit      wanted;
        case (aim_current)
          BURST_ONE: wanted = b.tid == aim_thread && !forced;
          BURST_TWO: wanted = !aim_covered[b.tid] && !forced;
          default:   wanted = !aim_covered[b.tid];
        endcase
        if (wanted && force_branch(b)) begin
          forced = 1'b1;
          aim_covered |= 1 << b.tid;
        end
      end
      if (forced && aim_current == BURST_ALL && $countones(aim_covered) < state.mode) aim_open = 1'b1;
      if (forced) aim_last = tb_cycle;
      return;
    end

    if (tb_cycle - aim_last < 64'(AIM_GAP) || total() < NEAR_FULL - 2) return;
    foreach (picks[i])
      if (force_branch(picks[i])) begin
        aim_thread  = picks[i].tid;
        aim_covered = 1 << aim_thread;
        aim_open    = 1'b1;
        aim_last    = tb_cycle;
        aim_current = aim_kind;
        aims[aim_kind]++;
        aim_kind    = (aim_kind + 1) % 3;
        if (state.mode == 2 && aim_kind == BURST_ALL) aim_kind = BURST_ONE;
        return;
      end
  endfunction

  // The refills go out a cycle apart, so that the exception kills of the
  // full buffer also come in cycles in a row
  function void prime();
    bit     any = 1'b0;
    longint at  = tb_cycle + 1;
    for (int t = 0; t < state.mode; t++) begin
      sf_tb_op load = live(t) ? held_load(t) : null;
      if (load == null) continue;
      release_faulting(load, at);
      at++;
      any = 1'b1;
    end
    if (any) aims[BURST_ALL]++;
    aim_last   = tb_cycle;
    full_since = -1;
    aim_open   = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Limit aims
  // ---------------------------------------------------------------------------
  // The target is killed at its limit or at its reserve by a mispredict of
  // one of its younger branches, or from its oldest load once it has sat at
  // its limit, while the neighbour holds its share of the pool. The kind
  // aimed least often so far goes first.
  function void aim_limit();
    sf_tb_op branch = null;
    sf_tb_op load;
    int      held = segments[target];
    bit      can_limit;
    bit      can_reserve;
    bit      can_whole;

    if (held >= limit[target]) begin
      if (full_since < 0) full_since = tb_cycle;
    end else begin
      full_since = -1;
    end
    if (tb_cycle - aim_last < 64'(AIM_GAP)) return;

    foreach (units.new_branches[i])
      if (units.new_branches[i].tid == target && units.new_branches[i].id >= 0) branch = units.new_branches[i];
    load        = held_load(target);
    can_limit   = branch != null && held >= limit[target] - 1;
    can_reserve = branch != null && reserve[target] < limit[target] &&
                  held >= reserve[target] - 1 && held <= reserve[target];
    can_whole   = load != null && full_since >= 0 && tb_cycle - full_since >= 4;

    if (can_whole && (!(can_limit || can_reserve) || aims[WHOLE_WINDOW] <= aims[AT_LIMIT])) begin
      release_faulting(load, tb_cycle + 1);
      aims[WHOLE_WINDOW]++;
      aim_last = tb_cycle;
      return;
    end
    if (can_reserve && (!can_limit || aims[AT_RESERVE] <= aims[AT_LIMIT])) begin
      if (force_branch(branch)) begin
        aims[AT_RESERVE]++;
        aim_last = tb_cycle;
      end
      return;
    end
    if (can_limit && force_branch(branch)) begin
      aims[AT_LIMIT]++;
      aim_last = tb_cycle;
    end
  endfunction

  function void limit_kill(bit exception);
    int  held_before = prior[target];
    bit  neighbour_full = prior[neighbour] >= limit[neighbour] - 1;

    if (held_before == limit[target] && neighbour_full) reached[AT_LIMIT]++;
    if (neighbour_full && (held_before == reserve[target] ||
        (held_before > reserve[target] && segments[target] <= reserve[target])))
      reached[AT_RESERVE]++;
    if (exception && held_before == limit[target]) reached[WHOLE_WINDOW]++;
    watch_refill = held_before == limit[target];
  endfunction

  // A thread killed at its limit must come back to it, or an entry was lost
  function void follow_refill();
    if (watch_refill && segments[target] == limit[target]) begin
      reached[REFILL_LIMIT]++;
      watch_refill = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pair rounds
  // ---------------------------------------------------------------------------
  // The target's oldest op is a missed load whose refill is held. A round
  // releases that refill with a fault and makes a younger branch mispredict,
  // so that the two kills of the thread land one or two cycles apart in
  // either order. The mispredict kill follows its packet by a fixed three
  // cycles, but the delay from the refill to the exception kill is the
  // engine's own. Each round assumes one, swept on even rounds and the delay
  // seen most often on odd ones, and the kill bus judges the round.
  function int next_delay();
    longint most = 0;
    int     seen = -1;
    for (int d = DELAY_MIN; d <= DELAY_MAX; d++)
      if (delay_seen[d] > most) begin
        most = delay_seen[d];
        seen = d;
      end
    if (pair_rounds % 2 == 1 && seen >= 0) return seen;
    return sweep_next;
  endfunction

  // Every fourth round aims at an exception kill in the cycle after a
  // mispredict kill, and the others at the judged kind reached least often
  function int next_kind();
    int kind = MISP_EXC_2 - MISP_EXC_1;
    if ((pair_rounds / 2) % 4 == 0) return 0;
    for (int k = EXC_MISP_1 - MISP_EXC_1; k <= EXC_MISP_2 - MISP_EXC_1; k++)
      if (reached[MISP_EXC_1 + k] < reached[MISP_EXC_1 + kind]) kind = k;
    return kind;
  endfunction

  function sf_tb_op target_branch();
    foreach (units.new_branches[i])
      if (units.new_branches[i].tid == target && units.new_branches[i].id >= 0)
        return units.new_branches[i];
    return null;
  endfunction

  function void pair_force(sf_tb_op b);
    if (b != null && force_branch(b)) late.push_back(b);
  endfunction

  function void step_pair();
    int lead = PAIR_LEAD[pair_kind];

    while (late.size() > 0 && late[0].issued + 1 < tb_cycle) void'(late.pop_front());

    case (pair_state)
      PAIR_FREE: if (tb_cycle - phase_start >= 64'(free_cycles)) begin
        pair_state  = PAIR_IDLE;
        phase_start = tb_cycle;
        load_rounds = 0;
        state.refill_hold[target] = live(target);
      end

      PAIR_IDLE: begin
        sf_tb_op load = held_load(target);
        if (load_rounds >= LOAD_ROUNDS || tb_cycle - phase_start >= 64'(hold_cycles) ||
            !live(target)) begin
          pair_state  = PAIR_FREE;
          phase_start = tb_cycle;
          state.refill_hold[target] = 1'b0;
          return;
        end
        if (load == null) return;
        pair_kind  = next_kind();
        lead       = PAIR_LEAD[pair_kind];
        pair_delay = next_delay();

        // Releasing first needs the thread still renaming, so that a branch
        // of it is on a port at the pick
        if (pair_delay > lead - 1 && last_branch[target] < tb_cycle - 2) return;
        if (pair_rounds % 2 == 0)
          sweep_next = (sweep_next >= DELAY_MAX) ? DELAY_MIN : sweep_next + 1;
        pair_load  = load;
        pair_seq   = load.seq;
        pair_round_start = tb_cycle;
        delay_aims[pair_delay]++;
        aims[MISP_EXC_1 + pair_kind]++;
        pair_rounds++;
        if (pair_delay <= lead - 1) begin
          pair_state = PAIR_BRANCH;
        end else begin
          pair_release_at = tb_cycle + 1;
          release_faulting(load, pair_release_at);
          pair_pick_at = pair_release_at + 64'(pair_delay) - 64'(lead);
          pair_state   = PAIR_PICK;
        end
      end

      PAIR_BRANCH: begin
        sf_tb_op b = target_branch();
        if (b != null) begin
          pair_force(b);
          pair_release_at = tb_cycle + 64'(lead) - 64'(pair_delay);
          release_faulting(pair_load, pair_release_at);
          pair_state = PAIR_FOLLOW;
        end else if (tb_cycle - pair_round_start > 64'(BRANCH_WAIT)) begin
          pair_release_at = tb_cycle + 1;
          release_faulting(pair_load, pair_release_at);
          pair_state = PAIR_FOLLOW;
        end
      end

      PAIR_PICK: if (tb_cycle >= pair_pick_at) begin
        pair_force(target_branch());
        pair_state = PAIR_FOLLOW;
      end

      PAIR_FOLLOW: if (tb_cycle - pair_round_start > 64'(FOLLOW_CYCLES)) begin
        load_rounds++;
        pair_state = PAIR_IDLE;
      end

      default: ;
    endcase
  endfunction

  // A forced branch killed in the cycle of its resolution is still resolved
  // there, mispredicted, which the interface allows and the engine ignores
  function void resolve_late();
    foreach (late[i]) begin
      sf_tb_op b = late[i];
      int      lane = sf_tb_exec::br_lane(b.port);
      if (b.issued + 1 != tb_cycle || lane < 0 || vif.br_valid[lane]) continue;
      if (!vif.kill_valid[b.tid] || !seq_at_or_after(b.seq, vif.kill_seq[b.tid])) continue;
      vif.br_valid[lane]      = 1'b1;
      vif.br_tid[lane]        = tid_t'(b.tid);
      vif.br_seq[lane]        = b.seq;
      vif.br_rob[lane]        = b.rob;
      vif.br_ckpt_valid[lane] = b.ckpt_valid;
      vif.br_ckpt[lane]       = b.ckpt;
      vif.br_mispredict[lane] = 1'b1;
      late_resolved++;
    end
  endfunction

  // Judged at the kill bus. The mispredict kill before the exception kill is
  // at a younger point. A mispredict resolved one cycle before or in the
  // cycle of the exception kill, of a branch that the kill removes, must
  // give no kill of its own.
  function void pair_kill(int t);
    longint gap = tb_cycle - mispredict_kill_at[t];

    if (gap == 1) reached[MISP_EXC_1]++;
    if (gap == 2) reached[MISP_EXC_2]++;
    foreach (resolved_at[t][i]) begin
      if (!seq_at_or_after(resolved_seq[t][i], vif.kill_seq[t])) continue;
      if (resolved_at[t][i] == tb_cycle - 1) reached[EXC_MISP_1]++;
      if (resolved_at[t][i] == tb_cycle) reached[EXC_MISP_2]++;
    end
    if (pair_state inside {PAIR_PICK, PAIR_FOLLOW} && vif.trap_seq[t] == pair_seq) begin
      longint delay = tb_cycle - pair_release_at;
      if (cfg.verbose)
        $display("[tb] cycle %0d: pair round kind %0d assumed delay %0d seen %0d, mispredict kill %0d cycles before",
                 tb_cycle, pair_kind, pair_delay, delay, tb_cycle - mispredict_kill_at[t]);
      if (delay >= 64'(DELAY_MIN) && delay <= 64'(DELAY_MAX)) delay_seen[int'(delay)]++;
      load_rounds++;
      pair_state = PAIR_IDLE;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drain rounds
  // ---------------------------------------------------------------------------
  // Every thread fills to its limit behind a held load, so that with limits
  // that share the pool every segment is held. One thread is then killed
  // from its oldest load and must refill exactly its own segments. The front
  // ends are then held and the buffer drains to empty, with a second thread
  // killed from its oldest load on the way, and the first branch of each
  // thread after the front ends open again is made to mispredict.
  function bit all_at_limit();
    int counted = 0;
    for (int t = 0; t < state.mode; t++) begin
      if (!live(t)) continue;
      if (segments[t] != limit[t]) return 1'b0;
      counted++;
    end
    return counted > 0;
  endfunction

  function bit all_empty();
    for (int t = 0; t < state.mode; t++)
      if (state.running[t] && sfm_in_flight(t) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // A thread killed in one round is left alone in the next, so that it
  // keeps its progress
  function int pick_victim(int first);
    for (int i = 0; i < state.mode; i++) begin
      int t = (first + i) % state.mode;
      if (live(t) && held_load(t) != null && victim_round[t] < drain_rounds - 1) return t;
    end
    return -1;
  endfunction

  function void step_drain();
    if (cfg.verbose && drain_state != drain_shown) begin
      $display("[tb] cycle %0d: drain round %0d enters %s, segments %0d", tb_cycle, drain_rounds,
               drain_state.name(), total());
      drain_shown = drain_state;
    end
    case (drain_state)
      DRAIN_FILL: begin
        if (released_at >= 0 && tb_cycle - released_at <= 64'(REFILL_WINDOW))
          foreach (units.new_branches[i]) begin
            sf_tb_op b = units.new_branches[i];
            if (b.tid < state.mode && !first_forced[b.tid] && force_branch(b)) begin
              first_forced |= 1 << b.tid;
              aims[REFILL_KILL]++;
            end
          end
        for (int t = 0; t < state.mode; t++) state.refill_hold[t] = live(t);
        if (all_at_limit()) begin
          if (full_since < 0) full_since = tb_cycle;
        end else begin
          full_since = -1;
        end
        if (full_since >= 0 && tb_cycle - full_since >= 2) begin
          victim = pick_victim(int'(drain_rounds % 64'(state.mode)));
          if (victim >= 0) begin
            victim_round[victim] = drain_rounds;
            release_faulting(held_load(victim), tb_cycle + 1);
            aims[FULL_KILL]++;
            drain_state = DRAIN_KILL;
            phase_start = tb_cycle;
            return;
          end
          start_drain();
          return;
        end
        if (tb_cycle - phase_start > 64'(FILL_BOUND)) start_drain();
      end

      DRAIN_KILL: if (tb_cycle - phase_start > 64'(FOLLOW_CYCLES)) start_drain();

      DRAIN_REFILL: begin
        if (segments[victim] == limit[victim]) begin
          if (total() == ROB_SEGS) reached[FULL_REFILL]++;
          start_drain();
        end else if (tb_cycle - phase_start > 64'(FILL_BOUND)) begin
          start_drain();
        end
      end

      DRAIN_EMPTY: begin
        if (all_empty() || tb_cycle - phase_start > 64'(DRAIN_BOUND)) begin
          released_empty = all_empty();
          released_at    = tb_cycle;
          first_forced   = 0;
          victim         = -1;
          for (int t = 0; t < NUM_THREADS; t++) state.hold[t] = 1'b0;
          drain_state = DRAIN_FILL;
          phase_start = tb_cycle + 1;
          full_since  = -1;
          drain_rounds++;
        end
      end

      default: ;
    endcase
  endfunction

  // The thread killed at the full buffer is also the one emptied by a kill,
  // so that the others keep their progress through the round
  function void start_drain();
    int second = (victim >= 0 && live(victim) && held_load(victim) != null) ? victim : -1;

    for (int t = 0; t < NUM_THREADS; t++) begin
      state.hold[t]        = t < state.mode;
      state.refill_hold[t] = 1'b0;
    end
    if (second >= 0) begin
      release_faulting(held_load(second), tb_cycle + 1);
      aims[EMPTY_KILL]++;
    end
    drain_state = DRAIN_EMPTY;
    phase_start = tb_cycle;
  endfunction

  function void drain_kill(int t, bit exception);
    if (exception && total_before() == ROB_SEGS) reached[FULL_KILL]++;
    if (drain_state == DRAIN_KILL && t == victim && exception) begin
      drain_state = DRAIN_REFILL;
      phase_start = tb_cycle;
    end
    if (exception && state.hold[t] && sfm_in_flight(t) == 0) reached[EMPTY_KILL]++;
    if (released_empty && released_at >= 0 && tb_cycle - released_at <= 64'(REFILL_WINDOW))
      reached[REFILL_KILL]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  static function string case_name(int c);
    case (c)
      BURST_ONE:    return "burst_one_thread";
      BURST_TWO:    return "burst_two_threads";
      BURST_ALL:    return "burst_all_threads";
      AT_LIMIT:     return "kill_at_limit";
      AT_RESERVE:   return "kill_at_reserve";
      WHOLE_WINDOW: return "whole_window_at_limit";
      REFILL_LIMIT: return "refill_to_limit";
      MISP_EXC_1:   return "mispredict_then_exception_1";
      MISP_EXC_2:   return "mispredict_then_exception_2";
      EXC_MISP_1:   return "exception_then_mispredict_1";
      EXC_MISP_2:   return "exception_then_mispredict_2";
      FULL_KILL:    return "kill_with_every_segment_held";
      FULL_REFILL:  return "refill_to_full";
      EMPTY_KILL:   return "kill_to_empty";
      default:      return "kill_in_refill_from_empty";
    endcase
  endfunction

  function void judged(output int cases [$]);
    cases.delete();
    case (scenario)
      "burst": cases = '{BURST_ONE, BURST_TWO, BURST_ALL};
      "limit": cases = '{AT_LIMIT, AT_RESERVE, WHOLE_WINDOW, REFILL_LIMIT};
      "pair":  cases = '{MISP_EXC_2, EXC_MISP_1, EXC_MISP_2};
      "drain": cases = '{FULL_KILL, FULL_REFILL, EMPTY_KILL, REFILL_KILL};
      default: ;
    endcase
  endfunction

  function void report();
    string build = EDGE_BUILD ? "edge" : "main";
    string line  = "";
    int    cases [$];

    if (!enabled) return;
    for (int t = 0; t < state.mode; t++)
      line = {line, $sformatf(" %0d/%0d", peak[t], limit[t])};
    $display("MEASURE %s %s rob_segments_max%s total %0d of %0d", cfg.test_name, build, line,
             total_peak, ROB_SEGS);
    line = "";
    for (int t = 0; t < state.mode; t++)
      line = {line, $sformatf(" %0d/%0d", occ_max[t], limit[t])};
    $display("MEASURE %s %s rob_occupancy_max%s reads %0d end%s", cfg.test_name, build, line,
             occ_reads, end_line());
    if (scenario == "pair") begin
      string aimed = "";
      string seen  = "";
      for (int d = DELAY_MIN; d <= DELAY_MAX; d++) begin
        aimed = {aimed, $sformatf(" %0d", delay_aims[d])};
        seen  = {seen, $sformatf(" %0d", delay_seen[d])};
      end
      $display("MEASURE %s %s exception_delays %0d..%0d aimed%s seen%s late_resolutions %0d",
               cfg.test_name, build, DELAY_MIN, DELAY_MAX, aimed, seen, late_resolved);
    end
    if (scenario == "drain")
      $display("MEASURE %s %s drain_rounds %0d", cfg.test_name, build, drain_rounds);

    // Aimed at but not judged, because the engine may delay an exception kill
    // past the cycle after another kill of the thread
    if (scenario == "pair")
      $display("MEASURE %s %s %s reached %0d aimed %0d", cfg.test_name, build,
               case_name(MISP_EXC_1), reached[MISP_EXC_1], aims[MISP_EXC_1]);

    judged(cases);
    foreach (cases[i]) begin
      int c = cases[i];
      $display("MEASURE %s %s %s reached %0d aimed %0d", cfg.test_name, build, case_name(c),
               reached[c], aims[c]);
      if (reached[c] < 64'(expect_count))
        tb_error($sformatf("%s reached %0d times, %0d needed", case_name(c), reached[c],
                           expect_count));
    end
  endfunction

  function string end_line();
    string line = "";
    for (int t = 0; t < state.mode; t++) line = {line, $sformatf(" %0d", end_value[t])};
    return line;
  endfunction

endclass
