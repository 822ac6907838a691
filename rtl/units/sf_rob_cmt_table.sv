// =============================================================================
// sf_rob_cmt_table.sv : committed alias table of one thread
// =============================================================================

module sf_rob_cmt_table
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int MAP_W = $clog2(MAP_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // retire writes of this thread, in program order
    input logic  [WIDTH-1:0]            wr_valid,
    input logic  [WIDTH-1:0][MAP_W-1:0] wr_idx,
    input preg_t [WIDTH-1:0]            wr_preg,

    // offline release clears
    input logic [WIDTH-1:0]            clr_valid,
    input logic [WIDTH-1:0][MAP_W-1:0] clr_idx,

    input logic init,

    output preg_t [MAP_ENTRIES-1:0] map
);

  preg_t [MAP_ENTRIES-1:0] map_q;
  preg_t [MAP_ENTRIES-1:0] map_d;

  always_comb begin
    map_d = map_q;
    for (int i = 0; i < WIDTH; i++) begin
      if (clr_valid[i]) map_d[clr_idx[i]] = '0;
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (wr_valid[i]) map_d[wr_idx[i]] = wr_preg[i];
    end
    if (init) map_d = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_q <= '0;
    end else begin
      map_q <= map_d;
    end
  end

  assign map = map_q;

endmodule
