// =============================================================================
// sf_freelist_count.sv : reference counts of a register bank
// =============================================================================

module sf_freelist_count
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int REGS  = 32,
    parameter int RC_W  = 3,
    parameter int LANES = 2 * WIDTH
) (
    input  logic [LANES-1:0][REGS-1:0] lane_hit,
    input  logic [LANES-1:0][RC_W-1:0] lane_delta,
    input  logic [WIDTH-1:0][REGS-1:0] rc_hit,
    input  logic [ REGS-1:0][RC_W-1:0] count_q,
    output logic [ REGS-1:0][RC_W-1:0] count_d,
    output logic [WIDTH-1:0][RC_W-1:0] rel_value,
    output logic [WIDTH-1:0][RC_W-1:0] rc_value
);

  typedef logic [RC_W-1:0] rc_t;

  // ---------------------------------------------------------------------------
  // Count update
  // ---------------------------------------------------------------------------
  // Every lane naming a register carries the same change, so the change is
  // picked up by AND-OR. Counts wrap at 2**RC_W. Rename keeps a register at
  // seven references or fewer, so an all-ones result can only be the release
  // of its last reference, and the count returns to zero. The sum is all ones
  // exactly when the change is the complement of the count, which is tested
  // beside the add rather than after it.
  always_comb begin
    for (int r = 0; r < REGS; r++) begin
      rc_t delta;
      delta = '0;
      for (int l = 0; l < LANES; l++) begin
        delta = delta | (lane_delta[l] & {RC_W{lane_hit[l][r]}});
      end
      count_d[r] = (&(count_q[r] ^ delta)) ? '0 : count_q[r] + delta;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads of the release and count lanes
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      rel_value[i] = '0;
      rc_value[i]  = '0;
      for (int r = 0; r < REGS; r++) begin
        rel_value[i] = rel_value[i] | (count_q[r] & {RC_W{lane_hit[WIDTH+i][r]}});
        rc_value[i]  = rc_value[i] | (count_q[r] & {RC_W{rc_hit[i][r]}});
      end
    end
  end

endmodule
