// =============================================================================
// sf_iq_age.sv : age matrix of one issue queue
// =============================================================================

module sf_iq_age
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRIES = 32,
    parameter int LANES   = 4
) (
    input logic clk,
    input logic rst_n,

    // entries written this cycle, one lane each
    input logic [LANES-1:0]              lane_we,
    input logic [LANES-1:0][ENTRIES-1:0] lane_onehot,
    input logic [LANES-1:0][  LANES-1:0] lane_before,

    // elder[i][j]: entry j is older than entry i, as registered and with
    // this cycle's writes applied
    output logic [ENTRIES-1:0][ENTRIES-1:0] elder,
    output logic [ENTRIES-1:0][ENTRIES-1:0] elder_new
);

  // ---------------------------------------------------------------------------
  // Group order of the new entries
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0]              written;
  logic [  LANES-1:0][ENTRIES-1:0] ahead_lane;
  logic [ENTRIES-1:0][ENTRIES-1:0] ahead;

  always_comb begin
    written = '0;
    for (int k = 0; k < LANES; k++) begin
      if (lane_we[k]) written |= lane_onehot[k];
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      ahead_lane[k] = '0;
      for (int l = 0; l < LANES; l++) begin
        if (lane_we[l] && lane_before[l][k]) ahead_lane[k] |= lane_onehot[l];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      ahead[i] = '0;
      for (int k = 0; k < LANES; k++) begin
        if (lane_we[k] && lane_onehot[k][i]) ahead[i] |= ahead_lane[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  // A new entry is younger than every entry not written with it. Free
  // entries may stay marked older, they are cleared when written.
  logic [ENTRIES-1:0][ENTRIES-1:0] elder_q;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (written[i]) elder_new[i] = ~written | ahead[i];
      else elder_new[i] = elder_q[i] & ~written;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elder_q <= '0;
    end else begin
      elder_q <= elder_new;
    end
  end

  assign elder = elder_q;

endmodule
