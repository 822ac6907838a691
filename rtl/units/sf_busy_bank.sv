// =============================================================================
// sf_busy_bank.sv : ready state of one bank of registers
// =============================================================================

module sf_busy_bank
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter  int                COUNT  = 32,
    parameter  bit                FP     = 1'b0,
    parameter  int                NUM_WK = 16,
    parameter  logic [NUM_WK-1:0] LANES  = '1,
    parameter  bit                PROD   = 1'b1,
    parameter  int                DATA_W = SHADOW_W,
    localparam int                BANK_W = PREG_W - $clog2(COUNT)
) (
    input logic clk,
    input logic rst_n,

    // The bank number is a constant input, not a parameter, so that every
    // bank of a file has the same body and synthesis can map it once.
    input logic [BANK_W-1:0] bank,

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
    // State of the bank
    // ---------------------------------------------------------------------------
    output logic [COUNT-1:0]             ready,
    output logic [COUNT-1:0][DATA_W-1:0] data
);

  localparam int OFFSET_W = $clog2(COUNT);

  typedef logic [OFFSET_W-1:0] offset_t;

  // A ready register holds its shadow mask and a busy one its producer entry,
  // in the same flops, because a lookup needs the mask only when the register
  // is ready and the entry only when it is not.
  typedef struct packed {
    logic    valid;
    logic    b;
    iq_idx_t idx;
  } prod_t;

  logic [COUNT-1:0]             ready_q;
  logic [COUNT-1:0][DATA_W-1:0] data_q;
  logic [COUNT-1:0]             ready_d;
  logic [COUNT-1:0][DATA_W-1:0] data_d;

  // ---------------------------------------------------------------------------
  // Tag decode
  // ---------------------------------------------------------------------------
  // Each lane and write is decoded once against the bank, and every register
  // then takes one bit of the decode.
  function automatic logic in_bank(ptag_t tag);
    return (tag.fp == FP) && (tag.preg[PREG_W-1:OFFSET_W] == bank);
  endfunction

  logic [NUM_WK-1:0][COUNT-1:0] wake_hit;
  logic [ WIDTH-1:0][COUNT-1:0] write_hit;

  always_comb begin
    for (int l = 0; l < NUM_WK; l++) begin
      wake_hit[l] = '0;
      if (LANES[l] && wk_valid[l] && in_bank(wk_tag[l]))
        wake_hit[l][offset_t'(wk_tag[l].preg)] = 1'b1;
    end
    for (int i = 0; i < WIDTH; i++) begin
      write_hit[i] = '0;
      if (dst_valid[i] && in_bank(dst_tag[i])) write_hit[i][offset_t'(dst_tag[i].preg)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  // The cancel and hit clear of the last cycle act first, then a wakeup, then
  // the DS write, which names a freshly allocated register. Lanes never name
  // one register twice in a cycle, so the wakeup masks are ORed. A later DS
  // slot wins.
  always_comb begin
    for (int k = 0; k < COUNT; k++) begin
      automatic logic    wake = 1'b0;
      automatic shadow_t wake_mask = '0;

      for (int l = 0; l < NUM_WK; l++) begin
        if (LANES[l]) begin
          wake = wake | wake_hit[l][k];
          if (wake_hit[l][k]) wake_mask = wake_mask | wk_shadow[l];
        end
      end

      ready_d[k] = ready_q[k];
      data_d[k]  = data_q[k];

      if (ready_q[k] && |(data_q[k][SHADOW_W-1:0] & cancel_prev)) begin
        ready_d[k] = 1'b0;
        data_d[k]  = '0;
      end

      if (wake) begin
        ready_d[k] = 1'b1;
        data_d[k]  = DATA_W'(wake_mask);
      end

      if (ready_d[k]) data_d[k][SHADOW_W-1:0] = data_d[k][SHADOW_W-1:0] & ~clear_prev;

      for (int i = 0; i < WIDTH; i++) begin
        if (write_hit[i][k]) begin
          automatic prod_t prod = '0;
          if (PROD) prod = '{valid: dst_prod_valid[i], b: dst_prod_b[i], idx: dst_prod_idx[i]};
          ready_d[k] = 1'b0;
          data_d[k]  = DATA_W'(prod);
        end
      end

      // p0 holds zero and is never written
      if (bank == '0 && k == 0) begin
        ready_d[k] = 1'b1;
        data_d[k]  = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '1;
      data_q  <= '0;
    end else begin
      ready_q <= ready_d;
      data_q  <= data_d;
    end
  end

  assign ready = ready_q;
  assign data  = data_q;

endmodule
