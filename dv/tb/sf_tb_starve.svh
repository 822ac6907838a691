// =============================================================================
// sf_tb_starve.svh : worst wait of a ready thread for a rename slot
// =============================================================================

// Rename slots are not visible at the ports, so a wait is read from the
// input lanes. A cycle is a candidate when the thread is active and not
// held, its front end offers ops and in_ready is low, so its staging buffer
// holds more than a rename group. The cycle is left out when the thread is
// held by its own state. Cycles up to RECOVERY_CYCLES after its kill, or
// WALK_CYCLES after a mispredict without a checkpoint, cover its recovery.
// The model checks every op that may be the oldest staged one against
// serialization, the thread's limits in force and the load and store
// credits the engine holds beyond the unmet reserves of other threads. Limits and credits are judged with a lag,
// because the counts reach thread select through registers.
//
// The branch cap cannot be judged when the cycle is seen, because a branch
// shows whether it holds a checkpoint only when it issues. A cycle at a
// possible cap is therefore kept back until its branches have issued, and
// is left out only when the cap really held. With +judge_cap a wait at the
// cap counts like any other.
//
// A class that makes a change of thread state, limit or reserve can excuse
// the cycles after it. An excused cycle is neither counted nor ends a wait.
class sf_tb_wait_cycle;

  longint cycle;
  longint pair_a [$];
  longint pair_b [$];

endclass

