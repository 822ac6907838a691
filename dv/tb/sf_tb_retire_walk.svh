// =============================================================================
// sf_tb_retire_walk.svh : retire width during another thread's walk
// =============================================================================

// Loads of threads 0 and 1 miss and their refills are held, so that a round
// starts with thread 0 holding a window of completed ops behind its load and
// thread 1 at its branch cap. Both refills go out in one cycle, and the
// branch of thread 1, which holds no checkpoint, is made to mispredict, so
// its kill starts a backward walk while thread 0 retires its backlog.
class sf_tb_retire_walk;

  localparam int SETTLE_CYCLES = 24;
  localparam int WINDOW        = 14;
  localparam int ROUND_LIMIT   = 2000;
  localparam int BURST_TID     = 0;
  localparam int WALK_TID      = 1;

  typedef enum int {
    ROUND_IDLE,
    ROUND_BRANCH,
    ROUND_KILL,
    ROUND_MEASURE
  } round_e;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_exec       units;

  bit              enabled;
  round_e          state;
  longint          last_accept [2];
  longint          accepted_before [2];
  longint          held_since;
  longint          released_at;
  longint          kill_at;
  seq_t            load_seq;
  seq_t            branch_seq;
  int              walk_ops;
  bit              burst_on;

  // Results
  int              rounds;
  int              window_cycles;
  int              short_cycles;
  longint          burst_retired;
  longint          burst_cycles;
  longint          window_retired;
  int              window_min;
  int              walk_ops_min;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_exec units);
    this.vif   = vif;
    this.cfg   = cfg;
    this.units = units;
    enabled    = cfg.retire_walk;
  endfunction

  function void reset();
    state          = ROUND_IDLE;
    held_since     = -1;
    rounds         = 0;
    window_cycles  = 0;
    short_cycles   = 0;
    burst_retired  = 0;
    burst_cycles   = 0;
    window_retired = 0;
    window_min     = WIDTH;
    walk_ops_min   = -1;
    foreach (last_accept[t]) begin
      last_accept[t]     = tb_cycle;
      accepted_before[t] = 0;
    end
  endfunction

  function sf_tb_op held_oldest(int tid);
    foreach (units.ops[i])
      if (units.ops[i].tid == tid && units.ops[i].held && units.ops[i].refill_at > tb_cycle &&
          sfm_is_oldest(tid, int'(units.ops[i].seq)) != 0)
        return units.ops[i];
    return null;
  endfunction

  function int retired_by(int tid);
    int count = 0;
    for (int w = 0; w < WIDTH; w++)
      if (vif.rt_valid[w] && int'(vif.rt[w].tid) == tid) count++;
    return count;
  endfunction

  function int lanes_used();
    int count = 0;
    for (int w = 0; w < WIDTH; w++) if (vif.rt_valid[w]) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units
  // ---------------------------------------------------------------------------
  function void step();
    if (!enabled || !cfg.state.config_done) return;

    for (int t = 0; t < 2; t++)
      if (cfg.state.accepted[t] != accepted_before[t]) begin
        accepted_before[t] = cfg.state.accepted[t];
        last_accept[t]     = tb_cycle;
      end

    case (state)
      ROUND_IDLE:    start_round();
      ROUND_BRANCH:  watch_branch();
      ROUND_KILL:    watch_kill();
      ROUND_MEASURE: measure_cycle();
      default: ;
    endcase
  endfunction

  function void start_round();
    sf_tb_op burst_load = held_oldest(BURST_TID);
    sf_tb_op walk_load  = held_oldest(WALK_TID);

    if (burst_load == null && walk_load == null) begin
      held_since = -1;
      return;
    end

    // Thread 0 runs more loops than thread 1, because it starts before the
    // set-up ends, and its last loads go out once thread 1 has finished
    if (walk_load == null && sfm_fe_remaining(WALK_TID) == 0) begin
      burst_load.refill_at = tb_cycle + 1;
      return;
    end
    if (held_since < 0) held_since = tb_cycle;
    if (tb_cycle - held_since > 64'(ROUND_LIMIT)) begin
      tb_error($sformatf("retire walk round %0d never lined up, thread 0 %s, thread 1 %s",
                         rounds, burst_load == null ? "free" : "held",
                         walk_load == null ? "free" : "held"));
      if (burst_load != null) burst_load.refill_at = tb_cycle + 1;
      if (walk_load != null) walk_load.refill_at = tb_cycle + 1;
      held_since = -1;
      return;
    end
    if (burst_load == null || walk_load == null) return;
    if (tb_cycle - last_accept[BURST_TID] < 64'(SETTLE_CYCLES) ||
        tb_cycle - last_accept[WALK_TID] < 64'(SETTLE_CYCLES))
      return;

    // Ops of thread 1 past its load and branch, all renamed by now
    walk_ops = sfm_in_flight(WALK_TID) - 2;
    load_seq = walk_load.seq;
    burst_load.refill_at = tb_cycle + 1;
    walk_load.refill_at  = tb_cycle + 1;
    released_at = tb_cycle + 1;
    held_since  = -1;
    burst_on    = 1'b0;
    state       = ROUND_BRANCH;
  endfunction

  // The first branch of thread 1 after its load mispredicts
  function void watch_branch();
    foreach (units.new_branches[i]) begin
      sf_tb_op b = units.new_branches[i];
      if (b.tid != WALK_TID || b.id < 0 || !seq_at_or_after(b.seq, load_seq)) continue;
      if (b.ckpt_valid)
        tb_error($sformatf("thread 1 branch seq %0d holds checkpoint %0d under a limit of zero",
                           b.seq, b.ckpt));
      if (sfm_force_mispredict(b.id) == 0)
        tb_error($sformatf("thread 1 branch seq %0d cannot be made to mispredict", b.seq));
      branch_seq = b.seq;
      state      = ROUND_KILL;
      return;
    end
    if (tb_cycle - released_at > 64'(ROUND_LIMIT)) begin
      tb_error("thread 1 issued no branch after its load");
      state = ROUND_IDLE;
    end
    count_burst();
  endfunction

  function void watch_kill();
    count_burst();
    if (!vif.kill_valid[WALK_TID]) begin
      if (tb_cycle - released_at > 64'(ROUND_LIMIT)) begin
        tb_error($sformatf("no kill of thread 1 after its branch seq %0d", branch_seq));
        state = ROUND_IDLE;
      end
      return;
    end
    if (vif.kill_seq[WALK_TID] != seq_t'(branch_seq + 1'b1))
      tb_error($sformatf("thread 1 killed at seq %0d, its branch is seq %0d",
                         vif.kill_seq[WALK_TID], branch_seq));
    if (walk_ops_min < 0 || walk_ops < walk_ops_min) walk_ops_min = walk_ops;
    kill_at = tb_cycle;
    state   = ROUND_MEASURE;
  endfunction

  // Thread 0 retires its backlog before the kill as well
  function void count_burst();
    int count = retired_by(BURST_TID);
    if (count == 0 && !burst_on) return;
    burst_on = 1'b1;
    burst_retired += 64'(count);
    burst_cycles++;
  endfunction

  function void measure_cycle();
    int used  = lanes_used();
    int burst = retired_by(BURST_TID);

    window_cycles++;
    window_retired += 64'(burst);
    if (burst < window_min) window_min = burst;
    if (used < WIDTH) begin
      short_cycles++;
      if (short_cycles <= 10)
        tb_error($sformatf("%0d cycles after the kill of thread 1, %0d of %0d retire lanes used, thread 0 retires %0d with its backlog complete",
                           tb_cycle - kill_at, used, WIDTH, burst));
    end
    if (tb_cycle - kill_at < 64'(WINDOW)) return;
    rounds++;
    state = ROUND_IDLE;
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report(string build);
    if (!enabled) return;
    $display("MEASURE %s %s retire_walk_rounds %0d walked_ops_min %0d", cfg.test_name, build,
             rounds, walk_ops_min);
    $display("MEASURE %s %s retire_walk_window_cycles %0d short_cycles %0d", cfg.test_name,
             build, window_cycles, short_cycles);
    $display("MEASURE %s %s retire_walk_thread0_per_cycle %.2f min %0d before_kill %.2f width %0d",
             cfg.test_name, build,
             window_cycles > 0 ? real'(window_retired) / real'(window_cycles) : 0.0,
             window_min, burst_cycles > 0 ? real'(burst_retired) / real'(burst_cycles) : 0.0,
             WIDTH);
    if (rounds < cfg.expect_rounds)
      tb_error($sformatf("%0d retire walk rounds measured, %0d needed", rounds,
                         cfg.expect_rounds));
  endfunction

endclass
