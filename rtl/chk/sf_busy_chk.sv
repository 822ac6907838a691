// =============================================================================
// sf_busy_chk.sv : wakeup, divider and result-slot assertions
// =============================================================================

module sf_busy_chk
  import sf_build_pkg::*, sf_pkg::*, sf_busy_wake_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [NUM_PORTS-1:0]                  iss_valid,
    input pkt_t    [NUM_PORTS-1:0]                  iss_pkt,
    input logic    [NUM_PORTS-1:0][NUM_CLASSES-1:0] block,
    input shadow_t                                  cancel_mask,
    input shadow_t                                  clear_mask,

    input logic    [NUM_WK-1:0] wk_valid,
    input ptag_t   [NUM_WK-1:0] wk_tag,
    input shadow_t [NUM_WK-1:0] wk_shadow,

    input logic  [WIDTH-1:0]      ds_valid,
    input logic  [WIDTH-1:0]      dst_valid,
    input ptag_t [WIDTH-1:0]      dst_tag,
    input logic  [WIDTH-1:0]      dst_prod_valid,
    input ptag_t [WIDTH-1:0][2:0] src_tag,

    // divider pins, the divides they answer, and the reports to the queue
    input logic div_acc,
    input lat_t div_acc_lat,
    input logic div_rej,
    input logic div_sent,
    input logic fdiv_acc,
    input lat_t fdiv_acc_lat,
    input logic fdiv_rej,
    input logic fdiv_sent,
    input logic iq_div_acc,
    input logic iq_div_rej,
    input logic iq_fdiv_acc,
    input logic iq_fdiv_rej
);

  localparam int AHEAD = DIV_LAT_MAX + 2;

  function automatic int class_lat(op_class_e cls);
    case (cls)
      OC_ALU, OC_BRANCH, OC_SYS: return LAT_ALU;
      OC_MUL:                    return LAT_MUL;
      OC_FPU:                    return LAT_FMA;
      OC_LOAD, OC_AMO:           return LAT_LOAD;
      default:                   return 0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Wakeup lanes
  // ---------------------------------------------------------------------------
  // Register 0 is left out, because the refills of two loads to x0 may both
  // name it in one cycle. It is never written, so its wakeups wake nothing.
  logic lanes_distinct;

  always_comb begin
    lanes_distinct = 1'b1;
    for (int a = 0; a < NUM_WK; a++) begin
      for (int b = a + 1; b < NUM_WK; b++) begin
        if (wk_valid[a] && wk_valid[b] && wk_tag[a] == wk_tag[b] && wk_tag[a].preg != '0)
          lanes_distinct = 1'b0;
      end
    end
  end

  a_lane_tags_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_distinct);

  // A lane may carry a bit cancelled or confirmed in its own cycle, never one
  // of the cycle before. It names only a register of a file it serves, and
  // only a one-cycle or scheduled lane carries a mask.
  shadow_t cancel_prev_q;
  shadow_t clear_prev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_prev_q <= '0;
      clear_prev_q  <= '0;
    end else begin
      cancel_prev_q <= cancel_mask;
      clear_prev_q  <= clear_mask;
    end
  end

  for (genvar l = 0; l < NUM_WK; l++) begin : g_lane
    a_wake_not_cancelled :
    assert property (@(posedge clk) disable iff (!rst_n)
      wk_valid[l] |-> (wk_shadow[l] & cancel_prev_q) == '0);

    a_wake_not_confirmed :
    assert property (@(posedge clk) disable iff (!rst_n)
      wk_valid[l] |-> (wk_shadow[l] & clear_prev_q) == '0);

    a_wake_file :
    assert property (@(posedge clk) disable iff (!rst_n)
      wk_valid[l] && wk_tag[l].preg != '0 |-> (wk_tag[l].fp ? FP_LANES[l] : INT_LANES[l]));

    a_wake_shadow_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
      wk_valid[l] && !SHADOW_LANES[l] |-> wk_shadow[l] == '0);
  end

  for (genvar i = 0; i < WIDTH; i++) begin : g_ds
    a_ds_write_not_p0 :
    assert property (@(posedge clk) disable iff (!rst_n) dst_valid[i] |-> dst_tag[i].preg != '0);

    a_ds_producer_integer :
    assert property (@(posedge clk) disable iff (!rst_n)
      dst_valid[i] && dst_prod_valid[i] |-> !dst_tag[i].fp);

    // an empty lane holds whatever payload reset left in the DS registers
    a_ds_third_source_fp :
    assert property (@(posedge clk) disable iff (!rst_n)
      ds_valid[i] |-> src_tag[i][2].fp || src_tag[i][2].preg == '0);
  end

  // ---------------------------------------------------------------------------
  // Picks seen on the ports obey the blocks and the cancels of their pick cycle
  // ---------------------------------------------------------------------------
  logic    [NUM_PORTS-1:0][NUM_CLASSES-1:0] block_q;
  shadow_t                                  cancel_q;
  logic                                     started_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_q   <= '0;
      cancel_q  <= '0;
      started_q <= 1'b0;
    end else begin
      block_q   <= block;
      cancel_q  <= cancel_mask;
      started_q <= 1'b1;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_pick_not_blocked :
    assert property (@(posedge clk) disable iff (!rst_n)
      started_q && iss_valid[p] |-> !block_q[p][iss_pkt[p].cls]);

    a_pick_not_cancelled :
    assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid[p] |-> (iss_pkt[p].shadow & cancel_q) == '0);
  end

  // ---------------------------------------------------------------------------
  // Divider reports
  // ---------------------------------------------------------------------------
  a_div_report_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(div_acc && div_rej));

  a_fdiv_report_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(fdiv_acc && fdiv_rej));

  a_div_report_for_sent :
  assert property (@(posedge clk) disable iff (!rst_n) div_acc || div_rej |-> div_sent);

  a_fdiv_report_for_sent :
  assert property (@(posedge clk) disable iff (!rst_n) fdiv_acc || fdiv_rej |-> fdiv_sent);

  a_div_lat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    div_acc |-> div_acc_lat >= lat_t'(DIV_LAT_MIN) && div_acc_lat <= lat_t'(DIV_LAT_MAX));

  a_fdiv_lat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fdiv_acc |-> fdiv_acc_lat >= lat_t'(FDIV_LAT_MIN) && fdiv_acc_lat <= lat_t'(DIV_LAT_MAX));

  a_iq_div_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(iq_div_acc && iq_div_rej));

  a_iq_fdiv_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(iq_fdiv_acc && iq_fdiv_rej));

  a_iq_div_after_pins :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 iq_div_acc || iq_div_rej |-> $past(
      div_acc || div_rej
  ));

  a_iq_fdiv_after_pins :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 iq_fdiv_acc || iq_fdiv_rej |-> $past(
      fdiv_acc || fdiv_rej
  ));

  // ---------------------------------------------------------------------------
  // Writeback slots, tracked apart from the reservations
  // ---------------------------------------------------------------------------
  // Bit k of a port is the cycle k ahead. A packet in S+1 writes back in S+L+1,
  // and so does a divide accepted on the pins in S+2.
  logic [NUM_PORTS-1:0][AHEAD:0] land_q;
  logic [NUM_PORTS-1:0][AHEAD:0] land_d;
  logic [NUM_PORTS-1:0]          collide;

  always_comb begin
    land_d  = '0;
    collide = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int lat = class_lat(iss_pkt[p].cls);
      land_d[p] = land_q[p];
      if (iss_valid[p] && lat > 0) begin
        if (land_d[p][lat]) collide[p] = 1'b1;
        land_d[p][lat] = 1'b1;
      end
      if (p == P_DIV && div_acc && int'(div_acc_lat) >= 1 && int'(div_acc_lat) <= AHEAD) begin
        if (land_d[p][div_acc_lat-1]) collide[p] = 1'b1;
        land_d[p][div_acc_lat-1] = 1'b1;
      end
      if (p == P_FDIV && fdiv_acc && int'(fdiv_acc_lat) >= 1 && int'(fdiv_acc_lat) <= AHEAD) begin
        if (land_d[p][fdiv_acc_lat-1]) collide[p] = 1'b1;
        land_d[p][fdiv_acc_lat-1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) land_q[p] <= {1'b0, land_d[p][AHEAD:1]};
    end
  end

  a_no_writeback_collision :
  assert property (@(posedge clk) disable iff (!rst_n) collide == '0);

endmodule
