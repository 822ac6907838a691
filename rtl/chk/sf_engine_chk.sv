// =============================================================================
// sf_engine_chk.sv : APB4 handshake assertions at the engine ports
// =============================================================================

module sf_engine_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        cfg_irq
);

  logic setup_phase;
  logic access_phase;
  logic completes;

  assign setup_phase  = psel && !penable;
  assign access_phase = psel && penable;
  assign completes    = access_phase && pready;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr);

  a_no_irq_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !cfg_irq);

  // ---------------------------------------------------------------------------
  // Master side
  // ---------------------------------------------------------------------------
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> access_phase);

  a_stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_phase |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb));

  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_phase && !pready |=> access_phase && $stable(paddr) && $stable(pwrite) &&
      $stable(pwdata) && $stable(pstrb));

  a_enable_drops_after_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) completes |=> !penable);

  a_read_strobes_low :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && !pwrite |-> pstrb == '0);

  // ---------------------------------------------------------------------------
  // Slave side
  // ---------------------------------------------------------------------------
  // Only an access phase whose setup phase fell in reset may wait, and then
  // by exactly one cycle.
  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access_phase);

  a_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> completes);

  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_phase && $past(setup_phase) && $past(rst_n) |-> pready);

  a_one_wait_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_phase && !pready |=> access_phase && pready);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) completes && !pwrite |-> !$isunknown(prdata));

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      completes && !pwrite && pslverr |-> prdata == '0);

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_irq));

endmodule
