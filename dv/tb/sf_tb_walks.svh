// =============================================================================
// sf_tb_walks.svh : backward walks of mispredict kills seen at the ports
// =============================================================================

// A mispredict kill of a branch without a checkpoint walks back over the
// thread's younger entries. Every younger op that was on an issue port
// before the kill held an entry, so their count is a lower bound of the
// walk. The walk is taken as running from the second cycle after the kill
// until the first packet of the new path, which can only issue once rename
// has resumed, so the span is an upper bound.
class sf_tb_walks;

  virtual sf_tb_if vif;
  sf_tb_exec       units;

  bit              issued   [NUM_THREADS][int];
  bit              open     [NUM_THREADS];
  longint          kill_at  [NUM_THREADS];
  seq_t            kill_seq [NUM_THREADS];
  int              entries  [NUM_THREADS];
  int              dropped  [NUM_THREADS];

  // Results
  longint          kills;
  longint          walks;
  longint          entries_sum;
  int              entries_max;
  longint          span_sum;
  longint          span_max;
  longint          unrecovered;

  function new(virtual sf_tb_if vif, sf_tb_exec units);
    this.vif   = vif;
    this.units = units;
  endfunction

  function void reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      issued[t].delete();
      open[t]    = 1'b0;
      dropped[t] = 0;
    end
    kills       = 0;
    walks       = 0;
    entries_sum = 0;
    entries_max = 0;
    span_sum    = 0;
    span_max    = 0;
    unrecovered = 0;
  endfunction

  // Thread t has a walk with entries in progress in this cycle
  function bit walking(int t);
    return open[t] && tb_cycle >= kill_at[t] + 2;
  endfunction

  function int walk_entries(int t);
    return open[t] ? entries[t] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the retire monitor and before the execution units
  // ---------------------------------------------------------------------------
  function void step();

    // Packets of the cycle, and the first one of each new path
    for (int p = 0; p < NUM_PORTS; p++) begin
      int   t;
      seq_t s;
      if (!vif.is_valid[p]) continue;
      t = int'(vif.is_pkt[p].tid);
      s = vif.is_pkt[p].seq;
      if (t >= NUM_THREADS) continue;
      if (open[t] && tb_cycle > kill_at[t] && seq_at_or_after(s, kill_seq[t])) close(t);
      issued[t][int'(s)] = 1'b1;
    end

    // Retired ops leave the window
    for (int w = 0; w < WIDTH; w++)
      if (vif.rt_valid[w] && int'(vif.rt[w].tid) < NUM_THREADS)
        issued[vif.rt[w].tid].delete(int'(vif.rt[w].seq));

    // Kills, with the younger ops already issued counted as walked entries
    for (int t = 0; t < NUM_THREADS; t++) begin
      int younger [$];
      int count;
      if (!vif.kill_valid[t]) continue;
      foreach (issued[t][s])
        if (seq_at_or_after(seq_t'(s), vif.kill_seq[t])) younger.push_back(s);
      foreach (younger[i]) issued[t].delete(younger[i]);
      count      = younger.size();
      dropped[t] = count;
      if (open[t]) begin
        unrecovered++;
        open[t] = 1'b0;
      end
      if (vif.trap_valid[t] || units.mispredict_kill_at[t] != tb_cycle ||
          units.mispredict_kill_ckpt[t])
        continue;
      kills++;
      if (count == 0) continue;
      open[t]     = 1'b1;
      kill_at[t]  = tb_cycle;
      kill_seq[t] = vif.kill_seq[t];
      entries[t]  = count;
      walks++;
      entries_sum += 64'(count);
      if (count > entries_max) entries_max = count;
    end
  endfunction

  function void close(int t);
    longint span = tb_cycle - kill_at[t];
    open[t] = 1'b0;
    span_sum += span;
    if (span > span_max) span_max = span;
  endfunction

endclass
