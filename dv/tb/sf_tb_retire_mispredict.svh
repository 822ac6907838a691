// =============================================================================
// sf_tb_retire_mispredict.svh : retire width after a mispredicted branch
// =============================================================================

// Each round of retire_mispredict holds a divide, WIDTH-1 ALU ops and a
// branch, which is made to mispredict. The new path completes behind the
// divide, so once the divide retires the branch and the new path are all
// ready. An op counts as ready when it completed no later than the divide,
// which has retired by then, and every retire cycle of the thread must fill
// all lanes until fewer than WIDTH ready ops are left.
class sf_tb_retire_mispredict;

  localparam int TID          = 0;
  localparam int DIVIDE_LAT   = DIV_LAT_MAX;
  localparam int KILL_LIMIT   = 8;
  localparam int DIVIDE_LIMIT = 400;
  localparam int RUN_LIMIT    = 512;

  typedef enum int {
    ROUND_BRANCH,
    ROUND_KILL,
    ROUND_DIVIDE,
    ROUND_RETIRE,
    ROUND_BURST
  } round_e;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_exec       units;

  bit              enabled;
  round_e          state;
  longint          since;
  seq_t            branch_seq;
  seq_t            divide_seq;
  longint          divide_done;
  bit              first_after;

  // Completions of the thread at the pins, by sequence number
  longint          done_at [int];
  int              parts   [int];
  seq_t            rob_seq [int];
  int              divide_lat [int];
  bit              retire_known;
  seq_t            next_seq;

  // Results
  int              rounds;
  int              reached;
  int              burst_cycles;
  int              short_cycles;
  int              new_path_min;
  int              new_path_max;
  int              lat_seen;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_exec units);
    this.vif   = vif;
    this.cfg   = cfg;
    this.units = units;
    enabled    = $test$plusargs("retire_mispredict");
  endfunction

  function void reset();
    state        = ROUND_BRANCH;
    since        = tb_cycle;
    done_at.delete();
    parts.delete();
    rob_seq.delete();
    divide_lat.delete();
    retire_known = 1'b0;
    rounds       = 0;
    reached      = 0;
    burst_cycles = 0;
    short_cycles = 0;
    new_path_min = -1;
    new_path_max = -1;
    lat_seen     = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Completions at the pins
  // ---------------------------------------------------------------------------
  // A main build store completes with both halves. Atomics and excepting
  // ops are never counted as ready.
  function int parts_needed(seq_t seq);
    int cls, dst;
    if (sfm_op_uop(TID, int'(seq), cls, dst) == 0) return 0;
    if (cls == int'(OC_AMO)) return 0;
    return (cls == int'(OC_STORE) && !EDGE_BUILD) ? 2 : 1;
  endfunction

  function void complete(seq_t seq, bit exc);
    int need = parts_needed(seq);
    if (exc || need == 0) return;
    parts[int'(seq)] = parts.exists(int'(seq)) ? parts[int'(seq)] + 1 : 1;
    if (parts[int'(seq)] >= need && !done_at.exists(int'(seq))) done_at[int'(seq)] = tb_cycle;
  endfunction

  function void complete_rob(rob_id_t rob, bit exc);
    if (rob_seq.exists(int'(rob))) complete(rob_seq[int'(rob)], exc);
  endfunction

  function void follow_pins();
    int keys [$];

    if (vif.kill_valid[TID]) begin
      foreach (done_at[s]) if (seq_at_or_after(seq_t'(s), vif.kill_seq[TID])) keys.push_back(s);
      foreach (parts[s]) if (seq_at_or_after(seq_t'(s), vif.kill_seq[TID])) keys.push_back(s);
      foreach (keys[i]) begin
        done_at.delete(keys[i]);
        parts.delete(keys[i]);
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      pkt_t k = vif.is_pkt[p];
      if (!vif.is_valid[p] || int'(k.tid) != TID || (k.shadow & vif.skill_mask) != '0) continue;
      if (vif.kill_valid[TID] && seq_at_or_after(k.seq, vif.kill_seq[TID])) continue;
      rob_seq[int'(k.rob)] = k.seq;
    end

    // Inputs the execution units drive in this cycle
    for (int p = 0; p < NUM_PORTS; p++)
      if (vif.wb_valid[p] && int'(vif.wb_tid[p]) == TID) complete_rob(vif.wb_rob[p], vif.wb_exc[p]);
    for (int l = 0; l < NUM_BR_PORTS; l++)
      if (vif.br_valid[l] && int'(vif.br_tid[l]) == TID) complete(vif.br_seq[l], 1'b0);
    for (int l = 0; l < NUM_LD_PORTS; l++) begin
      if (vif.ld_resp_valid[l] && vif.ld_resp_kind[l] == LR_HIT && int'(vif.ld_resp_tid[l]) == TID)
        complete_rob(vif.ld_resp_rob[l], vif.ld_resp_exc[l]);
      if (vif.refill_valid[l] && int'(vif.refill_tid[l]) == TID)
        complete_rob(vif.refill_rob[l], vif.refill_exc[l]);
    end

    if (vif.div_acc && units.div_busy != null && units.div_busy.tid == TID)
      divide_lat[int'(units.div_busy.seq)] = int'(vif.div_acc_lat);
  endfunction

  // Ops from the oldest unretired one on that completed by the given cycle
  function int ready_run(longint by);
    int   count = 0;
    seq_t s     = next_seq;
    while (count < RUN_LIMIT && done_at.exists(int'(s)) && done_at[int'(s)] <= by) begin
      count++;
      s = s + 1'b1;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units
  // ---------------------------------------------------------------------------
  function void step();
    int   ready = 0;
    int   retired = 0;
    bit   divide_retired = 1'b0;

    if (!enabled) return;

    // Ready ops ahead of this cycle's retire
    if (state inside {ROUND_RETIRE, ROUND_BURST} && retire_known) ready = ready_run(divide_done);

    for (int w = 0; w < WIDTH; w++) begin
      retire_t r = vif.rt[w];
      if (!vif.rt_valid[w] || int'(r.tid) != TID) continue;
      retired++;
      if (state == ROUND_RETIRE && r.seq == divide_seq) divide_retired = 1'b1;
      done_at.delete(int'(r.seq));
      parts.delete(int'(r.seq));
      retire_known = 1'b1;
      next_seq     = r.seq + 1'b1;
    end

    follow_pins();

    case (state)
      ROUND_BRANCH: pick_branch();
      ROUND_KILL:   watch_kill();
      ROUND_DIVIDE: watch_divide();
      ROUND_RETIRE: if (divide_retired) begin
        state       = ROUND_BURST;
        first_after = 1'b0;
        judge(ready, retired);
        first_after = 1'b1;
      end else if (tb_cycle - since > 64'(DIVIDE_LIMIT)) begin
        tb_error($sformatf("divide seq %0d completed in cycle %0d and did not retire", divide_seq,
                           divide_done));
        state = ROUND_BRANCH;
      end
      ROUND_BURST:  judge(ready, retired);
      default: ;
    endcase
  endfunction

  // The branch WIDTH ops after a divide mispredicts
  function void pick_branch();
    foreach (units.new_branches[i]) begin
      sf_tb_op b = units.new_branches[i];
      int      cls, dst;
      if (b.tid != TID || b.id < 0) continue;
      if (sfm_op_uop(TID, int'(b.seq) - WIDTH, cls, dst) == 0 || cls != int'(OC_DIV)) continue;
      if (sfm_force_mispredict(b.id) == 0) begin
        tb_error($sformatf("branch seq %0d cannot be made to mispredict", b.seq));
        continue;
      end
      branch_seq = b.seq;
      divide_seq = b.seq - seq_t'(WIDTH);
      since      = tb_cycle;
      state      = ROUND_KILL;
      if (cfg.verbose)
        $display("[tb] cycle %0d: branch seq %0d after divide seq %0d made to mispredict",
                 tb_cycle, branch_seq, divide_seq);
      return;
    end
  endfunction

  function void watch_kill();
    if (!vif.kill_valid[TID]) begin
      if (tb_cycle - since > 64'(KILL_LIMIT)) begin
        tb_error($sformatf("no kill after the mispredicted branch seq %0d", branch_seq));
        state = ROUND_BRANCH;
      end
      return;
    end
    if (vif.kill_seq[TID] != branch_seq + 1'b1) begin
      tb_error($sformatf("thread %0d killed at seq %0d, its mispredicted branch is seq %0d", TID,
                         vif.kill_seq[TID], branch_seq));
      state = ROUND_BRANCH;
      return;
    end
    since = tb_cycle;
    state = ROUND_DIVIDE;
  endfunction

  function void watch_divide();
    int   count = 0;
    seq_t s     = branch_seq + 1'b1;

    if (!done_at.exists(int'(divide_seq))) begin
      if (tb_cycle - since > 64'(DIVIDE_LIMIT)) begin
        tb_error($sformatf("divide seq %0d did not complete", divide_seq));
        state = ROUND_BRANCH;
      end
      return;
    end
    divide_done = done_at[int'(divide_seq)];
    if (!divide_lat.exists(int'(divide_seq)))
      tb_error($sformatf("divide seq %0d completed with no accept seen", divide_seq));
    else begin
      lat_seen = divide_lat[int'(divide_seq)];
      if (lat_seen != DIVIDE_LAT)
        tb_error($sformatf("divide seq %0d was accepted with latency %0d, the program needs %0d",
                           divide_seq, lat_seen, DIVIDE_LAT));
    end

    // New-path ops that completed ahead of the divide
    while (count < RUN_LIMIT && done_at.exists(int'(s)) && done_at[int'(s)] <= divide_done) begin
      count++;
      s = s + 1'b1;
    end
    if (new_path_min < 0 || count < new_path_min) new_path_min = count;
    if (count > new_path_max) new_path_max = count;
    since = tb_cycle;
    state = ROUND_RETIRE;
  endfunction

  function void judge(int ready, int retired);
    if (ready >= WIDTH) begin
      if (first_after) reached++;
      first_after = 1'b0;
      burst_cycles++;
      if (retired < WIDTH) begin
        short_cycles++;
        tb_error($sformatf("thread %0d retires %0d ops with %0d ready from seq %0d (divide seq %0d, branch seq %0d)",
                           TID, retired, ready, next_seq - seq_t'(retired), divide_seq,
                           branch_seq));
      end
      return;
    end
    rounds++;
    state = ROUND_BRANCH;
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report(string build);
    if (!enabled) return;
    $display("MEASURE %s %s retire_mispredict_rounds %0d reached %0d burst_cycles %0d short_cycles %0d",
             cfg.test_name, build, rounds, reached, burst_cycles, short_cycles);
    $display("MEASURE %s %s retire_mispredict_new_path_ready %0d..%0d divide_latency %0d width %0d",
             cfg.test_name, build, new_path_min, new_path_max, lat_seen, WIDTH);
    if (reached < cfg.expect_rounds || reached == 0)
      tb_error($sformatf("%0d rounds had %0d ops ready behind the branch after the divide retired, %0d needed",
                         reached, WIDTH, cfg.expect_rounds > 0 ? cfg.expect_rounds : 1));
  endfunction

endclass
