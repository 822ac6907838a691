// =============================================================================
// sf_busy_table.sv : ready table of one register file
// =============================================================================

module sf_busy_table
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int REGS   = 288,
    parameter bit FP     = 1'b0,
    parameter int NUM_WK = 16,
    parameter int NSRC   = 3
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
    // Source lookups in DS
    // ---------------------------------------------------------------------------
    input  ptag_t   [WIDTH-1:0][NSRC-1:0]    src_tag,
    output logic    [WIDTH-1:0][NSRC-1:0]    src_ready,
    output shadow_t [WIDTH-1:0][NSRC-1:0]    src_shadow,
    output logic    [WIDTH-1:0][NSRC-1:0]    src_prod_valid,
    output logic    [WIDTH-1:0][NSRC-1:0]    src_prod_b,
    output iq_idx_t [WIDTH-1:0][NSRC-1:0]    src_prod_idx
);

  typedef logic [$clog2(REGS)-1:0] reg_idx_t;

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  logic    [REGS-1:0] ready_q;
  shadow_t [REGS-1:0] mask_q;
  logic    [REGS-1:0] prod_valid_q;
  logic    [REGS-1:0] prod_b_q;
  iq_idx_t [REGS-1:0] prod_idx_q;

  logic    [REGS-1:0] ready_d;
  shadow_t [REGS-1:0] mask_d;
  logic    [REGS-1:0] prod_valid_d;
  logic    [REGS-1:0] prod_b_d;
  iq_idx_t [REGS-1:0] prod_idx_d;

  function automatic logic in_file(ptag_t tag);
    return (tag.fp == FP) && (tag.preg != '0) && (int'(tag.preg) < REGS);
  endfunction

  // Order per register: cancel, wakeup, hit clear, then the DS write, which
  // names a freshly allocated register and so overrides the rest.
  always_comb begin
    ready_d      = ready_q;
    mask_d       = mask_q;
    prod_valid_d = prod_valid_q;
    prod_b_d     = prod_b_q;
    prod_idx_d   = prod_idx_q;

    for (int r = 1; r < REGS; r++) begin
      if (ready_q[r] && |(mask_q[r] & cancel_mask)) begin
        ready_d[r] = 1'b0;
        mask_d[r]  = '0;
      end
    end

    for (int l = 0; l < NUM_WK; l++) begin
      if (wk_valid[l] && in_file(wk_tag[l])) begin
        ready_d[reg_idx_t'(wk_tag[l].preg)]      = 1'b1;
        mask_d[reg_idx_t'(wk_tag[l].preg)]       = wk_shadow[l];
        prod_valid_d[reg_idx_t'(wk_tag[l].preg)] = 1'b0;
      end
    end

    for (int r = 1; r < REGS; r++) mask_d[r] = mask_d[r] & ~clear_mask;

    for (int i = 0; i < WIDTH; i++) begin
      if (dst_valid[i] && in_file(dst_tag[i])) begin
        ready_d[reg_idx_t'(dst_tag[i].preg)]      = 1'b0;
        mask_d[reg_idx_t'(dst_tag[i].preg)]       = '0;
        prod_valid_d[reg_idx_t'(dst_tag[i].preg)] = dst_prod_valid[i];
        prod_b_d[reg_idx_t'(dst_tag[i].preg)]     = dst_prod_b[i];
        prod_idx_d[reg_idx_t'(dst_tag[i].preg)]   = dst_prod_idx[i];
      end
    end

    // p0 holds zero and is never written
    ready_d[0]      = 1'b1;
    mask_d[0]       = '0;
    prod_valid_d[0] = 1'b0;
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

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      for (int j = 0; j < NSRC; j++) begin
        automatic ptag_t    tag = src_tag[i][j];
        automatic reg_idx_t idx = in_file(tag) ? reg_idx_t'(tag.preg) : '0;
        automatic logic     bypass = 1'b0;
        automatic shadow_t  wake = '0;
        automatic logic     ready;

        for (int l = 0; l < NUM_WK; l++) begin
          if (wk_valid[l] && wk_tag[l] == tag) begin
            bypass = 1'b1;
            wake   = wake | wk_shadow[l];
          end
        end

        ready                = bypass || (ready_q[idx] && !(|(mask_q[idx] & cancel_mask)));

        src_ready[i][j]      = ready;
        src_shadow[i][j]     = bypass ? wake : (ready ? (mask_q[idx] & ~clear_mask) : '0);
        src_prod_valid[i][j] = !ready && prod_valid_q[idx];
        src_prod_b[i][j]     = prod_b_q[idx];
        src_prod_idx[i][j]   = prod_idx_q[idx];
      end
    end
  end

endmodule
