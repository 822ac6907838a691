// =============================================================================
// sf_busy_bank.sv : ready state of one bank of registers
// =============================================================================

module sf_busy_bank
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int BASE   = 0,
    parameter int COUNT  = 32,
    parameter bit FP     = 1'b0,
    parameter int NUM_WK = 16
) (
    input logic clk,
    input logic rst_n,

    // ---------------------------------------------------------------------------
    // Wakeups, hit clears and cancels of this cycle
    // ---------------------------------------------------------------------------
    input logic    [NUM_WK-1:0] wk_valid,
    input ptag_t   [NUM_WK-1:0] wk_tag,
    input shadow_t [NUM_WK-1:0] wk_shadow,
    input shadow_t              cancel_mask,
    input shadow_t              clear_mask,

    // ---------------------------------------------------------------------------
    // Destination writes in DS
    // ---------------------------------------------------------------------------
    input logic    [WIDTH-1:0] dst_valid,
    input ptag_t   [WIDTH-1:0] dst_tag,
    input logic    [WIDTH-1:0] dst_prod_valid,
    input logic    [WIDTH-1:0] dst_prod_b,
    input iq_idx_t [WIDTH-1:0] dst_prod_idx,

    // ---------------------------------------------------------------------------
    // State of the bank
    // ---------------------------------------------------------------------------
    output logic    [COUNT-1:0] ready,
    output shadow_t [COUNT-1:0] mask,
    output logic    [COUNT-1:0] prod_valid,
    output logic    [COUNT-1:0] prod_b,
    output iq_idx_t [COUNT-1:0] prod_idx
);

  logic    [COUNT-1:0] ready_q;
  shadow_t [COUNT-1:0] mask_q;
  logic    [COUNT-1:0] prod_valid_q;
  logic    [COUNT-1:0] prod_b_q;
  iq_idx_t [COUNT-1:0] prod_idx_q;

  logic    [COUNT-1:0] ready_d;
  shadow_t [COUNT-1:0] mask_d;
  logic    [COUNT-1:0] prod_valid_d;
  logic    [COUNT-1:0] prod_b_d;
  iq_idx_t [COUNT-1:0] prod_idx_d;

  function automatic logic names(ptag_t tag, int r);
    return (tag.fp == FP) && (int'(tag.preg) == r);
  endfunction

  // ---------------------------------------------------------------------------
  // Next state per register
  // ---------------------------------------------------------------------------
  // Order: cancel, wakeup, hit clear, then the DS write, which names a freshly
  // allocated register and so overrides the rest. A later lane or slot wins.
  always_comb begin
    for (int k = 0; k < COUNT; k++) begin
      automatic int r = BASE + k;

      ready_d[k]      = ready_q[k];
      mask_d[k]       = mask_q[k];
      prod_valid_d[k] = prod_valid_q[k];
      prod_b_d[k]     = prod_b_q[k];
      prod_idx_d[k]   = prod_idx_q[k];

      if (ready_q[k] && |(mask_q[k] & cancel_mask)) begin
        ready_d[k] = 1'b0;
        mask_d[k]  = '0;
      end

      for (int l = 0; l < NUM_WK; l++) begin
        if (wk_valid[l] && names(wk_tag[l], r)) begin
          ready_d[k]      = 1'b1;
          mask_d[k]       = wk_shadow[l];
          prod_valid_d[k] = 1'b0;
        end
      end

      mask_d[k] = mask_d[k] & ~clear_mask;

      for (int i = 0; i < WIDTH; i++) begin
        if (dst_valid[i] && names(dst_tag[i], r)) begin
          ready_d[k]      = 1'b0;
          mask_d[k]       = '0;
          prod_valid_d[k] = dst_prod_valid[i];
          prod_b_d[k]     = dst_prod_b[i];
          prod_idx_d[k]   = dst_prod_idx[i];
        end
      end

      // p0 holds zero and is never written
      if (r == 0) begin
        ready_d[k]      = 1'b1;
        mask_d[k]       = '0;
        prod_valid_d[k] = 1'b0;
        prod_b_d[k]     = prod_b_q[k];
        prod_idx_d[k]   = prod_idx_q[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q      <= '1;
      mask_q       <= '0;
      prod_valid_q <= '0;
      prod_b_q     <= '0;
      prod_idx_q   <= '0;
    end else begin
      ready_q      <= ready_d;
      mask_q       <= mask_d;
      prod_valid_q <= prod_valid_d;
      prod_b_q     <= prod_b_d;
      prod_idx_q   <= prod_idx_d;
    end
  end

  assign ready      = ready_q;
  assign mask       = mask_q;
  assign prod_valid = prod_valid_q;
  assign prod_b     = prod_b_q;
  assign prod_idx   = prod_idx_q;

endmodule