class sf_tb_starve;

  localparam int RECOVERY_CYCLES = 16;
  localparam int WALK_CYCLES     = 64;
  localparam int LIMIT_LAG       = 8;
  localparam int CREDIT_LAG      = 4;
  localparam int QUEUE_LAG       = 8;
  localparam int RESOLVE_LAG     = 4;
  localparam int DEFER_LIMIT     = 4096;
  localparam int CKPT_RES        = 3;

  // Flags of the model's scan
  localparam int WAIT_SERIAL   = 1;
  localparam int WAIT_LIMIT    = 2;
  localparam int WAIT_CREDIT   = 4;
  localparam int WAIT_CAP_FULL = 8;

  // Branch states
  localparam int BR_UNKNOWN = 0;
  localparam int BR_CKPT    = 1;

  typedef enum int {
    SKIP_RECOVERY,
    SKIP_SERIAL,
    SKIP_LIMIT,
    SKIP_CREDIT,
    SKIP_CAP,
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
  sf_tb_wait_cycle deferred  [NUM_THREADS][$];
  longint          excuse_from [$];
  longint          excuse_to   [$];

  // Windows whose longest waits are reported apart
  longint          window_from [$];
  longint          window_to   [$];
  int              window_wait [NUM_THREADS];
  longint          window_judged [NUM_THREADS];

  // Counts for the report
  longint          candidates [NUM_THREADS];
  longint          judged     [NUM_THREADS];
  longint          waits      [NUM_THREADS];
  longint          skipped    [NUM_THREADS][SKIP_COUNT];

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_frontend front_end, sf_tb_lsq lsq);
    this.vif       = vif;
    this.cfg       = cfg;
    this.front_end = front_end;
    this.lsq       = lsq;
  endfunction

  function void set_limit(int tid, int res, int value);
    limit[tid][res] = value;
    sfm_set_wait_limit(tid, res, value);
    if (res == CKPT_RES) sfm_set_no_ckpt(tid, int'(value == 0));
  endfunction

  function void set_reserve(int tid, int res, int value);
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
    foreach (wait_now[t]) begin
      wait_now[t]   = 0;
      wait_max[t]   = 0;
      wait_end[t]   = -1;
      last_kill[t]  = -64'(RECOVERY_CYCLES);
      walk_until[t] = -1;
      held_until[t] = -1;
      limit_at[t]   = -64'(LIMIT_LAG) - 1;
      credit_at[t]  = -64'(CREDIT_LAG) - 1;
      deferred[t].delete();
      excuse_from.delete();
      excuse_to.delete();
      candidates[t] = 0;
      judged[t]     = 0;
      waits[t]      = 0;
      foreach (skipped[t][k]) skipped[t][k] = 0;
      window_wait[t] = 0;
      window_judged[t] = 0;
    end
    window_from.delete();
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
    for (int p = 0; p < NUM_PORTS; p++)
      if (vif.is_valid[p] && vif.is_pkt[p].cls == OC_BRANCH && int'(vif.is_pkt[p].tid) < NUM_THREADS)
        sfm_branch_ckpt(int'(vif.is_pkt[p].tid), int'(vif.is_pkt[p].seq),
                        int'(vif.is_pkt[p].ckpt_valid));

    for (int b = 0; b < NUM_BR_PORTS; b++)
      if (vif.br_valid[b] && vif.br_mispredict[b] && !vif.br_ckpt_valid[b])
        walk_until[vif.br_tid[b]] = tb_cycle + 64'(WALK_CYCLES);

    for (int t = 0; t < NUM_THREADS; t++) begin
      sf_tb_wait_cycle entry;
      int              flags;

      if (vif.kill_valid[t]) last_kill[t] = tb_cycle;
      drain(t, 1'b0);
      if (!(cfg.state.config_done && cfg.state.may_accept[t] && !cfg.state.hold[t] &&
            front_end.offered[t] > 0 && !vif.in_ready[t])) begin
        judge(t);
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
      flags = sfm_wait_scan(t, cfg.state.mode, 2 * WIDTH + 1, WIDTH, QUEUE_LAG, RESOLVE_LAG);
      if (cfg.wait_trace == t)
        $display("[tb] cycle %0d: thread %0d waits, %0d in flight, scan flags %0d, %0d branch pairs",
                 tb_cycle, t, sfm_in_flight(t), flags, sfm_cap_pairs());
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
      if ((flags & WAIT_CAP_FULL) != 0 && !cfg.judge_cap) begin
        skip(t, SKIP_CAP);
        continue;
      end

      entry = new();
      entry.cycle = tb_cycle;
      for (int k = 0; k < sfm_cap_pairs(); k++) begin
        entry.pair_a.push_back(sfm_cap_pair(k, 0));
        entry.pair_b.push_back(sfm_cap_pair(k, 1));
      end
      deferred[t].push_back(entry);
      drain(t, 1'b0);
    end
  endfunction

  function void skip(int tid, skip_e why);
    skipped[tid][why]++;
    judge(tid);
  endfunction

  // A cycle that ends a wait is judged in order, after every cycle kept
  // back before it
  function void judge(int tid);
    if (deferred[tid].size() > 0) begin
      sf_tb_wait_cycle entry = new();
      entry.cycle = -1;
      deferred[tid].push_back(entry);
      return;
    end
    count(tid, 1'b0, tb_cycle);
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

  // 1 at the cap, 0 not, -1 not known yet
  function int at_cap(sf_tb_wait_cycle entry, bit final_call);
    bit open = 1'b0;
    foreach (entry.pair_a[k]) begin
      int a = sfm_branch_state(entry.pair_a[k]);
      int b = sfm_branch_state(entry.pair_b[k]);
      if (a == BR_CKPT || b == BR_CKPT) continue;
      if ((a == BR_UNKNOWN || b == BR_UNKNOWN) && !final_call) begin
        open = 1'b1;
        continue;
      end
      return 1;
    end
    return open ? -1 : 0;
  endfunction

  // Judges the cycles kept back whose branches have shown their checkpoints
  function void drain(int tid, bit final_call);
    while (deferred[tid].size() > 0) begin
      sf_tb_wait_cycle entry = deferred[tid][0];
      int              cap;

      if (entry.cycle < 0) begin
        void'(deferred[tid].pop_front());
        count(tid, 1'b0, entry.cycle);
        continue;
      end
      cap = at_cap(entry, final_call || tb_cycle - entry.cycle > 64'(DEFER_LIMIT));
      if (cap < 0) return;
      void'(deferred[tid].pop_front());
      if (cfg.wait_trace == tid)
        $display("[tb] cycle %0d: thread %0d wait of cycle %0d judged %s", tb_cycle, tid,
                 entry.cycle, cap > 0 ? "at its branch cap" : "a wait");
      if (cap > 0 && !cfg.judge_cap) begin
        skipped[tid][SKIP_CAP]++;
        count(tid, 1'b0, entry.cycle);
      end else begin
        count(tid, 1'b1, entry.cycle);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  // A branch that never issued counts as holding no checkpoint
  function void finish();
    foreach (deferred[t]) drain(t, 1'b1);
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
      $display("MEASURE %s %s thread%0d_rename_wait_judged %0d cycles %0d waits of %0d candidates, left out recovery %0d serial %0d limit %0d credit %0d cap %0d change %0d",
               cfg.test_name, build, t, judged[t], waits[t], candidates[t],
               skipped[t][SKIP_RECOVERY], skipped[t][SKIP_SERIAL], skipped[t][SKIP_LIMIT],
               skipped[t][SKIP_CREDIT], skipped[t][SKIP_CAP], skipped[t][SKIP_CHANGE]);
  endfunction

endclass
