// =============================================================================
// sf_iq_age_prop_chk.sv : age matrix against the order of writes
// =============================================================================

module sf_iq_age_prop_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRIES = 32,
    parameter int LANES   = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [  LANES-1:0]                lane_we,
    input logic [  LANES-1:0][ENTRIES-1:0]   lane_onehot,
    input logic [  LANES-1:0][  LANES-1:0]   lane_before,
    input logic [ENTRIES-1:0][ENTRIES-1:0]   elder
);

  // ---------------------------------------------------------------------------
  // Order of the last writes
  // ---------------------------------------------------------------------------
  // older_q[i][j]: entry j was last written before entry i. Only entries
  // written since reset are compared, because the matrix orders every entry
  // by its last write whether or not the entry is still valid.
  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0]              written_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_d;
  logic [ENTRIES-1:0]              write_now;

  always_comb begin
    older_d   = older_q;
    write_now = '0;
    for (int l = 0; l < LANES; l++) begin
      if (lane_we[l]) write_now = write_now | lane_onehot[l];
    end
    for (int l = 0; l < LANES; l++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (lane_we[l] && lane_onehot[l][e]) begin
          for (int j = 0; j < ENTRIES; j++) begin
            older_d[e][j] = !write_now[j];
            if (!write_now[j]) older_d[j][e] = 1'b0;
          end
          for (int m = 0; m < LANES; m++) begin
            for (int j = 0; j < ENTRIES; j++) begin
              if (lane_we[m] && lane_onehot[m][j] && m != l) begin
                older_d[e][j] = lane_before[m][l];
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q   <= '0;
      written_q <= '0;
    end else begin
      older_q   <= older_d;
      written_q <= written_q | write_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Contract of the lanes
  // ---------------------------------------------------------------------------
  // Each writing lane names one entry, no two lanes name the same one, and
  // the writing lanes are in a strict order.
  logic lanes_ok;

  always_comb begin
    lanes_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (lane_we[l] && ((lane_onehot[l] == '0) || ((lane_onehot[l] & (lane_onehot[l] - 1'b1)) != '0)))
        lanes_ok = 1'b0;
      if (lane_we[l] && lane_before[l][l]) lanes_ok = 1'b0;
      for (int m = 0; m < LANES; m++) begin
        if (lane_we[l] && lane_we[m] && m != l) begin
          if ((lane_onehot[l] & lane_onehot[m]) != '0) lanes_ok = 1'b0;
          if (lane_before[l][m] == lane_before[m][l]) lanes_ok = 1'b0;
          for (int n = 0; n < LANES; n++) begin
            if (lane_we[n] && n != l && n != m && lane_before[l][m] && lane_before[m][n] &&
                !lane_before[l][n])
              lanes_ok = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Matrix
  // ---------------------------------------------------------------------------
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (i != j && written_q[i] && written_q[j] && elder[i][j] != older_q[i][j])
          order_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (lanes_ok);
      assert (order_ok);
    end
  end
`else
  a_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_ok)
  else $error("queue write lanes name one entry twice or are not ordered");

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("age matrix differs from the order of the writes");
`endif

endmodule
