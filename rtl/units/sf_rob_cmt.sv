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

  // One table per thread, so that synthesis maps a quarter of the logic once
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    logic [WIDTH-1:0]            wr_valid;
    logic [WIDTH-1:0][MAP_W-1:0] wr_idx;
    logic [WIDTH-1:0]            clr_mine;

    always_comb begin
      for (int i = 0; i < WIDTH; i++) begin
        wr_valid[i] = cw_valid[i] && cw_tid[i] == tid_t'(t);
        wr_idx[i]   = {cw_areg[i].fp, cw_areg[i].idx};
        clr_mine[i] = clr_valid[i] && clr_tid == tid_t'(t);
      end
    end

    sf_rob_cmt_table u_table (
        .clk      (clk),
        .rst_n    (rst_n),
        .wr_valid (wr_valid),
        .wr_idx   (wr_idx),
        .wr_preg  (cw_preg),
        .clr_valid(clr_mine),
        .clr_idx  (clr_idx),
        .init     (init[t]),
        .map      (cm_map[t])
    );
  end

endmodule
