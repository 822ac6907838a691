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

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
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
  endfunction

  function void fill_store(int tid, int seq);
    if (st_slot.exists(key(tid, seq))) return;
    sfm_credit_fill(1, tid, seq);
    st_slot[key(tid, seq)] = 1'b1;
  endfunction

  function void retire(int tid, int seq, bit load, bit store);
    if (load) begin
      if (!ld_slot.exists(key(tid, seq)))
        tb_error($sformatf("load thread %0d seq %0d retired without a load slot", tid, seq));
      else begin
        ld_slot.delete(key(tid, seq));
        sfm_credit_free(0);
        ld_free++;
      end
    end
    // An atomic holds a load slot only
    if (store && !load) begin
      if (!st_slot.exists(key(tid, seq)))
        tb_error($sformatf("store thread %0d seq %0d retired without a store slot", tid, seq));
      else begin
        st_slot.delete(key(tid, seq));
        st_commit.push_back(tb_cycle + $urandom_range(8, 1));
      end
    end
  endfunction

  function void kill(int tid, seq_t kseq);
    int keys [$];
    foreach (ld_slot[k])
      if (k / 1024 == tid && seq_at_or_after(seq_t'(k % 1024), kseq)) keys.push_back(k);
    foreach (keys[i]) begin
      ld_slot.delete(keys[i]);
      sfm_credit_free(0);
      ld_free++;
      kill_frees++;
    end
    keys.delete();
    foreach (st_slot[k])
      if (k / 1024 == tid && seq_at_or_after(seq_t'(k % 1024), kseq)) keys.push_back(k);
    foreach (keys[i]) begin
      st_slot.delete(keys[i]);
      sfm_credit_free(1);
      st_free++;
      kill_frees++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commit and grants
  // ---------------------------------------------------------------------------
  function void step(bit count_grants);
    while (st_commit.size() > 0 && st_commit[0] <= tb_cycle) begin
      void'(st_commit.pop_front());
      sfm_credit_free(1);
      st_free++;
    end

    vif.ld_grant = '0;
    vif.st_grant = '0;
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
  endfunction

endclass
