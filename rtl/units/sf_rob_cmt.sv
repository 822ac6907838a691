// =============================================================================
// sf_rob_cmt.sv : per-thread committed alias tables
// =============================================================================

module sf_rob_cmt
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int MAP_W = $clog2(MAP_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // retire writes, in program order within a thread
    input logic  [WIDTH-1:0] cw_valid,
    input tid_t  [WIDTH-1:0] cw_tid,
    input areg_t [WIDTH-1:0] cw_areg,
    input preg_t [WIDTH-1:0] cw_preg,

    // offline release clears
    input logic [WIDTH-1:0]            clr_valid,
    input tid_t                        clr_tid,
    input logic [WIDTH-1:0][MAP_W-1:0] clr_idx,

    input logic [NUM_THREADS-1:0] init,

    output preg_t [NUM_THREADS-1:0][MAP_ENTRIES-1:0] cm_map
);

  preg_t [NUM_THREADS-1:0][MAP_ENTRIES-1:0] map_q;
  preg_t [NUM_THREADS-1:0][MAP_ENTRIES-1:0] map_d;

  always_comb begin
    map_d = map_q;
    for (int i = 0; i < WIDTH; i++) begin
      if (clr_valid[i]) map_d[clr_tid][clr_idx[i]] = '0;
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (cw_valid[i]) map_d[cw_tid[i]][{cw_areg[i].fp, cw_areg[i].idx}] = cw_preg[i];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (init[t]) map_d[t] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_q <= '0;
    end else begin
      map_q <= map_d;
    end
  end

  assign cm_map = map_q;

endmodule
