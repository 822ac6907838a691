// =============================================================================
// sf_iq_pick_fv.sv : age matrix and paired port pick proof harness
// =============================================================================

module sf_iq_pick_fv
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRIES = 8,
    parameter int LANES   = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [  LANES-1:0]              lane_we,
    input logic [  LANES-1:0][ENTRIES-1:0] lane_onehot,
    input logic [  LANES-1:0][  LANES-1:0] lane_before,
    input logic [ENTRIES-1:0]              req_a,
    input logic [ENTRIES-1:0]              req_b,
    input logic [ENTRIES-1:0]              spare_a,
    input logic [ENTRIES-1:0]              spare_b
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Entries written since reset
  // ---------------------------------------------------------------------------
  // A request names an entry that holds an op, so one written since reset.
  logic [ENTRIES-1:0] written_q;
  logic [ENTRIES-1:0] requests;

  logic [ENTRIES-1:0] write_now;

  always_comb begin
    write_now = '0;
    for (int l = 0; l < LANES; l++) begin
      if (lane_we[l]) write_now = write_now | lane_onehot[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) written_q <= '0;
    else written_q <= written_q | write_now;
  end

  assign requests = req_a | req_b | spare_a | spare_b;

  always_comb begin
    if (rst_n) assume ((requests & ~written_q) == '0);
    else assume (requests == '0);
  end

  // ---------------------------------------------------------------------------
  // Matrix and the two ports of a pair
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0][ENTRIES-1:0] elder;
  logic [ENTRIES-1:0]              grant_a;
  logic [ENTRIES-1:0]              grant_b;

  sf_iq_age #(
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_we    (lane_we),
      .lane_onehot(lane_onehot),
      .lane_before(lane_before),
      .elder      (elder)
  );

  sf_iq_pick #(
      .ENTRIES(ENTRIES)
  ) u_pick_a (
      .req        (req_a),
      .spare_req  (spare_a),
      .sibling_req(req_b),
      .elder      (elder),
      .grant      (grant_a)
  );

  sf_iq_pick #(
      .ENTRIES(ENTRIES)
  ) u_pick_b (
      .req        (req_b),
      .spare_req  (spare_b),
      .sibling_req(req_a),
      .elder      (elder),
      .grant      (grant_b)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  sf_iq_age_prop_chk #(
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_age_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_we    (lane_we),
      .lane_onehot(lane_onehot),
      .lane_before(lane_before),
      .elder      (elder)
  );

  sf_iq_pick_prop_chk #(
      .ENTRIES(ENTRIES)
  ) u_pick_a_prop (
      .rst_n      (1'b1),
      .req        (req_a),
      .spare_req  (spare_a),
      .sibling_req(req_b),
      .elder      (elder),
      .grant      (grant_a)
  );

  sf_iq_pick_prop_chk #(
      .ENTRIES(ENTRIES)
  ) u_pick_b_prop (
      .rst_n      (1'b1),
      .req        (req_b),
      .spare_req  (spare_b),
      .sibling_req(req_a),
      .elder      (elder),
      .grant      (grant_b)
  );

  // Two grants of a pair never name one entry
  always_ff @(posedge clk) begin
    if (rst_n) assert ((grant_a & grant_b) == '0);
  end

  // ---------------------------------------------------------------------------
  // Reach of the proof
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (grant_a != '0 && grant_b != '0 && req_a == '0);
      cover (grant_a != '0 && grant_b != '0 && written_q == '1);
    end
  end

endmodule
