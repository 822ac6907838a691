// =============================================================================
// sf_tb_bound_regs.svh : starvation bound writes outside the legal range
// =============================================================================

class sf_tb_bound_regs;

  localparam int SETTLE_CYCLES = 8;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_apb        apb;

  bit              enabled;
  bit              finished;
  int              values [$];
  int              step_index;
  int              live;
  int              checked;
  longint          wait_until;
  sf_tb_apb_xfer   last;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_apb apb);
    this.vif = vif;
    this.cfg = cfg;
    this.apb = apb;
    enabled  = $test$plusargs("bound_regs");
  endfunction

  static function int smallest();
    return sfr_const("NUM_THREADS");
  endfunction

  static function int largest();
    return sfr_const("STARVE_BOUND_MAX");
  endfunction

  // Stored value of a write, by the raise rule of the register description
  static function int stored(int value);
    int field = value & sfr_bits(sfr_addr("STARVE_BOUND", -1, -1));
    if (field >= 1 && field < smallest()) return smallest();
    return field;
  endfunction

  static function bit legal(int value);
    return value >= 1 && value <= largest();
  endfunction

  // Every value below the smallest legal bound, each after a legal bound
  // other than the smallest, so that a raise shows in STARVE_LIVE. Zero and
  // the values above the largest come last and must leave STARVE_LIVE alone.
  function void reset();
    values.delete();
    for (int v = 1; v < smallest(); v++) begin
      values.push_back(smallest() + 5 + v);
      values.push_back(v);
    end
    values.push_back(smallest() + 3);
    values.push_back(0);
    values.push_back(largest() + 1);
    values.push_back(2 * largest() - 1);
    step_index = 0;
    live       = sfr_const("STARVE_BOUND_RESET");
    checked    = 0;
    wait_until = -1;
    last       = null;
    finished   = !enabled;
  endfunction

  function bit done();
    return finished;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  function void step();
    int          value;
    logic [31:0] range_bit;

    if (finished || !cfg.state.config_done) return;
    if (last != null && !last.done) return;
    if (wait_until < 0 && last != null) begin
      wait_until = tb_cycle + 64'(SETTLE_CYCLES);
      return;
    end
    if (tb_cycle < wait_until) return;
    wait_until = -1;
    last       = null;

    if (step_index == values.size()) begin
      finished = 1'b1;
      return;
    end
    value     = values[step_index++];
    range_bit = 32'(sfr_const("ERR_RANGE"));

    // Write, read back, apply, then the bound in force and the error bits
    apb.push(1'b1, 12'(sfr_addr("STARVE_BOUND", -1, -1)), 32'(value));
    apb.push(1'b0, 12'(sfr_addr("STARVE_BOUND", -1, -1)), '0, 1'b1, 32'(stored(value)));
    last = apb.write(12'(sfr_addr("APPLY", -1, -1)), 32'h1);
    last.expect_slverr = !legal(stored(value));
    if (legal(stored(value))) live = stored(value);
    push_checks(legal(stored(value)) ? '0 : range_bit);
    $display("[tb] cycle %0d: STARVE_BOUND write 0x%02h, stored %0d expected, %0d in force after the apply",
             tb_cycle, value, stored(value), live);
  endfunction

  function void push_checks(logic [31:0] error_bits);
    sf_tb_apb_xfer x;

    x = apb.read(12'(sfr_addr("STARVE_LIVE", -1, -1)));
    x.check       = 1'b1;
    x.expect_data = 32'(live);
    x = apb.read(12'(sfr_addr("ERROR", -1, -1)));
    x.check       = 1'b1;
    x.expect_data = error_bits;
    if (error_bits != '0) apb.push(1'b1, 12'(sfr_addr("ERROR", -1, -1)), error_bits);
    last = x;
    checked += 3;
  endfunction

  function void report();
    if (!enabled) return;
    if (!finished)
      tb_error($sformatf("starvation bound writes stopped after %0d of %0d values", step_index,
                         values.size()));
    $display("MEASURE %s %s bound_writes %0d reads_checked %0d", cfg.test_name,
             EDGE_BUILD ? "edge" : "main", step_index, checked);
  endfunction

endclass
