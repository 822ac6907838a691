// =============================================================================
// sf_tb_lsq.svh : load-store queue slots, credits and grants
// =============================================================================

class sf_tb_lsq;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;

  int              ld_free;       // neither granted nor filled
  int              st_free;
  bit              ld_slot [int];
  bit              st_slot [int];
  longint          st_commit [$];
  longint          grants_ld;
  longint          grants_st;
  longint          kill_frees;

  // Grants withheld from cut_from up to cut_to
  longint          cut_from = -1;
  longint          cut_to   = -1;

  // Last cycle that ended with a free slot not granted to the engine
  longint          short_at = -1;

  // Long refill of one missed load of hold_thread at a time (+hold_thread,
  // +hold_cycles, +hold_gap), hold_gap cycles apart. The load's cancelled
  // dependents wait for the refill, however long it is held.
  int              hold_thread = -1;
  int              hold_cycles = 1000;
  int              hold_gap    = 200;
  int              hold_key;
  longint          hold_end;
  longint          hold_next;

  // Slots held per thread against the thread's limit in force. A limit
  // lowered by the set-up binds only once the thread has fallen under it.
  int              ld_held  [NUM_THREADS];
  int              st_held  [NUM_THREADS];
  int              ld_limit [NUM_THREADS];
  int              st_limit [NUM_THREADS];
  bit              ld_armed [NUM_THREADS];
  bit              st_armed [NUM_THREADS];
  int              ld_peak  [NUM_THREADS];
  int              st_peak  [NUM_THREADS];

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    void'($value$plusargs("hold_thread=%d", hold_thread));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("hold_gap=%d", hold_gap));
  endfunction

  function void reset();
    ld_free   = LD_CREDITS;
    st_free   = ST_CREDITS;
    ld_slot.delete();
    st_slot.delete();
    st_commit.delete();
    grants_ld  = 0;
    grants_st  = 0;
    kill_frees = 0;
    cut_from   = -1;
    cut_to     = -1;
    short_at   = -1;
    hold_key   = -1;
    hold_end   = -1;
    hold_next  = 0;
    foreach (ld_held[t]) begin
      ld_held[t]  = 0;
      st_held[t]  = 0;
      ld_limit[t] = -1;
      st_limit[t] = -1;
      ld_armed[t] = 1'b0;
      st_armed[t] = 1'b0;
      ld_peak[t]  = 0;
      st_peak[t]  = 0;
    end
  endfunction

  // Limits in force from now on, -1 for no check
  function void set_limits(int tid, int load_limit, int store_limit);
    ld_limit[tid] = load_limit;
    st_limit[tid] = store_limit;
    ld_armed[tid] = 1'b0;
    st_armed[tid] = 1'b0;
    arm(tid);
  endfunction

  function void arm(int tid);
    if (ld_limit[tid] >= 0 && ld_held[tid] <= ld_limit[tid]) ld_armed[tid] = 1'b1;
    if (st_limit[tid] >= 0 && st_held[tid] <= st_limit[tid]) st_armed[tid] = 1'b1;
  endfunction

  // A load slot is held from its fill to its retire or kill, and a store
  // slot from its fill to its retire, when the thread's credit count drops
  function void check_held(int tid);
    if (ld_armed[tid] && ld_held[tid] > ld_peak[tid]) ld_peak[tid] = ld_held[tid];
    if (st_armed[tid] && st_held[tid] > st_peak[tid]) st_peak[tid] = st_held[tid];
    if (ld_armed[tid] && ld_held[tid] > ld_limit[tid])
      tb_error($sformatf("thread %0d holds %0d load slots, its load credit limit is %0d", tid,
                         ld_held[tid], ld_limit[tid]));
    if (st_armed[tid] && st_held[tid] > st_limit[tid])
      tb_error($sformatf("thread %0d holds %0d store slots, its store credit limit is %0d", tid,
                         st_held[tid], st_limit[tid]));
  endfunction

  static function int key(int tid, int seq);
    return tid * 1024 + seq;
  endfunction

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  // Later packets of an op after a bank conflict use the same slot
  function void fill_load(int tid, int seq);
    if (ld_slot.exists(key(tid, seq))) return;
    sfm_credit_fill(0, tid, seq);
    ld_slot[key(tid, seq)] = 1'b1;
    ld_held[tid]++;
    check_held(tid);
  endfunction

  function void fill_store(int tid, int seq);
    if (st_slot.exists(key(tid, seq))) return;
    sfm_credit_fill(1, tid, seq);
    st_slot[key(tid, seq)] = 1'b1;
    st_held[tid]++;
    check_held(tid);
  endfunction

  function void retire(int tid, int seq, bit load, bit store);
    if (load) begin
      if (!ld_slot.exists(key(tid, seq)))
        tb_error($sformatf("load thread %0d seq %0d retired without a load slot", tid, seq));
      else begin
        ld_slot.delete(key(tid, seq));
        sfm_credit_free(0);
        ld_free++;
        ld_held[tid]--;
        arm(tid);
      end
    end
    // An atomic holds a load slot only
    if (store && !load) begin
      if (!st_slot.exists(key(tid, seq)))
        tb_error($sformatf("store thread %0d seq %0d retired without a store slot", tid, seq));
      else begin
        st_slot.delete(key(tid, seq));
        st_commit.push_back(tb_cycle + 64'($urandom_range(8, 1)));
        st_held[tid]--;
        arm(tid);
      end
    end
  endfunction

  function void kill(int tid, seq_t kseq);
    int keys [$];
    if (hold_key >= 0 && hold_key / 1024 == tid && seq_at_or_after(seq_t'(hold_key % 1024), kseq))
      end_hold();
    foreach (ld_slot[k])
      if (k / 1024 == tid && seq_at_or_after(seq_t'(k % 1024), kseq)) keys.push_back(k);
    foreach (keys[i]) begin
      ld_slot.delete(keys[i]);
      sfm_credit_free(0);
      ld_free++;
      kill_frees++;
      ld_held[tid]--;
    end
    keys.delete();
    foreach (st_slot[k])
      if (k / 1024 == tid && seq_at_or_after(seq_t'(k % 1024), kseq)) keys.push_back(k);
    foreach (keys[i]) begin
      st_slot.delete(keys[i]);
      sfm_credit_free(1);
      st_free++;
      kill_frees++;
      st_held[tid]--;
    end
    arm(tid);
  endfunction

  // ---------------------------------------------------------------------------
  // Held refills
  // ---------------------------------------------------------------------------
  // The next load of the thread answered after the gap misses, and its
  // refill is held back for hold_cycles
  function bit hold_wanted(int tid);
    return tid == hold_thread && hold_key < 0 && cfg.state.config_done && tb_cycle >= hold_next;
  endfunction

  function longint hold_load(int tid, int seq);
    hold_key = key(tid, seq);
    hold_end = tb_cycle + 64'(hold_cycles);
    return hold_end;
  endfunction

  function void end_hold();
    hold_key  = -1;
    hold_next = tb_cycle + 64'(hold_gap);
  endfunction

  // Cycles left until the held refill of the thread, -1 without one
  function longint hold_left(int tid);
    return (tid == hold_thread && hold_key >= 0) ? hold_end - tb_cycle : -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Commit and grants
  // ---------------------------------------------------------------------------
  function void step(bit count_grants);
    if (hold_key >= 0 && tb_cycle > hold_end) end_hold();
    while (st_commit.size() > 0 && st_commit[0] <= tb_cycle) begin
      void'(st_commit.pop_front());
      sfm_credit_free(1);
      st_free++;
    end

    vif.ld_grant = '0;
    vif.st_grant = '0;
    if (cut_from >= 0 && tb_cycle >= cut_from && tb_cycle < cut_to) begin
      short_at = tb_cycle;
      return;
    end
    for (int b = 0; b < 2; b++) begin
      if (ld_free > 0 && !chance(cfg.grant_hold)) begin
        vif.ld_grant[b] = 1'b1;
        if (count_grants) begin
          ld_free--;
          sfm_credit_grant(0, 1);
          grants_ld++;
        end
      end
      if (st_free > 0 && !chance(cfg.grant_hold)) begin
        vif.st_grant[b] = 1'b1;
        if (count_grants) begin
          st_free--;
          sfm_credit_grant(1, 1);
          grants_st++;
        end
      end
    end
    if (ld_free > 0 || st_free > 0) short_at = tb_cycle;
  endfunction

endclass
