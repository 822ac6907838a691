// =============================================================================
// sf_tb_power.svh : short power-up reset from random flop values
// =============================================================================

class sf_tb_power;

  virtual sf_tb_if vif;
  sf_tb_state      state;

  int              edges;                   // rising edges with rst_n low, 0 keeps the default
  bit              random_state;            // the engine must start from random values
  int              idle;                    // cycles after reset with nothing offered
  int              edges_seen;
  int              start_ones;
  int              start_bits;
  logic            start_in_ready;
  longint          idle_end = -1;
  longint          quiet_cycles;
  bit              checked;

  function new(virtual sf_tb_if vif, sf_tb_state state);
    this.vif   = vif;
    this.state = state;
    void'($value$plusargs("power_reset=%d", edges));
    random_state = $test$plusargs("random_state");
    void'($value$plusargs("idle=%d", idle));
    if (edges < 0) $fatal(1, "+power_reset takes a count of clock edges, at least 1");
    if (random_state && edges == 0) $fatal(1, "+random_state needs +power_reset");
  endfunction

  // ---------------------------------------------------------------------------
  // Before the first clock edge
  // ---------------------------------------------------------------------------
  // The outputs are read before any edge, while every flop still holds its
  // power-up value. From zero values no output bit is high, and random
  // values set 45% to 52% of them, so a start with fewer than one bit in
  // eight high fails. Reset edges are counted from time zero.
  task start();
    fork
      forever @(posedge vif.clk) if (!vif.rst_n) edges_seen++;
    join_none
    #1;
    start_in_ready = |vif.in_ready;
    start_ones = $countones({vif.in_ready, vif.is_valid, vif.is_pkt, vif.kill_valid,
                             vif.kill_seq, vif.skill_mask, vif.rt_valid, vif.rt,
                             vif.trap_valid, vif.trap_kind, vif.trap_cause, vif.trap_seq,
                             vif.trap_brtag, vif.park_ack, vif.offline_ack, vif.irq_ack,
                             vif.prdata, vif.pready, vif.pslverr, vif.cfg_irq});
    start_bits = $bits({vif.in_ready, vif.is_valid, vif.is_pkt, vif.kill_valid,
                        vif.kill_seq, vif.skill_mask, vif.rt_valid, vif.rt,
                        vif.trap_valid, vif.trap_kind, vif.trap_cause, vif.trap_seq,
                        vif.trap_brtag, vif.park_ack, vif.offline_ack, vif.irq_ack,
                        vif.prdata, vif.pready, vif.pslverr, vif.cfg_irq});
    if (start_in_ready !== 1'b0)
      tb_error("in_ready high before the first clock edge while rst_n is low");
    if (random_state && start_ones * 8 < start_bits)
      tb_error($sformatf("%0d of %0d output bits high before the first edge, so the engine did not start from random values",
                         start_ones, start_bits));
  endtask

  // ---------------------------------------------------------------------------
  // After reset
  // ---------------------------------------------------------------------------
  // Called in every cycle after reset ahead of the front end, which offers
  // nothing while a thread is held.
  function void step(bit first);
    if (first && !checked) begin
      checked = 1'b1;
      if (edges > 0 && edges_seen != edges)
        tb_error($sformatf("power-up reset held for %0d clock edges, %0d asked", edges_seen,
                           edges));
      if (idle > 0) idle_end = tb_cycle + 64'(idle);
    end
    if (tb_cycle > idle_end) return;

    for (int t = 0; t < NUM_THREADS; t++) state.hold[t] = (tb_cycle < idle_end);
    if (tb_cycle == idle_end) return;
    if (vif.is_valid != '0 || vif.rt_valid != '0 || vif.kill_valid != '0 ||
        vif.trap_valid != '0 || vif.skill_mask != '0)
      tb_error("issue, retire, kill or trap activity with no op given to the engine");
    quiet_cycles++;
  endfunction

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  function void report(string test, string build);
    if (edges > 0) begin
      $display("MEASURE %s %s power_reset edges %0d seen %0d idle_cycles %0d", test, build,
               edges, edges_seen, quiet_cycles);
      $display("MEASURE %s %s start_outputs %0d of %0d bits high", test, build, start_ones,
               start_bits);
    end
    if (idle > 0 && quiet_cycles < longint'(idle))
      tb_error($sformatf("the engine was left idle for %0d cycles, %0d asked", quiet_cycles,
                         idle));
  endfunction

endclass
