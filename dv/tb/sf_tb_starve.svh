// =============================================================================
// sf_tb_starve.svh : worst wait of a ready thread for a rename slot
// =============================================================================

// A slot is not shown at the ports, so a wait is read from the input lanes.
// A cycle is a candidate when the thread is active and not held, its front
// end offers ops and in_ready is low. Recovery cycles after a kill or a walk,
// and cycles in which the model finds the oldest staged op serialized, over
// a limit or short of a credit, start the count again. Limits and credits
// are judged with a lag, because the counts reach thread select through
// registers. The three cycles after a change of thread state, limit or
// reserve are neither counted nor a restart.
//
// A rise of in_ready with the thread still active and not killed means that
// staging gave up ops in the cycle before, so that cycle took a slot. Every
// candidate is therefore judged one cycle late. A cycle that took fewer slots
// than staging held leaves in_ready low and still counts, so a wait is an
// upper bound.
//
// A class that makes a change of thread state, limit or reserve can excuse
// the cycles after it. An excused cycle is neither counted nor ends a wait.
class sf_tb_starve;

  localparam int RECOVERY_CYCLES = 16;
  localparam int WALK_CYCLES     = 64;
  localparam int LIMIT_LAG       = 8;
  localparam int CREDIT_LAG      = 4;
  localparam int QUEUE_LAG       = 8;
  localparam int CHANGE_CYCLES   = 3;

  // Flags of the model's scan
  localparam int WAIT_SERIAL = 1;
  localparam int WAIT_LIMIT  = 2;
  localparam int WAIT_CREDIT = 4;

  typedef enum int {
    SKIP_RECOVERY,
    SKIP_SERIAL,
    SKIP_LIMIT,
    SKIP_CREDIT,
    SKIP_CHANGE,
    SKIP_COUNT
  } skip_e;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_frontend   front_end;
  sf_tb_lsq        lsq;

  // Limits and reserves in force, set by the class that writes them
  int              limit   [NUM_THREADS][NUM_RES];
  int              reserve [NUM_THREADS][NUM_RES];

  int              wait_now  [NUM_THREADS];
  int              wait_max  [NUM_THREADS];
  longint          wait_end  [NUM_THREADS];
  longint          last_kill [NUM_THREADS];
  longint          walk_until [NUM_THREADS];
  longint          held_until [NUM_THREADS];
  longint          limit_at  [NUM_THREADS];
  longint          credit_at [NUM_THREADS];
  longint          excuse_from [$];
  longint          excuse_to   [$];
  longint          change_at;
  bit              active_was [NUM_THREADS];
  bit              pending   [NUM_THREADS];
  longint          pending_at [NUM_THREADS];

  // Windows whose longest waits are reported apart
  longint          window_from [$];
  longint          window_to   [$];
  int              window_wait [NUM_THREADS];
  longint          window_judged [NUM_THREADS];

  // Counts for the report
  longint          candidates [NUM_THREADS];
  longint          judged     [NUM_THREADS];
  longint          waits      [NUM_THREADS];
  longint          slots_seen [NUM_THREADS];
  longint          skipped    [NUM_THREADS][SKIP_COUNT];

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_frontend front_end, sf_tb_lsq lsq);
    this.vif       = vif;
    this.cfg       = cfg;
    this.front_end = front_end;
    this.lsq       = lsq;
  endfunction

  function void set_limit(int tid, int res, int value);
    if (limit[tid][res] != value) change_at = tb_cycle;
    limit[tid][res] = value;
    sfm_set_wait_limit(tid, res, value);
  endfunction

  function void set_reserve(int tid, int res, int value);
    if (reserve[tid][res] != value) change_at = tb_cycle;
    reserve[tid][res] = value;
    sfm_set_wait_reserve(tid, res, value);
  endfunction

  // Cycles from..to of every thread
  function void excuse(longint from, longint to);
    excuse_from.push_back(from);
    excuse_to.push_back(to);
  endfunction

  function bit excused();
    while (excuse_to.size() > 0 && excuse_to[0] < tb_cycle) begin
      void'(excuse_from.pop_front());
      void'(excuse_to.pop_front());
    end
    foreach (excuse_from[i])
      if (excuse_from[i] <= tb_cycle && tb_cycle <= excuse_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  function void reset();
    change_at = -64'(CHANGE_CYCLES) - 1;
    foreach (wait_now[t]) begin
      wait_now[t]   = 0;
      wait_max[t]   = 0;
      wait_end[t]   = -1;
      last_kill[t]  = -64'(RECOVERY_CYCLES);
      walk_until[t] = -1;
      held_until[t] = -1;
      limit_at[t]   = -64'(LIMIT_LAG) - 1;
      credit_at[t]  = -64'(CREDIT_LAG) - 1;
      active_was[t] = 1'b0;
      pending[t]    = 1'b0;
      pending_at[t] = -1;
      candidates[t] = 0;
      judged[t]     = 0;
      waits[t]      = 0;
      slots_seen[t] = 0;
      foreach (skipped[t][k]) skipped[t][k] = 0;
      window_wait[t] = 0;
      window_judged[t] = 0;
    end
    window_from.delete();
    excuse_from.delete();
    excuse_to.delete();
    window_to.delete();
  endfunction

  // A walk whose end a testbench class sees is recovery up to that end,
  // however long it takes
  function void hold_recovery(int tid, longint last_cycle);
    held_until[tid] = last_cycle;
  endfunction

  function void open_window(longint from);
    window_from.push_back(from);
    window_to.push_back(64'h7fff_ffff_ffff_ffff);
  endfunction

  function void close_window(longint to);
    if (window_to.size() > 0) window_to[$] = to;
  endfunction

  function bit in_window(longint cycle);
    foreach (window_from[i])
      if (cycle >= window_from[i] && cycle <= window_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  function void step();
    for (int t = 0; t < NUM_THREADS; t++)
      if (cfg.state.may_accept[t] != active_was[t]) begin
        active_was[t] = cfg.state.may_accept[t];
        change_at     = tb_cycle;
      end

    for (int b = 0; b < NUM_BR_PORTS; b++)
      if (vif.br_valid[b] && vif.br_mispredict[b] && !vif.br_ckpt_valid[b])
        walk_until[vif.br_tid[b]] = tb_cycle + 64'(WALK_CYCLES);

    for (int t = 0; t < NUM_THREADS; t++) begin
      int flags;

      if (vif.kill_valid[t]) last_kill[t] = tb_cycle;
      settle(t);

      // Thread not ready or not seen waiting
      if (!(cfg.state.config_done && cfg.state.may_accept[t] && !cfg.state.hold[t] &&
            front_end.offered[t] > 0 && !vif.in_ready[t])) begin
        count(t, 1'b0, tb_cycle);
        continue;
      end
      candidates[t]++;

      if (excused()) begin
        skipped[t][SKIP_CHANGE]++;
        continue;
      end

      if (tb_cycle - last_kill[t] <= 64'(RECOVERY_CYCLES) || tb_cycle <= walk_until[t] ||
          tb_cycle <= held_until[t]) begin
        if (cfg.wait_trace == t)
          $display("[tb] cycle %0d: thread %0d waits in recovery, %0d in flight", tb_cycle, t,
                   sfm_in_flight(t));
        skip(t, SKIP_RECOVERY);
        continue;
      end

      // Every op that may be the oldest staged one, by a staging depth
      // between one and two groups, widened by one for the lag of in_ready
      flags = sfm_wait_scan(t, cfg.state.mode, 2 * WIDTH + 1, WIDTH, QUEUE_LAG);
      if (cfg.wait_trace == t)
        $display("[tb] cycle %0d: thread %0d waits, %0d in flight, scan flags %0d", tb_cycle, t,
                 sfm_in_flight(t), flags);
      if ((flags & WAIT_LIMIT) != 0) limit_at[t] = tb_cycle;
      if ((flags & WAIT_CREDIT) != 0) credit_at[t] = tb_cycle;
      if ((flags & WAIT_SERIAL) != 0) begin
        skip(t, SKIP_SERIAL);
        continue;
      end
      if (tb_cycle - limit_at[t] <= 64'(LIMIT_LAG)) begin
        skip(t, SKIP_LIMIT);
        continue;
      end
      if (tb_cycle - credit_at[t] <= 64'(CREDIT_LAG)) begin
        skip(t, SKIP_CREDIT);
        continue;
      end

      // Neither counted nor a restart
      if (tb_cycle - change_at <= 64'(CHANGE_CYCLES)) begin
        skipped[t][SKIP_CHANGE]++;
        continue;
      end

      pending[t]    = 1'b1;
      pending_at[t] = tb_cycle;
    end
  endfunction

  function void skip(int tid, skip_e why);
    skipped[tid][why]++;
    count(tid, 1'b0, tb_cycle);
  endfunction

  // The candidate of the cycle before, judged by whether in_ready rose
  function void settle(int tid);
    bit took_slot;

    if (!pending[tid]) return;
    pending[tid] = 1'b0;
    took_slot = vif.in_ready[tid] && cfg.state.may_accept[tid] &&
                last_kill[tid] != pending_at[tid];
    if (took_slot) slots_seen[tid]++;
    if (cfg.wait_trace == tid)
      $display("[tb] cycle %0d: thread %0d wait of cycle %0d judged %s", tb_cycle, tid,
               pending_at[tid], took_slot ? "a slot, in_ready rose" : "a wait");
    count(tid, !took_slot, pending_at[tid]);
  endfunction

  function void count(int tid, bit waiting, longint cycle);
    if (!waiting) begin
      wait_now[tid] = 0;
      return;
    end
    judged[tid]++;
    if (wait_now[tid] == 0) waits[tid]++;
    wait_now[tid]++;
    if (wait_now[tid] > wait_max[tid]) begin
      wait_max[tid] = wait_now[tid];
      wait_end[tid] = cycle;
    end
    if (in_window(cycle)) begin
      window_judged[tid]++;
      if (wait_now[tid] > window_wait[tid]) window_wait[tid] = wait_now[tid];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  // A candidate of the last cycle has no cycle after it to show a slot
  function void finish();
    foreach (pending[t]) begin
      if (!pending[t]) continue;
      pending[t] = 1'b0;
      count(t, 1'b1, pending_at[t]);
    end
  endfunction

  function int worst();
    int value = 0;
    foreach (wait_max[t]) if (wait_max[t] > value) value = wait_max[t];
    return value;
  endfunction

  // Waits against the bound in force. A run in which no thread waited half
  // the bound never reached the pressure it was set up for, so it fails.
  function void check_bound(string build, int threads, int bound);
    for (int t = 0; t < threads; t++)
      if (wait_max[t] > bound)
        tb_error($sformatf("thread %0d waited %0d cycles for a rename slot up to cycle %0d, the bound in force is %0d",
                           t, wait_max[t], wait_end[t], bound));
    $display("MEASURE %s %s starve_bound_in_force %0d rename_wait_max %0d", cfg.test_name, build,
             bound, worst());
    if (2 * worst() < bound)
      tb_error($sformatf("the longest rename wait was %0d cycles, under half the bound of %0d",
                         worst(), bound));
  endfunction

  function void report(string build, int threads);
    for (int t = 0; t < threads; t++)
      $display("MEASURE %s %s thread%0d_rename_wait_judged %0d cycles %0d waits of %0d candidates, slots seen %0d, left out recovery %0d serial %0d limit %0d credit %0d change %0d",
               cfg.test_name, build, t, judged[t], waits[t], candidates[t], slots_seen[t],
               skipped[t][SKIP_RECOVERY], skipped[t][SKIP_SERIAL], skipped[t][SKIP_LIMIT],
               skipped[t][SKIP_CREDIT], skipped[t][SKIP_CHANGE]);
  endfunction

endclass
