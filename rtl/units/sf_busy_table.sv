// =============================================================================
// sf_busy_table.sv : ready table of one register file
// =============================================================================

module sf_busy_table
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int                REGS   = 288,
    parameter bit                FP     = 1'b0,
    parameter int                NUM_WK = 16,
    parameter logic [NUM_WK-1:0] LANES  = '1,
    parameter int                NSRC   = 3,
    parameter bit                PROD   = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // ---------------------------------------------------------------------------
    // Wakeups of this cycle, hit clears and cancels of the last
    // ---------------------------------------------------------------------------
    input logic    [NUM_WK-1:0] wk_valid,
    input ptag_t   [NUM_WK-1:0] wk_tag,
    input shadow_t [NUM_WK-1:0] wk_shadow,
    input shadow_t              cancel_prev,
    input shadow_t              clear_prev,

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
  localparam int PROD_W = 2 + IQ_IDX_W;
  localparam int DATA_W = (PROD && PROD_W > SHADOW_W) ? PROD_W : SHADOW_W;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Every bank decodes the write tags against its own registers, so no write
  // goes through a full-table index.
  logic [REGS-1:0]             ready;
  logic [REGS-1:0][DATA_W-1:0] data;

  if (REGS % BANK != 0) begin : g_bank_check
    $error("sf_busy_table: %0d registers are not a whole number of banks", REGS);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam int BASE = b * BANK;

    sf_busy_bank #(
        .COUNT (BANK),
        .FP    (FP),
        .NUM_WK(NUM_WK),
        .LANES (LANES),
        .PROD  (PROD),
        .DATA_W(DATA_W)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .bank          ((PREG_W - $clog2(BANK))'(b)),
        .wk_valid      (wk_valid),
        .wk_tag        (wk_tag),
        .wk_shadow     (wk_shadow),
        .cancel_prev   (cancel_prev),
        .clear_prev    (clear_prev),
        .dst_valid     (dst_valid),
        .dst_tag       (dst_tag),
        .dst_prod_valid(dst_prod_valid),
        .dst_prod_b    (dst_prod_b),
        .dst_prod_idx  (dst_prod_idx),
        .ready         (ready[BASE+:BANK]),
        .data          (data[BASE+:BANK])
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
          .NUM_WK(NUM_WK),
          .LANES (LANES),
          .PROD  (PROD),
          .DATA_W(DATA_W)
      ) u_read (
          .ready         (ready),
          .data          (data),
          .wk_valid      (wk_valid),
          .wk_tag        (wk_tag),
          .wk_shadow     (wk_shadow),
          .cancel_prev   (cancel_prev),
          .clear_prev    (clear_prev),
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
