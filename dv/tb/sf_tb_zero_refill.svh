// =============================================================================
// sf_tb_zero_refill.svh : paired refills of loads to register zero
// =============================================================================

// With +zero_pair every load whose packet names register 0 as destination
// misses, and the load-store queue holds its refill until a second such load
// of the thread has missed. Both refills then go out in one cycle, on lanes 0
// and 1. A load left without a partner is refilled alone after LONE_WAIT
// cycles, so that its thread keeps retiring.
class sf_tb_zero_refill;

  localparam longint LONE_WAIT = 256;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_exec       units;

  bit              enabled;
  int              expect_pairs;

  // Results
  longint          released_pairs;
  longint          released_alone;
  longint          pairs;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_exec units);
    this.vif     = vif;
    this.cfg     = cfg;
    this.units   = units;
    enabled      = $test$plusargs("zero_pair");
    expect_pairs = 0;
    void'($value$plusargs("expect_zero_pairs=%d", expect_pairs));
    units.zero_pair = enabled;
  endfunction

  function void reset();
    released_pairs = 0;
    released_alone = 0;
    pairs          = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units have driven their inputs
  // ---------------------------------------------------------------------------
  function void step();
    sf_tb_op waiting [NUM_THREADS][$];

    if (!enabled) return;

    // Refills of this cycle
    if (vif.refill_valid == 2'b11 && vif.refill_tid[0] == vif.refill_tid[1] &&
        vif.refill_rob[0] != vif.refill_rob[1] &&
        vif.refill_tag[0] == TAG_ZERO && vif.refill_tag[1] == TAG_ZERO) begin
      pairs++;
      if (cfg.verbose)
        $display("[tb] cycle %0d: refills of thread %0d name register 0 on both lanes", tb_cycle,
                 vif.refill_tid[0]);
    end

    // Held loads, oldest first
    foreach (units.ops[i]) begin
      sf_tb_op op = units.ops[i];
      if (op.pair_wait) waiting[op.tid].push_back(op);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (waiting[t].size() >= 2) begin
        longint at = tb_cycle + 64'($urandom_range(cfg.refill_max, cfg.refill_min));
        for (int i = 0; i < 2; i++) begin
          waiting[t][i].pair_wait = 1'b0;
          waiting[t][i].refill_at = at;
        end
        released_pairs++;
      end else if (waiting[t].size() == 1 && tb_cycle - waiting[t][0].miss_cycle >= LONE_WAIT) begin
        waiting[t][0].pair_wait = 1'b0;
        waiting[t][0].refill_at = tb_cycle + 1;
        released_alone++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report();
    string build = EDGE_BUILD ? "edge" : "main";

    if (!enabled) return;
    $display("MEASURE %s %s zero_refill_pairs %0d released_pairs %0d released_alone %0d",
             cfg.test_name, build, pairs, released_pairs, released_alone);
    if (pairs < 64'(expect_pairs))
      tb_error($sformatf("two refills naming register 0 went out in one cycle %0d times, %0d needed",
                         pairs, expect_pairs));
  endfunction

endclass
