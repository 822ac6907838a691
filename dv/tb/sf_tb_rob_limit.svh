// =============================================================================
// sf_tb_rob_limit.svh : ROB segments held at mispredict kills
// =============================================================================

// The segment of an op is its ROB entry number shifted right by three. Only
// ops seen on an issue port show their entry, so the segments counted for a
// thread are a lower bound of those it holds. A thread counted at its limit
// is therefore at its limit, and one counted above it has passed it.
class sf_tb_rob_limit;

  localparam int SEG_SHIFT = 3;
  localparam int KEY_SPAN  = 1024;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_exec       units;

  bit              enabled;
  int              expect_kills;
  int              limit   [NUM_THREADS];
  bit              armed   [NUM_THREADS];
  int              segment_of [int];        // thread and sequence number to segment
  int              users      [int];        // thread and segment to live ops in it
  int              segments   [NUM_THREADS];

  // Results
  int              peak             [NUM_THREADS];
  longint          mispredict_kills [NUM_THREADS];
  longint          full_kills       [NUM_THREADS];
  longint          limit_kills      [NUM_THREADS];
  longint          limit_walks      [NUM_THREADS];

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_exec units);
    this.vif     = vif;
    this.cfg     = cfg;
    this.units   = units;
    expect_kills = 0;
    void'($value$plusargs("expect_limit_kills=%d", expect_kills));
    enabled      = expect_kills > 0;
    foreach (limit[t]) limit[t] = -1;
  endfunction

  function void set_limit(int tid, int segment_limit);
    limit[tid] = segment_limit;
  endfunction

  function void reset();
    segment_of.delete();
    users.delete();
    foreach (segments[t]) begin
      segments[t]         = 0;
      armed[t]            = 1'b0;
      peak[t]             = 0;
      mispredict_kills[t] = 0;
      full_kills[t]       = 0;
      limit_kills[t]      = 0;
      limit_walks[t]      = 0;
    end
  endfunction

  static function int op_key(int tid, seq_t seq);
    return tid * KEY_SPAN + int'(seq);
  endfunction

  static function int segment_key(int tid, int segment);
    return tid * KEY_SPAN + segment;
  endfunction

  // ---------------------------------------------------------------------------
  // Live ops and their segments
  // ---------------------------------------------------------------------------
  function void add(int tid, seq_t seq, int segment);
    int key = op_key(tid, seq);
    if (segment_of.exists(key)) begin
      if (segment_of[key] == segment) return;
      remove(tid, seq);
    end
    segment_of[key] = segment;
    if (!users.exists(segment_key(tid, segment))) begin
      users[segment_key(tid, segment)] = 0;
      segments[tid]++;
    end
    users[segment_key(tid, segment)]++;
  endfunction

  function void remove(int tid, seq_t seq);
    int key = op_key(tid, seq);
    int seg_key;
    if (!segment_of.exists(key)) return;
    seg_key = segment_key(tid, segment_of[key]);
    segment_of.delete(key);
    users[seg_key]--;
    if (users[seg_key] == 0) begin
      users.delete(seg_key);
      segments[tid]--;
    end
  endfunction

  function void remove_from(int tid, seq_t kill_seq);
    int keys [$];
    foreach (segment_of[k])
      if (k / KEY_SPAN == tid && seq_at_or_after(seq_t'(k % KEY_SPAN), kill_seq)) keys.push_back(k);
    foreach (keys[i]) remove(tid, seq_t'(keys[i] % KEY_SPAN));
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, before the execution units take their new packets
  // ---------------------------------------------------------------------------
  function void step();
    if (!enabled) return;

    for (int p = 0; p < NUM_PORTS; p++) begin
      pkt_t k = vif.is_pkt[p];
      if (!vif.is_valid[p] || int'(k.tid) >= NUM_THREADS) continue;
      if (vif.kill_valid[k.tid] && seq_at_or_after(k.seq, vif.kill_seq[k.tid])) continue;
      add(int'(k.tid), k.seq, int'(k.rob) >> SEG_SHIFT);
    end

    // A mispredict kill is due two cycles after its resolution. The thread
    // counts at its limit when the ops older than the kill point still fill
    // it, so that its tail segment stays open across the kill.
    for (int t = 0; t < NUM_THREADS; t++) begin
      bit mispredict;
      if (!vif.kill_valid[t]) continue;
      mispredict = cfg.state.config_done && units.mispredict_kill_at[t] == tb_cycle;
      if (mispredict) begin
        mispredict_kills[t]++;
        if (limit[t] >= 0 && segments[t] >= limit[t]) full_kills[t]++;
      end
      remove_from(t, vif.kill_seq[t]);
      if (mispredict && limit[t] >= 0 && segments[t] >= limit[t]) begin
        limit_kills[t]++;
        if (!units.mispredict_kill_ckpt[t]) limit_walks[t]++;
        if (cfg.verbose)
          $display("[tb] cycle %0d: mispredict kill of thread %0d at seq %0d keeps %0d segments",
                   tb_cycle, t, vif.kill_seq[t], segments[t]);
      end
    end

    for (int w = 0; w < WIDTH; w++)
      if (vif.rt_valid[w] && int'(vif.rt[w].tid) < NUM_THREADS)
        remove(int'(vif.rt[w].tid), vif.rt[w].seq);

    // Segments against the limit in force, once the set-up has applied it
    // and the thread has fallen under it
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!cfg.state.config_done || limit[t] < 0) continue;
      if (segments[t] <= limit[t]) armed[t] = 1'b1;
      if (armed[t] && segments[t] > peak[t]) peak[t] = segments[t];
      if (armed[t] && segments[t] > limit[t])
        tb_error($sformatf("thread %0d holds ops in %0d ROB segments, its limit is %0d", t,
                           segments[t], limit[t]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report();
    string  build = EDGE_BUILD ? "edge" : "main";
    longint total = 0;

    if (!enabled) return;
    for (int t = 0; t < cfg.state.mode; t++) begin
      $display("MEASURE %s %s thread%0d_rob_segments_max %0d of limit %0d mispredict_kills %0d at_limit %0d kept_at_limit %0d walked %0d",
               cfg.test_name, build, t, peak[t], limit[t], mispredict_kills[t], full_kills[t],
               limit_kills[t], limit_walks[t]);
      total += limit_kills[t];
    end
    if (total < 64'(expect_kills))
      tb_error($sformatf("%0d mispredict kills left a thread at its ROB limit, %0d needed", total,
                         expect_kills));
  endfunction

endclass
