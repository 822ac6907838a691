// =============================================================================
// sf_iq_src.sv : source operands and wakeup of one issue queue
// =============================================================================

module sf_iq_src
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter  int                 ENTRIES  = 32,
    parameter  int                 SRCS     = 2,
    parameter  int                 LANES    = 4,
    parameter  int                 NUM_ALU  = 4,
    parameter  logic [NUM_ALU-1:0] ALU_IN_B = '0,
    parameter  int                 NUM_WK   = 16,
    // sources that may name an integer register, and an FP register
    parameter  logic [   SRCS-1:0] SRC_INT  = '1,
    parameter  logic [   SRCS-1:0] SRC_FP   = '1,
    // lanes that may wake each file, and lanes that carry a mask
    parameter  logic [ NUM_WK-1:0] WK_INT   = '1,
    parameter  logic [ NUM_WK-1:0] WK_FP    = '1,
    parameter  logic [ NUM_WK-1:0] WK_MASK  = '1,
    localparam int                 LANE_W   = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic clk,
    input logic rst_n,

    // entries written from the held dispatch group, one lane each
    input logic    [ENTRIES-1:0]             fresh,
    input logic    [ENTRIES-1:0][LANE_W-1:0] fresh_lane,
    input psrc_t   [  LANES-1:0][  SRCS-1:0] lane_src,
    input logic    [  LANES-1:0][  SRCS-1:0] lane_ok,
    input shadow_t [  LANES-1:0][  SRCS-1:0] lane_mask,
    input logic    [  LANES-1:0][  SRCS-1:0] lane_prod_valid,
    input logic    [  LANES-1:0][  SRCS-1:0] lane_prod_b,
    input iq_idx_t [  LANES-1:0][  SRCS-1:0] lane_prod_idx,

    // wakeups, hit clears and cancels
    input logic    [NUM_ALU-1:0][IQ_MAX-1:0] alu_grant,
    input shadow_t [NUM_ALU-1:0]             alu_shadow,
    input logic    [NUM_ALU-1:0]             alu_drop,
    input logic    [ NUM_WK-1:0]             wk_valid,
    input ptag_t   [ NUM_WK-1:0]             wk_tag,
    input shadow_t [ NUM_WK-1:0]             wk_shadow,
    input shadow_t                           cancel_mask,
    input shadow_t                           clear_mask,

    // state seen by the entries
    output psrc_t   [ENTRIES-1:0][SRCS-1:0] src,
    output logic    [ENTRIES-1:0][SRCS-1:0] ready,
    output shadow_t [ENTRIES-1:0][SRCS-1:0] shadow,
    output logic    [ENTRIES-1:0][SRCS-1:0] cancel_hit
);

  psrc_t   [ENTRIES-1:0][SRCS-1:0]              src_q;
  logic    [ENTRIES-1:0][SRCS-1:0]              ready_q;
  shadow_t [ENTRIES-1:0][SRCS-1:0]              shadow_q;
  logic    [ENTRIES-1:0][SRCS-1:0]              prod_valid_q;
  logic    [ENTRIES-1:0][SRCS-1:0]              prod_b_q;
  iq_idx_t [ENTRIES-1:0][SRCS-1:0]              prod_idx_q;
  logic    [ENTRIES-1:0][SRCS-1:0][NUM_ALU-1:0] link_q;

  // ---------------------------------------------------------------------------
  // Entries written this cycle
  // ---------------------------------------------------------------------------
  // A new entry shows its lane in place of its registers. The lane already
  // carries the cancel and clear of the dispatch cycle.
  psrc_t   [ENTRIES-1:0][SRCS-1:0]              src_cur;
  logic    [ENTRIES-1:0][SRCS-1:0]              ready_cur;
  shadow_t [ENTRIES-1:0][SRCS-1:0]              shadow_cur;
  logic    [ENTRIES-1:0][SRCS-1:0]              prod_valid_cur;
  logic    [ENTRIES-1:0][SRCS-1:0]              prod_b_cur;
  iq_idx_t [ENTRIES-1:0][SRCS-1:0]              prod_idx_cur;
  logic    [ENTRIES-1:0][SRCS-1:0][NUM_ALU-1:0] link_cur;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int i = 0; i < SRCS; i++) begin
        if (fresh[e]) begin
          src_cur[e][i]        = lane_src[fresh_lane[e]][i];
          ready_cur[e][i]      = lane_ok[fresh_lane[e]][i];
          shadow_cur[e][i]     = lane_mask[fresh_lane[e]][i];
          prod_valid_cur[e][i] = SRC_INT[i] && lane_src[fresh_lane[e]][i].valid &&
              lane_prod_valid[fresh_lane[e]][i];
          prod_b_cur[e][i]     = lane_prod_b[fresh_lane[e]][i];
          prod_idx_cur[e][i]   = lane_prod_idx[fresh_lane[e]][i];
          link_cur[e][i]       = '0;
        end else begin
          src_cur[e][i]        = src_q[e][i];
          ready_cur[e][i]      = ready_q[e][i];
          shadow_cur[e][i]     = shadow_q[e][i];
          prod_valid_cur[e][i] = prod_valid_q[e][i];
          prod_b_cur[e][i]     = prod_b_q[e][i];
          prod_idx_cur[e][i]   = prod_idx_q[e][i];
          link_cur[e][i]       = link_q[e][i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Current mask and readiness
  // ---------------------------------------------------------------------------
  // A source woken through its producer record takes the producer's mask one
  // cycle late, from the issue register of the granting port. Reading the
  // mask at the grant would put a 32-to-1 read of eight bits on the loop.
  // A producer whose pick was dropped by a kill or a cancel takes back the
  // wakeup it gave through its grant.
  shadow_t mask_now   [ENTRIES][SRCS];
  logic    cancel_now [ENTRIES][SRCS];
  logic    ready_now  [ENTRIES][SRCS];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int i = 0; i < SRCS; i++) begin
        mask_now[e][i] = shadow_cur[e][i];
        for (int k = 0; k < NUM_ALU; k++) begin
          if (link_cur[e][i][k]) mask_now[e][i] |= alu_shadow[k];
        end
        cancel_now[e][i] = |(mask_now[e][i] & cancel_mask);
        ready_now[e][i]  = ready_cur[e][i] && !(|(link_cur[e][i] & alu_drop));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int i = 0; i < SRCS; i++) begin
        ready[e][i]      = ready_now[e][i];
        cancel_hit[e][i] = cancel_now[e][i];
        shadow[e][i]     = mask_now[e][i] & ~clear_mask;
      end
    end
  end

  assign src = src_cur;

  // ---------------------------------------------------------------------------
  // Producer-entry wakeup
  // ---------------------------------------------------------------------------
  // The grant vectors of the ALU ports are read through a one-hot select of
  // the recorded entry. This read is the only wakeup inside the select loop.
  // Only a one-cycle integer op records an entry, so an FP-only source has
  // none.
  logic [NUM_ALU-1:0] prod_grant[ENTRIES][SRCS];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int i = 0; i < SRCS; i++) begin
        logic [IQ_MAX-1:0] prod_onehot;
        prod_onehot = IQ_MAX'(prod_valid_cur[e][i]) << prod_idx_cur[e][i];
        for (int k = 0; k < NUM_ALU; k++) begin
          prod_grant[e][i][k] = SRC_INT[i] && (ALU_IN_B[k] == prod_b_cur[e][i]) &&
              |(alu_grant[k] & prod_onehot);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag wakeup
  // ---------------------------------------------------------------------------
  // A lane whose mask is cancelled in the same cycle does not wake.
  logic    [NUM_WK-1:0] wk_live;
  psrc_t                src_now   [ENTRIES][SRCS];
  logic                 tag_wake  [ENTRIES][SRCS];
  shadow_t              tag_shadow[ENTRIES][SRCS];

  always_comb begin
    for (int w = 0; w < NUM_WK; w++) begin
      wk_live[w] = wk_valid[w] && !(WK_MASK[w] && |(wk_shadow[w] & cancel_mask));
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int i = 0; i < SRCS; i++) src_now[e][i] = src_cur[e][i];
    end
  end

  // A source compares only the lanes that can name its files, and takes a
  // mask only from the lanes that carry one.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int i = 0; i < SRCS; i++) begin
        tag_wake[e][i]   = 1'b0;
        tag_shadow[e][i] = '0;
        for (int w = 0; w < NUM_WK; w++) begin
          if (((SRC_INT[i] && WK_INT[w]) || (SRC_FP[i] && WK_FP[w])) && wk_live[w] &&
              src_now[e][i].valid && (wk_tag[w] == src_now[e][i].tag)) begin
            tag_wake[e][i] = 1'b1;
            if (WK_MASK[w]) tag_shadow[e][i] |= wk_shadow[w];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_q        <= '0;
      ready_q      <= '0;
      shadow_q     <= '0;
      prod_valid_q <= '0;
      prod_b_q     <= '0;
      prod_idx_q   <= '0;
      link_q       <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        for (int i = 0; i < SRCS; i++) begin
          src_q[e][i]        <= src_cur[e][i];
          prod_valid_q[e][i] <= prod_valid_cur[e][i];
          prod_b_q[e][i]     <= prod_b_cur[e][i];
          prod_idx_q[e][i]   <= prod_idx_cur[e][i];
          if (ready_now[e][i] && !cancel_now[e][i]) begin
            ready_q[e][i]  <= 1'b1;
            shadow_q[e][i] <= mask_now[e][i] & ~clear_mask;
            link_q[e][i]   <= '0;
          end else begin
            ready_q[e][i]  <= (|prod_grant[e][i]) || tag_wake[e][i];
            shadow_q[e][i] <= tag_wake[e][i] ? (tag_shadow[e][i] & ~clear_mask) : '0;
            link_q[e][i]   <= prod_grant[e][i];
          end
        end
      end
    end
  end

endmodule
