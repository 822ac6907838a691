// =============================================================================
// sf_freelist_count.sv : reference count update of a register bank
// =============================================================================

module sf_freelist_count
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int BASE = 0,
    parameter int REGS = 32,
    parameter int RC_W = 3
) (
    input  logic  [WIDTH-1:0]           inc_valid,
    input  preg_t [WIDTH-1:0]           inc_preg,
    input  logic  [WIDTH-1:0]           rel_valid,
    input  preg_t [WIDTH-1:0]           rel_preg,
    input  logic  [ REGS-1:0][RC_W-1:0] count_q,
    output logic  [ REGS-1:0][RC_W-1:0] count_d,
    output logic  [ REGS-1:0]           zeroed
);

  localparam int SUM_W = RC_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  // The count holds the references beyond the first, so a free register and
  // a register mapped once both read zero and a pop changes nothing. The
  // release that takes the count below zero frees the register.
  always_comb begin
    for (int r = 0; r < REGS; r++) begin
      logic [WIDTH-1:0] inc;
      logic [WIDTH-1:0] rel;
      sum_t             kept;
      for (int i = 0; i < WIDTH; i++) begin
        inc[i] = inc_valid[i] && inc_preg[i] == preg_t'(BASE + r);
        rel[i] = rel_valid[i] && rel_preg[i] == preg_t'(BASE + r);
      end
      kept       = sum_t'(count_q[r]) + sum_t'($countones(inc)) - sum_t'($countones(rel));
      zeroed[r]  = kept[SUM_W-1];
      count_d[r] = zeroed[r] ? '0 : kept[RC_W-1:0];
    end
  end

endmodule
