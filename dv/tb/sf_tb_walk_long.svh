// =============================================================================
// sf_tb_walk_long.svh : deep backward walks past open branches
// =============================================================================

// Every load of the walking thread misses and its refill is held, so the
// thread fills its ROB behind branches that wait on those loads. Once the
// thread has stopped renaming, the refill of its youngest held load goes out
// and the branch behind it is made to mispredict. The walk then reaches back
// from the youngest op on a port to that branch.
//
// The first renamed op after the kill is seen by the first of three events:
// a packet of the new path, in_ready rising again after the staging buffer
// had filled, or the renamed counter of the thread moving. Each of them comes
// at or after the rename, so the recovery time is an upper bound.
class sf_tb_walk_long;

  localparam longint SETTLE_CYCLES  = 24;
  localparam longint ROUND_LIMIT    = 3000;
  localparam longint IDLE_LIMIT     = 400;
  localparam int SEG_ENTRIES    = 8;
  localparam int KILL_NO_PICK   = 3;
  localparam int DEEP_PERMILLE  = 750;
  localparam logic [11:0] RENAMED_BASE  = 12'h800;
  localparam logic [11:0] THREAD_STRIDE = 12'h080;

  typedef enum int {
    ROUND_IDLE,
    ROUND_BRANCH,
    ROUND_KILL,
    ROUND_RECOVER
  } round_e;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_exec       units;
  sf_tb_apb        apb;
  sf_tb_starve     starve;
  sf_tb_frontend   front_end;

  bit              enabled;
  int              tid;
  int              rob_ops;
  int              ckpt_limit;
  int              bound_in_force;

  round_e          state;
  longint          accepted_before;
  longint          last_accept;
  longint          last_issue;
  longint          idle_since;
  longint          phase_at;
  seq_t            youngest;
  bit              youngest_valid;
  seq_t            oldest_load;
  seq_t            target_load;
  seq_t            branch_seq;
  int              older_open;
  int              depth;
  longint          kill_at;
  longint          settled_at;

  // Rename evidence after the kill
  int              ready_phase;
  sf_tb_apb_xfer   poll;
  longint          renamed_at_settle;

  // Older open branches of the last round, seen when they issue
  seq_t            older_from;
  seq_t            older_to;
  bit              older_watch;
  int              older_seen;
  int              older_checked;

  // Other threads around the walk
  longint          others_at_settle [NUM_THREADS];
  longint          others_at_kill   [NUM_THREADS];

  // Results
  int              rounds;
  int              deep_rounds;
  int              full_rounds;
  int              checked_targets;
  int              depth_min;
  int              depth_max;
  int              recovery_max;
  int              recovery_max_depth;
  real             cycles_per_op_max;
  longint          walk_cycles;
  longint          walk_others;
  longint          walk_own;
  longint          before_cycles;
  longint          before_others;
  longint          others_in_walks [NUM_THREADS];
  int              seen_by [3];

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_exec units, sf_tb_apb apb,
               sf_tb_starve starve, sf_tb_frontend front_end);
    this.vif       = vif;
    this.cfg       = cfg;
    this.units     = units;
    this.apb       = apb;
    this.starve    = starve;
    this.front_end = front_end;
    enabled        = cfg.walk_long;
    tid            = cfg.walk_tid;
  endfunction

  function void set_partition(int rob_segments, int checkpoints, int bound);
    rob_ops        = rob_segments * SEG_ENTRIES;
    ckpt_limit     = checkpoints;
    bound_in_force = bound;
  endfunction

  function void reset();
    state              = ROUND_IDLE;
    accepted_before    = 0;
    last_accept        = tb_cycle;
    last_issue         = tb_cycle;
    idle_since         = -1;
    youngest_valid     = 1'b0;
    poll               = null;
    older_watch        = 1'b0;
    rounds             = 0;
    deep_rounds        = 0;
    full_rounds        = 0;
    checked_targets    = 0;
    depth_min          = -1;
    depth_max          = 0;
    recovery_max       = 0;
    recovery_max_depth = 0;
    cycles_per_op_max  = 0.0;
    walk_cycles        = 0;
    walk_others        = 0;
    walk_own           = 0;
    before_cycles      = 0;
    before_others      = 0;
    foreach (others_in_walks[t]) others_in_walks[t] = 0;
    seen_by = '{0, 0, 0};
  endfunction

  // Recovery bound from the walk rate of 300 ops in 150 cycles, after the
  // cycles in which thread select picks nothing for a killed thread
  function int recovery_bound(int ops);
    return KILL_NO_PICK + (ops + 1) / 2;
  endfunction

  function int others_accepted(longint counts [NUM_THREADS]);
    int sum = 0;
    for (int t = 0; t < cfg.state.mode; t++)
      if (t != tid) sum += int'(cfg.state.accepted[t] - counts[t]);
    return sum;
  endfunction

  function void held_loads(ref sf_tb_op loads [$]);
    loads.delete();
    foreach (units.ops[i])
      if (units.ops[i].tid == tid && units.ops[i].held && units.ops[i].refill_at > tb_cycle)
        loads.push_back(units.ops[i]);
  endfunction

  function void release_all();
    sf_tb_op loads [$];
    held_loads(loads);
    foreach (loads[i]) loads[i].refill_at = tb_cycle + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units
  // ---------------------------------------------------------------------------
  function void step();
    if (!enabled || !cfg.state.config_done) return;

    if (cfg.state.accepted[tid] != accepted_before) begin
      accepted_before = cfg.state.accepted[tid];
      last_accept     = tb_cycle;
    end
    follow_packets();

    // Nothing holds the loads once the front ends are held for the drain
    if (cfg.state.hold[tid]) begin
      release_all();
      return;
    end

    case (state)
      ROUND_IDLE:    start_round();
      ROUND_BRANCH:  watch_branch();
      ROUND_KILL:    watch_kill();
      ROUND_RECOVER: watch_recovery();
      default: ;
    endcase
  endfunction

  // Youngest op of the thread on a port since its last kill
  function void follow_packets();
    if (vif.kill_valid[tid] && youngest_valid && seq_at_or_after(youngest, vif.kill_seq[tid]))
      youngest = seq_t'(vif.kill_seq[tid] - 1'b1);

    for (int p = 0; p < NUM_PORTS; p++) begin
      pkt_t k = vif.is_pkt[p];
      if (!vif.is_valid[p] || int'(k.tid) != tid) continue;
      if (vif.kill_valid[tid] && seq_at_or_after(k.seq, vif.kill_seq[tid])) continue;
      last_issue = tb_cycle;
      if (!youngest_valid || seq_at_or_after(k.seq, seq_t'(youngest + 1'b1))) begin
        youngest       = k.seq;
        youngest_valid = 1'b1;
      end
      if (older_watch && k.cls == OC_BRANCH && seq_at_or_after(k.seq, older_from) &&
          !seq_at_or_after(k.seq, older_to)) begin
        older_seen++;
        if (k.ckpt_valid) older_checked++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Round
  // ---------------------------------------------------------------------------
  function void start_round();
    sf_tb_op loads [$];
    sf_tb_op young;
    sf_tb_op old;

    held_loads(loads);
    if (loads.size() == 0) begin
      idle_since = -1;
      return;
    end
    if (idle_since < 0) idle_since = tb_cycle;

    young = loads[0];
    old   = loads[0];
    foreach (loads[i]) begin
      if (seq_at_or_after(loads[i].seq, young.seq)) young = loads[i];
      if (!seq_at_or_after(loads[i].seq, old.seq)) old = loads[i];
    end

    // A load that no later round can use, such as the last of the program
    if (tb_cycle - idle_since > IDLE_LIMIT && tb_cycle - last_accept > IDLE_LIMIT) begin
      release_all();
      idle_since = -1;
      return;
    end
    // A count read while the thread still renamed is dropped
    if (sfm_is_oldest(tid, int'(old.seq)) == 0 || tb_cycle - last_accept < SETTLE_CYCLES ||
        tb_cycle - last_issue < SETTLE_CYCLES) begin
      poll = null;
      return;
    end

    // Renamed count of the settled thread, then the release
    if (poll == null) begin
      poll       = apb.read(RENAMED_BASE + 12'(THREAD_STRIDE * tid));
      settled_at = tb_cycle;
      return;
    end
    if (!poll.done) return;
    renamed_at_settle = 64'(poll.rdata);
    poll              = null;

    close_older();
    oldest_load = old.seq;
    target_load = young.seq;
    older_open  = 0;
    foreach (loads[i]) if (loads[i] != young) older_open++;
    for (int t = 0; t < NUM_THREADS; t++) others_at_settle[t] = cfg.state.accepted[t];
    young.refill_at = tb_cycle + 1;
    phase_at        = tb_cycle;
    idle_since      = -1;
    state           = ROUND_BRANCH;
  endfunction

  // The first branch after the released load mispredicts if it holds no
  // checkpoint. One that holds a checkpoint would not walk, so the round is
  // given up.
  function void watch_branch();
    foreach (units.new_branches[i]) begin
      sf_tb_op b = units.new_branches[i];
      if (b.tid != tid || b.id < 0 || !seq_at_or_after(b.seq, target_load)) continue;
      if (b.ckpt_valid) begin
        checked_targets++;
        release_all();
        state = ROUND_IDLE;
        return;
      end
      if (sfm_force_mispredict(b.id) == 0) begin
        tb_error($sformatf("thread %0d branch seq %0d cannot be made to mispredict", tid, b.seq));
        release_all();
        state = ROUND_IDLE;
        return;
      end
      branch_seq = b.seq;
      depth      = youngest_valid ? int'(seq_t'(youngest - branch_seq)) : 0;
      phase_at   = tb_cycle;
      state      = ROUND_KILL;
      return;
    end
    if (tb_cycle - phase_at > ROUND_LIMIT) begin
      tb_error($sformatf("thread %0d issued no branch after its load seq %0d", tid, target_load));
      release_all();
      state = ROUND_IDLE;
    end
  endfunction

  function void watch_kill();
    if (!vif.kill_valid[tid]) begin
      if (tb_cycle - phase_at > ROUND_LIMIT) begin
        tb_error($sformatf("no kill of thread %0d after its branch seq %0d", tid, branch_seq));
        release_all();
        state = ROUND_IDLE;
      end
      return;
    end
    if (vif.kill_seq[tid] != seq_t'(branch_seq + 1'b1)) begin
      tb_error($sformatf("thread %0d killed at seq %0d, its mispredicted branch is seq %0d", tid,
                         vif.kill_seq[tid], branch_seq));
      release_all();
      state = ROUND_IDLE;
      return;
    end
    if (depth > rob_ops)
      tb_error($sformatf("thread %0d walks %0d ops past seq %0d, more than its ROB limit of %0d",
                         tid, depth, branch_seq, rob_ops));

    kill_at     = tb_cycle;
    ready_phase = 0;
    for (int t = 0; t < NUM_THREADS; t++) others_at_kill[t] = cfg.state.accepted[t];
    before_cycles += kill_at - settled_at;
    before_others += 64'(others_accepted(others_at_settle));
    starve.hold_recovery(tid, tb_cycle + ROUND_LIMIT);
    starve.open_window(tb_cycle);
    poll  = apb.read(RENAMED_BASE + 12'(THREAD_STRIDE * tid));
    state = ROUND_RECOVER;
  endfunction

  function void watch_recovery();
    longint seen = -1;

    // A packet of the new path
    for (int p = 0; p < NUM_PORTS; p++)
      if (vif.is_valid[p] && int'(vif.is_pkt[p].tid) == tid &&
          seq_at_or_after(vif.is_pkt[p].seq, seq_t'(branch_seq + 1'b1)) && tb_cycle > kill_at &&
          seen < 0) begin
        seen = tb_cycle;
        seen_by[0]++;
      end

    // in_ready high after the staging buffer took ops and filled
    case (ready_phase)
      0: if (tb_cycle > kill_at && vif.in_ready[tid] && front_end.offered[tid] > 0)
           ready_phase = 1;
      1: if (!vif.in_ready[tid]) ready_phase = 2;
      2: if (vif.in_ready[tid] && seen < 0) begin
           seen = tb_cycle;
           seen_by[1]++;
         end
      default: ;
    endcase

    // The renamed counter
    if (poll != null && poll.done) begin
      if (poll.rdata != 32'(renamed_at_settle) && seen < 0) begin
        seen = poll.done_cycle - 1;
        seen_by[2]++;
      end
      poll = apb.read(RENAMED_BASE + 12'(THREAD_STRIDE * tid));
    end

    if (seen < 0) begin
      if (tb_cycle - kill_at > ROUND_LIMIT) begin
        tb_error($sformatf("thread %0d renamed nothing for %0d cycles after its kill", tid,
                           ROUND_LIMIT));
        finish_round(tb_cycle);
      end
      return;
    end
    finish_round(seen);
  endfunction

  function void finish_round(longint seen);
    int    recovery = int'(seen - kill_at);
    int    bound    = recovery_bound(depth);
    int    others   = others_accepted(others_at_kill);
    int    own      = int'(cfg.state.accepted[tid] - others_at_kill[tid]);
    real   per_op   = depth > 0 ? real'(recovery) / real'(depth) : 0.0;

    starve.hold_recovery(tid, seen);
    starve.close_window(seen);
    rounds++;
    if (depth * 1000 >= rob_ops * DEEP_PERMILLE) deep_rounds++;
    if (depth_min < 0 || depth < depth_min) depth_min = depth;
    if (depth > depth_max) depth_max = depth;
    if (recovery > recovery_max) begin
      recovery_max       = recovery;
      recovery_max_depth = depth;
    end
    if (per_op > cycles_per_op_max) cycles_per_op_max = per_op;
    walk_cycles += 64'(recovery);
    walk_others += 64'(others);
    walk_own    += 64'(own);
    for (int t = 0; t < NUM_THREADS; t++)
      others_in_walks[t] += cfg.state.accepted[t] - others_at_kill[t];

    $display("MEASURE %s %s walk_round %0d depth %0d older_open %0d recovery %0d bound %0d others_renamed %0d",
             cfg.test_name, EDGE_BUILD ? "edge" : "main", rounds, depth, older_open, recovery,
             bound, others);
    if (recovery > bound)
      tb_error($sformatf("thread %0d renamed again %0d cycles after the kill of a %0d-op walk, the bound is %0d",
                         tid, recovery, depth, bound));

    // The older branches show their checkpoints once their loads are back
    older_from    = oldest_load;
    older_to      = branch_seq;
    older_seen    = 0;
    older_checked = 0;
    older_watch   = 1'b1;
    poll          = null;
    release_all();
    state = ROUND_IDLE;
  endfunction

  // Every checkpoint of the thread held by an older open branch
  function void close_older();
    if (!older_watch) return;
    older_watch = 1'b0;
    if (ckpt_limit > 0 && older_seen >= ckpt_limit && older_checked >= ckpt_limit)
      full_rounds++;
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report(string build);
    real walk_rate   = walk_cycles > 0 ? real'(walk_others) / real'(walk_cycles) : 0.0;
    real before_rate = before_cycles > 0 ? real'(before_others) / real'(before_cycles) : 0.0;
    real share       = walk_others + walk_own > 0 ?
                       real'(walk_others) / real'(walk_others + walk_own) : 0.0;

    if (!enabled) return;
    close_older();
    $display("MEASURE %s %s walk_rounds %0d deep %0d checkpoints_held_by_older %0d checked_targets %0d rob_limit_ops %0d",
             cfg.test_name, build, rounds, deep_rounds, full_rounds, checked_targets, rob_ops);
    $display("MEASURE %s %s walk_depth_min %0d max %0d", cfg.test_name, build, depth_min,
             depth_max);
    $display("MEASURE %s %s walk_recovery_max %0d at_depth %0d bound %0d cycles_per_op_max %.3f",
             cfg.test_name, build, recovery_max, recovery_max_depth,
             recovery_bound(recovery_max_depth), cycles_per_op_max);
    $display("MEASURE %s %s walk_end_seen_by packet %0d in_ready %0d renamed_counter %0d",
             cfg.test_name, build, seen_by[0], seen_by[1], seen_by[2]);
    $display("MEASURE %s %s walk_others_renamed_per_cycle %.3f before_kill %.3f share %.3f",
             cfg.test_name, build, walk_rate, before_rate, share);
    for (int t = 0; t < cfg.state.mode; t++)
      if (t != tid)
        $display("MEASURE %s %s walk_thread%0d_renamed %0d rename_wait_max %0d bound %0d judged %0d",
                 cfg.test_name, build, t, others_in_walks[t], starve.window_wait[t],
                 bound_in_force, starve.window_judged[t]);

    for (int t = 0; t < cfg.state.mode; t++)
      if (t != tid && starve.window_wait[t] > bound_in_force)
        tb_error($sformatf("thread %0d waited %0d cycles for a rename slot during a walk of thread %0d, the bound in force is %0d",
                           t, starve.window_wait[t], tid, bound_in_force));
    if (cfg.state.mode > 1 && rounds > 0 && walk_others == 0)
      tb_error($sformatf("no other thread renamed an op during the walks of thread %0d", tid));
    if (deep_rounds < cfg.expect_rounds)
      tb_error($sformatf("%0d walks reached %0d ops, %0d permille of the ROB limit of %0d, %0d needed",
                         deep_rounds, (rob_ops * DEEP_PERMILLE + 999) / 1000, DEEP_PERMILLE,
                         rob_ops, cfg.expect_rounds));
    if (ckpt_limit > 0 && full_rounds == 0)
      tb_error($sformatf("no walk of thread %0d began while older open branches held its %0d checkpoints",
                         tid, ckpt_limit));
  endfunction

endclass
