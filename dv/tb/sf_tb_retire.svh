// =============================================================================
// sf_tb_retire.svh : retire, trap and kill monitor
// =============================================================================

class sf_tb_retire;

  virtual sf_tb_if vif;
  sf_tb_lsq        lsq;
  sf_tb_state      state;
  longint          last_retire;
  longint          retired;
  longint          kills;
  longint          traps;
  bit              verbose;

  function new(virtual sf_tb_if vif, sf_tb_lsq lsq, sf_tb_state state);
    this.vif   = vif;
    this.lsq   = lsq;
    this.state = state;
  endfunction

  // Counts restart with the engine, as its event counters do
  function void reset();
    last_retire = tb_cycle;
    retired     = 0;
  endfunction

  function void step();
    bit gap = 1'b0;

    // Retire lanes, a prefix
    for (int w = 0; w < WIDTH; w++) begin
      retire_t r = vif.rt[w];
      if (!vif.rt_valid[w]) begin
        gap = 1'b1;
        continue;
      end
      if (gap) tb_error($sformatf("rt_valid is not a prefix: lane %0d after an empty lane", w));
      void'(sfm_retire(int'(r.tid), int'(r.seq), int'(r.br_tag), int'(r.dst), int'(r.pdst),
                       int'(r.store), int'(r.load), int'(r.fflags)));
      lsq.retire(int'(r.tid), int'(r.seq), r.load, r.store);
      retired++;
      last_retire = tb_cycle;
      if (int'(r.tid) < NUM_THREADS) begin
        state.retired[r.tid]++;
        state.last_retire[r.tid] = tb_cycle;
      end
    end

    // Traps and kills after the retires of the cycle
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (vif.trap_valid[t]) begin
        traps++;
        if (verbose)
          $display("[tb] cycle %0d: trap thread %0d kind %0d cause %0d seq %0d", tb_cycle, t,
                   vif.trap_kind[t], vif.trap_cause[t], vif.trap_seq[t]);
        sfm_trap(t, int'(vif.trap_kind[t]), int'(vif.trap_cause[t]), int'(vif.trap_seq[t]),
                 int'(vif.trap_brtag[t]), int'(vif.kill_valid[t]), int'(vif.kill_seq[t]));
      end
      if (vif.kill_valid[t]) begin
        kills++;
        state.kills[t]++;
        if (verbose)
          $display("[tb] cycle %0d: kill thread %0d at seq %0d", tb_cycle, t, vif.kill_seq[t]);
        sfm_kill(t, int'(vif.kill_seq[t]), int'(vif.trap_valid[t]));
        lsq.kill(t, vif.kill_seq[t]);
      end
    end
  endfunction

endclass
