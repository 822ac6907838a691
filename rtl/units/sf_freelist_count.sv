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
  // same cycle land on top of it. A released register is mapped and so never
  // popped in the same cycle, which lets the zero test leave the set out and
  // keeps the late pop lanes off the push.
  always_comb begin
    for (int r = 0; r < REGS; r++) begin
      logic [WIDTH-1:0] set;
      logic [WIDTH-1:0] inc;
      logic [WIDTH-1:0] rel;
      sum_t             change;
      sum_t             kept;
      logic [ RC_W-1:0] popped;
      for (int i = 0; i < WIDTH; i++) begin
        set[i] = set_valid[i] && set_preg[i] == preg_t'(BASE + r);
        inc[i] = inc_valid[i] && inc_preg[i] == preg_t'(BASE + r);
        rel[i] = rel_valid[i] && rel_preg[i] == preg_t'(BASE + r);
      end
      change     = sum_t'($countones(inc)) - sum_t'($countones(rel));
      kept       = sum_t'(count_q[r]) + change;
      popped     = RC_W'(sum_t'(1) + change);
      zeroed[r]  = (rel != '0) && kept == '0;
      count_d[r] = (set != '0) ? popped : kept[RC_W-1:0];
    end
  end

endmodule
