// =============================================================================
// sf_busy_slots.sv : result-slot reservations and class blocks per port
// =============================================================================

module sf_busy_slots
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] iss_valid,
    input pkt_t [NUM_PORTS-1:0] iss_pkt,

    // divider results announced this cycle, slot given in cycles ahead
    input logic div_claim,
    input lat_t div_ahead,
    input logic div_busy,
    input logic fdiv_claim,
    input lat_t fdiv_ahead,
    input logic fdiv_busy,

    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] block
);

  // slot k of a port is the cycle k ahead in which a consumer of the result
  // may be picked, one cycle before the result is written back
  localparam int AHEAD = DIV_LAT_MAX;

  typedef logic [AHEAD:0] hold_t;

  function automatic int class_lat(op_class_e cls);
    case (cls)
      OC_ALU, OC_BRANCH, OC_SYS: return LAT_ALU;
      OC_MUL:                    return LAT_MUL;
      OC_FPU:                    return LAT_FMA;
      OC_LOAD, OC_AMO:           return LAT_LOAD;
      default:                   return 0;
    endcase
  endfunction

  hold_t [NUM_PORTS-1:0] hold_q;
  hold_t [NUM_PORTS-1:0] hold_now;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int lat = class_lat(iss_pkt[p].cls);
      hold_now[p] = hold_q[p];

      // the op picked last cycle lands one cycle nearer than its latency
      if (iss_valid[p] && lat > 1) hold_now[p][lat-1] = 1'b1;

      if (p == P_DIV && div_claim && int'(div_ahead) <= AHEAD) hold_now[p][div_ahead] = 1'b1;
      if (p == P_FDIV && fdiv_claim && int'(fdiv_ahead) <= AHEAD) hold_now[p][fdiv_ahead] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) hold_q[p] <= {1'b0, hold_now[p][AHEAD:1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        automatic int lat = class_lat(op_class_e'(c));
        block[p][c] = PORT_CLASSES[p][c] && lat > 0 && hold_now[p][lat];
      end
      if (PORT_CLASSES[p][OC_DIV] && p == P_DIV) block[p][OC_DIV] = div_busy;
      if (PORT_CLASSES[p][OC_FDIV] && p == P_FDIV) block[p][OC_FDIV] = fdiv_busy;
    end
  end

endmodule
