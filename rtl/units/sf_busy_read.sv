// =============================================================================
// sf_busy_read.sv : one source lookup in the ready table
// =============================================================================

module sf_busy_read
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int                REGS   = 288,
    parameter bit                FP     = 1'b0,
    parameter int                NUM_WK = 16,
    parameter logic [NUM_WK-1:0] LANES  = '1,
    parameter bit                PROD   = 1'b1,
    parameter int                DATA_W = SHADOW_W
) (
    input logic    [  REGS-1:0]             ready,
    input logic    [  REGS-1:0][DATA_W-1:0] data,
    input logic    [NUM_WK-1:0]             wk_valid,
    input ptag_t   [NUM_WK-1:0]             wk_tag,
    input shadow_t [NUM_WK-1:0]             wk_shadow,
    input shadow_t                          cancel_prev,
    input shadow_t                          clear_prev,
    input ptag_t                            tag,

    output logic    src_ready,
    output shadow_t src_shadow,
    output logic    src_prod_valid,
    output logic    src_prod_b,
    output iq_idx_t src_prod_idx
);

  typedef logic [$clog2(REGS)-1:0] reg_idx_t;

  typedef struct packed {
    logic    valid;
    logic    b;
    iq_idx_t idx;
  } prod_t;

  reg_idx_t              idx;
  logic                  bypass;
  shadow_t               wake;
  logic                  entry_ready;
  logic                  table_ready;
  logic     [DATA_W-1:0] entry;
  shadow_t               entry_mask;

  assign idx = ((tag.fp == FP) && (tag.preg != '0) && (int'(tag.preg) < REGS)) ?
      reg_idx_t'(tag.preg) : '0;

  // wakeups of the same cycle
  always_comb begin
    bypass = 1'b0;
    wake   = '0;
    for (int l = 0; l < NUM_WK; l++) begin
      if (LANES[l] && wk_valid[l] && wk_tag[l] == tag) begin
        bypass = 1'b1;
        wake   = wake | wk_shadow[l];
      end
    end
  end

  // The table still holds last cycle's cancels and hit clears, which are
  // applied here from their registered copies.
  assign table_ready = ready[idx];
  assign entry       = data[idx];
  assign entry_mask  = entry[SHADOW_W-1:0];
  assign entry_ready = bypass || (table_ready && !(|(entry_mask & cancel_prev)));

  assign src_ready   = entry_ready;
  assign src_shadow  = bypass ? wake : (entry_ready ? (entry_mask & ~clear_prev) : '0);

  if (PROD) begin : g_prod
    prod_t prod;

    assign prod           = prod_t'(entry[$bits(prod_t)-1:0]);
    assign src_prod_valid = !bypass && !table_ready && prod.valid;
    assign src_prod_b     = prod.b;
    assign src_prod_idx   = prod.idx;
  end else begin : g_no_prod
    assign src_prod_valid = 1'b0;
    assign src_prod_b     = 1'b0;
    assign src_prod_idx   = '0;
  end

endmodule
