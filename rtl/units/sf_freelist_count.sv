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
    input  logic  [WIDTH-1:0]           set_valid,
    input  preg_t [WIDTH-1:0]           set_preg,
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

  // A pop sets the count to one, and the increments and releases of the
  // same cycle land on top of it.
  always_comb begin
    for (int r = 0; r < REGS; r++) begin
      logic [WIDTH-1:0] set;
      logic [WIDTH-1:0] inc;
      logic [WIDTH-1:0] rel;
      sum_t             sum;
      for (int i = 0; i < WIDTH; i++) begin
        set[i] = set_valid[i] && set_preg[i] == preg_t'(BASE + r);
        inc[i] = inc_valid[i] && inc_preg[i] == preg_t'(BASE + r);
        rel[i] = rel_valid[i] && rel_preg[i] == preg_t'(BASE + r);
      end
      sum        = (set != '0) ? sum_t'(1) : sum_t'(count_q[r]);
      sum        = sum + sum_t'($countones(inc)) - sum_t'($countones(rel));
      zeroed[r]  = (rel != '0) && sum == '0;
      count_d[r] = sum[RC_W-1:0];
    end
  end

endmodule
