// =============================================================================
// sf_tb_replay_count.svh : replayed counter after full cancel cycles
// =============================================================================

// Each round of replay_burst loads x3 and issues the ops that read it on
// every port in the load's speculative wakeup. The load is made to miss, so
// the shadow kill drops them all in one cycle. At the end the replayed
// counter of the thread must equal the reissues that the reissue monitor
// counted at the ports.
class sf_tb_replay_count;

  localparam int TID           = 0;
  localparam int LOAD_DST      = 'h43;       // x3, valid and integer
  localparam int CANCEL_DELAY  = 4;         // port cycle of the load to its shadow kill
  localparam int FULL_CANCELS  = 8;
  localparam int READ_DELAY    = 20;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_exec       units;
  sf_tb_apb        apb;
  sf_tb_replay_mon replay_mon;

  bit              enabled;
  longint          cancel_at [$];
  sf_tb_apb_xfer   counter_read;

  // Results
  int              loads_missed;
  int              round_cancels [$];
  int              cancels_max;
  int              full_rounds;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_exec units, sf_tb_apb apb,
               sf_tb_replay_mon replay_mon);
    this.vif        = vif;
    this.cfg        = cfg;
    this.units      = units;
    this.apb        = apb;
    this.replay_mon = replay_mon;
    enabled         = $test$plusargs("replay_count");
  endfunction

  function void reset();
    cancel_at.delete();
    counter_read = null;
    loads_missed = 0;
    round_cancels.delete();
    cancels_max  = 0;
    full_rounds  = 0;
  endfunction

  function int dropped_now();
    int count = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pkt_t k = vif.is_pkt[p];
      if (!vif.is_valid[p] || int'(k.tid) != TID) continue;
      if (vif.kill_valid[TID] && seq_at_or_after(k.seq, vif.kill_seq[TID])) continue;
      if ((k.shadow & vif.skill_mask) != '0) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units and the reissue monitor
  // ---------------------------------------------------------------------------
  function void step();
    int dropped;

    if (!enabled) return;

    // First packet of each load of x3 misses
    foreach (units.new_loads[i]) begin
      sf_tb_op op = units.new_loads[i];
      int      cls, dst;
      if (op.tid != TID || op.id < 0 || sfm_rec_replay(op.id) != 0) continue;
      if (sfm_op_uop(TID, int'(op.seq), cls, dst) == 0 || cls != int'(OC_LOAD) || dst != LOAD_DST)
        continue;
      op.force_kind = int'(LR_MISS);
      loads_missed++;
      cancel_at.push_back(op.issued + 64'(CANCEL_DELAY));
    end

    dropped = dropped_now();
    if (dropped > cancels_max) cancels_max = dropped;
    while (cancel_at.size() > 0 && cancel_at[0] <= tb_cycle) begin
      if (cancel_at.pop_front() == tb_cycle) begin
        round_cancels.push_back(dropped);
        if (dropped >= FULL_CANCELS) full_rounds++;
      end
    end

    if (counter_read == null && sfm_done(TID) != 0 &&
        tb_cycle - cfg.state.last_retire[TID] >= 64'(READ_DELAY))
      counter_read = apb.read(12'(sfr_thread_addr("COUNTER", TID, sfr_const("CNT_REPLAYED"))));
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report(string build);
    string line = "";

    if (!enabled) return;
    foreach (round_cancels[i]) line = {line, $sformatf(" %0d", round_cancels[i])};
    $display("MEASURE %s %s replay_count_loads_missed %0d cancels_per_round%s most_in_a_cycle %0d",
             cfg.test_name, build, loads_missed, line, cancels_max);
    if (full_rounds < cfg.expect_rounds || full_rounds == 0)
      tb_error($sformatf("%0d rounds cancelled %0d or more packets in one cycle, %0d needed",
                         full_rounds, FULL_CANCELS, cfg.expect_rounds > 0 ? cfg.expect_rounds : 1));

    if (counter_read == null || !counter_read.done) begin
      tb_error($sformatf("the replayed counter of thread %0d was never read", TID));
      return;
    end
    $display("MEASURE %s %s replay_count_thread%0d counter %0d reissues %0d cancels %0d",
             cfg.test_name, build, TID, counter_read.rdata, replay_mon.reissues_of[TID],
             replay_mon.cancels_of[TID]);
    if (64'(counter_read.rdata) != replay_mon.reissues_of[TID])
      tb_error($sformatf("the replayed counter of thread %0d reads %0d, %0d cancelled packets were issued again",
                         TID, counter_read.rdata, replay_mon.reissues_of[TID]));
  endfunction

endclass
