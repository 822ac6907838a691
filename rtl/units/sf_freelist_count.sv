// =============================================================================
// sf_freelist_count.sv : reference count update of a register bank
// =============================================================================

module sf_freelist_count
  import sf_build_pkg::*;
#(
    parameter int REGS = 32,
    parameter int RC_W = 3
) (
    input  logic [REGS-1:0][ RC_W-1:0] count_q,
    input  logic [REGS-1:0][WIDTH-1:0] set,
    input  logic [REGS-1:0][WIDTH-1:0] inc,
    input  logic [REGS-1:0][WIDTH-1:0] rel,
    output logic [REGS-1:0][ RC_W-1:0] count_d,
    output logic [REGS-1:0]            zeroed
);

  localparam int SUM_W = RC_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  // A pop sets the count to one, and the increments and releases of the
  // same cycle land on top of it.
  always_comb begin
    for (int r = 0; r < REGS; r++) begin
      sum_t sum;
      sum        = (set[r] != '0) ? sum_t'(1) : sum_t'(count_q[r]);
      sum        = sum + sum_t'($countones(inc[r])) - sum_t'($countones(rel[r]));
      zeroed[r]  = (rel[r] != '0) && sum == '0;
      count_d[r] = sum[RC_W-1:0];
    end
  end

endmodule
