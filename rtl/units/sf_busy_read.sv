// =============================================================================
// sf_busy_read.sv : one source lookup in the ready table
// =============================================================================

module sf_busy_read
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int REGS   = 288,
    parameter bit FP     = 1'b0,
    parameter int NUM_WK = 16
) (
    input logic    [  REGS-1:0] ready,
    input shadow_t [  REGS-1:0] mask,
    input logic    [  REGS-1:0] prod_valid,
    input logic    [  REGS-1:0] prod_b,
    input iq_idx_t [  REGS-1:0] prod_idx,
    input logic    [NUM_WK-1:0] wk_valid,
    input ptag_t   [NUM_WK-1:0] wk_tag,
    input shadow_t [NUM_WK-1:0] wk_shadow,
    input shadow_t              cancel_mask,
    input shadow_t              clear_mask,
    input ptag_t                tag,

    output logic    src_ready,
    output shadow_t src_shadow,
    output logic    src_prod_valid,
    output logic    src_prod_b,
    output iq_idx_t src_prod_idx
);

  typedef logic [$clog2(REGS)-1:0] reg_idx_t;

  reg_idx_t idx;
  logic     bypass;
  shadow_t  wake;
  logic     entry_ready;

  assign idx = ((tag.fp == FP) && (tag.preg != '0) && (int'(tag.preg) < REGS)) ?
      reg_idx_t'(tag.preg) : '0;

  // wakeups of the same cycle
  always_comb begin
    bypass = 1'b0;
    wake   = '0;
    for (int l = 0; l < NUM_WK; l++) begin
      if (wk_valid[l] && wk_tag[l] == tag) begin
        bypass = 1'b1;
        wake   = wake | wk_shadow[l];
      end
    end
  end

  assign entry_ready    = bypass || (ready[idx] && !(|(mask[idx] & cancel_mask)));

  assign src_ready      = entry_ready;
  assign src_shadow     = bypass ? wake : (entry_ready ? (mask[idx] & ~clear_mask) : '0);
  assign src_prod_valid = !entry_ready && prod_valid[idx];
  assign src_prod_b     = prod_b[idx];
  assign src_prod_idx   = prod_idx[idx];

endmodule
