// =============================================================================
// sf_cfg_apb.sv : APB4 transfer capture with registered responses
// =============================================================================

module sf_cfg_apb
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ERR_W = 10
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:2] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // decode of the transfer on the bus
    input  logic [     31:0] view,
    input  logic [ERR_W-1:0] refuse,
    output logic [     31:0] merged,

    // captured write, performed when the access phase completes
    output logic             write_fire,
    output logic [     11:2] write_addr,
    output logic [     15:0] write_data,
    output logic [ERR_W-1:0] write_ones,
    output logic [ERR_W-1:0] done_errors
);

  logic [     31:0] lane_mask;
  logic             capture;
  logic             done;
  logic             captured_q;
  logic             write_q;
  logic [     11:2] addr_q;
  logic [     15:0] data_q;
  logic [ERR_W-1:0] ones_q;
  logic [     31:0] rdata_q;
  logic [ERR_W-1:0] refuse_q;

  // ---------------------------------------------------------------------------
  // Byte lanes
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      lane_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  assign merged  = (view & ~lane_mask) | (pwdata & lane_mask);

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  // The transfer is decoded in its setup phase and answered from registers in
  // the access phase. An access phase whose setup fell inside reset is
  // captured late and answered one cycle later.
  assign capture = psel && !captured_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
      write_q    <= 1'b0;
      addr_q     <= '0;
      data_q     <= '0;
      ones_q     <= '0;
      rdata_q    <= '0;
      refuse_q   <= '0;
    end else begin
      if (!psel || (penable && captured_q)) begin
        captured_q <= 1'b0;
      end else begin
        captured_q <= 1'b1;
      end
      if (capture) begin
        write_q  <= pwrite;
        addr_q   <= paddr;
        data_q   <= merged[15:0];
        ones_q   <= pwdata[ERR_W-1:0] & lane_mask[ERR_W-1:0];
        rdata_q  <= (pwrite || refuse != '0) ? '0 : view;
        refuse_q <= refuse;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  assign done        = rst_n && psel && penable && captured_q;
  assign write_fire  = done && write_q && (refuse_q == '0);
  assign write_addr  = addr_q;
  assign write_data  = data_q;
  assign write_ones  = ones_q;
  assign done_errors = done ? refuse_q : '0;

  // The response flops clear at the end of the first reset cycle, so the
  // response is gated by rst_n to keep pready low in that cycle too.
  assign pready      = rst_n && captured_q;
  assign prdata      = rdata_q;
  assign pslverr     = rst_n && captured_q && (refuse_q != '0);

endmodule
