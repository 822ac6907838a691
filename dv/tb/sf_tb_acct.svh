// =============================================================================
// sf_tb_acct.svh : register accounting against the reference model
// =============================================================================

// Once every thread is drained, every physical register other than
// register 0 is either free or named by the committed map of a thread that
// is ACTIVE or PARKED, so for each register file
//
//   free + 1 + committed = INT_PREGS or FP_PREGS
//
// with committed counted once per register over those maps by the model.
// The free counts are read at FREE_IREG and FREE_FREG. The walker's release
// of killed ops cannot be seen at the ports, so after the last op has left
// the occupancies are read through APB until every one is zero, within
// the progress bound, and the free counts are read two cycles after.
class sf_tb_acct;

  localparam logic [11:0] THREAD_STATE_ADDR = 12'h024;
  localparam logic [11:0] OCC_BASE          = 12'h600;
  localparam logic [11:0] FREE_IREG_ADDR    = 12'h04C;
  localparam logic [11:0] FREE_FREG_ADDR    = 12'h050;
  localparam logic [11:0] THREAD_STRIDE     = 12'h080;
  localparam int          RES_IREG          = 1;
  localparam int          RES_FREG          = 2;
  localparam int          SETTLE_CYCLES     = 40;
  localparam int          PROGRESS_BOUND    = 3000;
  localparam int          FREE_LAG          = 2;
  localparam int          DRAIN_BOUND       = 20000;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_state      state;
  sf_tb_apb        apb;
  sf_tb_exec       units;

  // End of test
  bit              draining;
  longint          drain_from;
  longint          idle_from;
  bit              checked;
  bit              ending;
  sf_tb_apb_xfer   end_occ [NUM_THREADS][2];
  sf_tb_apb_xfer   end_state;
  longint          end_reads_at;
  longint          end_zero_at;
  sf_tb_apb_xfer   end_free [2];
  int              end_rounds;

  // Occupancy of stopped threads while the others run (+acct_watch)
  bit              watch;
  sf_tb_apb_xfer   watch_read;
  sf_tb_apb_xfer   watch_state;
  int              watch_tid;
  int              watch_res;
  int              watch_next;
  longint          watch_reads;
  longint          watch_bad;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_apb apb);
    this.vif   = vif;
    this.cfg   = cfg;
    this.state = cfg.state;
    this.apb   = apb;
    watch      = $test$plusargs("acct_watch");
  endfunction

  function void reset();
    draining     = 1'b0;
    drain_from   = -1;
    idle_from    = -1;
    checked      = 1'b0;
    ending       = 1'b0;
    end_reads_at = -1;
    end_zero_at  = -1;
    foreach (end_free[f]) end_free[f] = null;
    end_rounds   = 0;
    end_state    = null;
    foreach (end_occ[t, f]) end_occ[t][f] = null;
    watch_read   = null;
    watch_state  = null;
    watch_next   = 0;
    watch_reads  = 0;
    watch_bad    = 0;
    foreach (idle_since[t]) begin
      idle_since[t]    = -1;
      kills_base[t]    = state.kills[t];
      restarts_seen[t] = state.restarts[t];
    end
  endfunction

  function bit all_idle();
    for (int t = 0; t < NUM_THREADS; t++)
      if (sfm_in_flight(t) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  // A test that stops at the end of a window holds every front end and waits
  // until no thread has an op in flight.
  function void start_drain();
    if (draining) return;
    draining   = 1'b1;
    drain_from = tb_cycle;
    for (int t = 0; t < NUM_THREADS; t++) state.hold[t] = 1'b1;
    $display("[tb] cycle %0d: front ends held, draining for the register count", tb_cycle);
  endfunction

  function bit drained();
    if (!all_idle()) return 1'b0;
    $display("[tb] cycle %0d: drained after %0d cycles", tb_cycle, tb_cycle - drain_from);
    return 1'b1;
  endfunction

  function bit drain_expired();
    return draining && tb_cycle - drain_from > 64'(DRAIN_BOUND);
  endfunction

  // ---------------------------------------------------------------------------
  // End check
  // ---------------------------------------------------------------------------
  // Called every cycle after the verdict cycle. Reads start once every thread
  // has been idle for a while, because a release is only bounded.
  function void end_step();
    ending = 1'b1;
    if (checked) return;
    if (!all_idle()) begin
      idle_from = -1;
      return;
    end
    if (idle_from < 0) idle_from = tb_cycle;
    if (end_zero_at >= 0) begin
      if (end_free[0] == null) begin
        if (tb_cycle < end_zero_at + 64'(FREE_LAG) || !apb.idle()) return;
        end_free[0] = apb.read(FREE_IREG_ADDR);
        end_free[1] = apb.read(FREE_FREG_ADDR);
        return;
      end
      if (end_free[0].done && end_free[1].done) end_check();
      return;
    end
    if (end_reads_at < 0) begin
      if (tb_cycle - idle_from < 64'(SETTLE_CYCLES) || !apb.idle()) return;
      end_reads_at = tb_cycle;
      end_rounds++;
      end_state    = apb.read(THREAD_STATE_ADDR);
      for (int t = 0; t < NUM_THREADS; t++) begin
        end_occ[t][0] = apb.read(OCC_BASE + 12'(THREAD_STRIDE * t + 4 * RES_IREG));
        end_occ[t][1] = apb.read(OCC_BASE + 12'(THREAD_STRIDE * t + 4 * RES_FREG));
      end
      return;
    end
    foreach (end_occ[t, f]) if (!end_occ[t][f].done) return;
    if (!end_state.done) return;

    // Read again until the walker has released every killed op
    foreach (end_occ[t, f])
      if (end_occ[t][f].rdata != 0 && tb_cycle - idle_from < 64'(PROGRESS_BOUND)) begin
        end_reads_at = -1;
        return;
      end
    end_zero_at = tb_cycle;
  endfunction

  function bit end_done();
    return checked;
  endfunction

  function void end_check();
    string  build = EDGE_BUILD ? "edge" : "main";
    int     size  [2];
    int     free  [2];
    int     held  [2];
    string  line  = "";

    checked = 1'b1;
    size[0] = INT_PREGS;
    size[1] = FP_PREGS;
    free[0] = int'(end_free[0].rdata);
    free[1] = int'(end_free[1].rdata);
    for (int f = 0; f < 2; f++) held[f] = sfm_committed_regs(-1, f);

    for (int t = 0; t < NUM_THREADS; t++) begin
      line = {line, $sformatf(" t%0d %0d/%0d committed %0d/%0d", t, end_occ[t][0].rdata,
                              end_occ[t][1].rdata, sfm_committed_regs(t, 0),
                              sfm_committed_regs(t, 1))};
      for (int f = 0; f < 2; f++)
        if (end_occ[t][f].rdata != 0)
          tb_error($sformatf("thread %0d holds %0d %s registers %0d cycles after its last op left (THREAD_STATE 0x%08h, read at cycle %0d)",
                             t, end_occ[t][f].rdata, f != 0 ? "FP" : "integer",
                             end_occ[t][f].done_cycle - idle_from, end_state.rdata,
                             end_occ[t][f].done_cycle));
    end
    $display("MEASURE %s %s register_count int free %0d committed %0d of %0d fp free %0d committed %0d of %0d thread_state 0x%08h occupancy_reads %0d from_idle %0d occupancy_int/fp%s",
             cfg.test_name, build, free[0], held[0], size[0], free[1], held[1], size[1],
             end_state.rdata, end_rounds, end_zero_at - idle_from, line);
    for (int f = 0; f < 2; f++)
      if (free[f] + 1 + held[f] != size[f])
        tb_error($sformatf("%s registers: %0d free and %0d committed, with register 0 %0d of %0d",
                           f != 0 ? "FP" : "integer", free[f], held[f], free[f] + 1 + held[f],
                           size[f]));
  endfunction

  // ---------------------------------------------------------------------------
  // Idle threads hold nothing
  // ---------------------------------------------------------------------------
  // A PARKED or OFFLINE thread is drained, and so is an ACTIVE thread with
  // nothing in flight that has not been killed since it came online, from
  // a few cycles after its last retire. Each must read zero in both of its
  // register occupancies. A read counts only when the thread is still
  // drained at its end.
  localparam int IDLE_CYCLES = 4;

  longint          idle_since [NUM_THREADS];
  longint          kills_base [NUM_THREADS];
  int              restarts_seen [NUM_THREADS];

  function bit stopped(int t);
    if (sfm_in_flight(t) != 0) return 1'b0;
    return vif.park_ack[t] || vif.offline_ack[t] ||
           (state.kills[t] == kills_base[t] && idle_since[t] >= 0 &&
            tb_cycle - idle_since[t] >= 64'(IDLE_CYCLES));
  endfunction

  function void step();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (state.restarts[t] != restarts_seen[t]) begin
        restarts_seen[t] = state.restarts[t];
        kills_base[t]    = state.kills[t];
      end
      if (sfm_in_flight(t) != 0 || vif.kill_valid[t]) idle_since[t] = -1;
      else if (idle_since[t] < 0) idle_since[t] = tb_cycle;
    end
    if (!watch || !state.config_done || ending) return;

    if (watch_read != null) begin
      if (!watch_read.done || !watch_state.done) return;
      if (stopped(watch_tid)) begin
        watch_reads++;
        if (watch_read.rdata != 0) begin
          watch_bad++;
          tb_error($sformatf("thread %0d idle with %0d %s registers (read in cycles %0d..%0d, THREAD_STATE 0x%08h, park_ack %b offline_ack %b, in flight %0d, kills %0d)",
                             watch_tid, watch_read.rdata, watch_res == RES_IREG ? "integer" : "FP",
                             watch_read.done_cycle - 1, watch_read.done_cycle, watch_state.rdata,
                             vif.park_ack, vif.offline_ack, sfm_in_flight(watch_tid),
                             state.kills[watch_tid]));
        end
      end
      watch_read  = null;
      watch_state = null;
    end

    for (int k = 0; k < 2 * NUM_THREADS; k++) begin
      int t = (watch_next + k) % (2 * NUM_THREADS);
      if (!stopped(t / 2) || !apb.idle()) continue;
      watch_tid   = t / 2;
      watch_res   = (t % 2 != 0) ? RES_FREG : RES_IREG;
      watch_read  = apb.read(OCC_BASE + 12'(THREAD_STRIDE * watch_tid + 4 * watch_res));
      watch_state = apb.read(THREAD_STATE_ADDR);
      watch_next  = (t + 1) % (2 * NUM_THREADS);
      return;
    end
  endfunction

  function void report();
    longint landed = 0;

    if (!watch) return;
    if (cfg.steer) begin
      foreach (units.offset_hits[d]) landed += units.offset_hits[d];
      if (landed == 0) tb_error("no trap kill released from a held refill landed in its aimed cycle");
    end
    $display("MEASURE %s %s idle_thread_occupancy_reads %0d nonzero %0d", cfg.test_name,
             EDGE_BUILD ? "edge" : "main", watch_reads, watch_bad);
    if (watch_reads == 0) tb_error("no occupancy read of an idle thread");
  endfunction

endclass
