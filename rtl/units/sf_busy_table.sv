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

  localparam int BANK = 32;
  localparam int BANKS = (REGS + BANK - 1) / BANK;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Every bank decodes the write tags against its own registers, so no write
  // goes through a full-table index.
  logic    [REGS-1:0] ready;
  shadow_t [REGS-1:0] mask;
  logic    [REGS-1:0] prod_valid;
  logic    [REGS-1:0] prod_b;
  iq_idx_t [REGS-1:0] prod_idx;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int BASE = b * BANK;
    localparam int COUNT = (REGS - BASE < BANK) ? REGS - BASE : BANK;

    sf_busy_bank #(
        .BASE  (BASE),
        .COUNT (COUNT),
        .FP    (FP),
        .NUM_WK(NUM_WK)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .wk_valid      (wk_valid),
        .wk_tag        (wk_tag),
        .wk_shadow     (wk_shadow),
        .cancel_mask   (cancel_mask),
        .clear_mask    (clear_mask),
        .dst_valid     (dst_valid),
        .dst_tag       (dst_tag),
        .dst_prod_valid(dst_prod_valid),
        .dst_prod_b    (dst_prod_b),
        .dst_prod_idx  (dst_prod_idx),
        .ready         (ready[BASE+:COUNT]),
        .mask          (mask[BASE+:COUNT]),
        .prod_valid    (prod_valid[BASE+:COUNT]),
        .prod_b        (prod_b[BASE+:COUNT]),
        .prod_idx      (prod_idx[BASE+:COUNT])
    );
  end

  // ---------------------------------------------------------------------------
  // Lookups, one per source
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < WIDTH; i++) begin : g_slot
    for (genvar j = 0; j < NSRC; j++) begin : g_src
      sf_busy_read #(
          .REGS  (REGS),
          .FP    (FP),
          .NUM_WK(NUM_WK)
      ) u_read (
          .ready         (ready),
          .mask          (mask),
          .prod_valid    (prod_valid),
          .prod_b        (prod_b),
          .prod_idx      (prod_idx),
          .wk_valid      (wk_valid),
          .wk_tag        (wk_tag),
          .wk_shadow     (wk_shadow),
          .cancel_mask   (cancel_mask),
          .clear_mask    (clear_mask),
          .tag           (src_tag[i][j]),
          .src_ready     (src_ready[i][j]),
          .src_shadow    (src_shadow[i][j]),
          .src_prod_valid(src_prod_valid[i][j]),
          .src_prod_b    (src_prod_b[i][j]),
          .src_prod_idx  (src_prod_idx[i][j])
      );
    end
  end

endmodule
