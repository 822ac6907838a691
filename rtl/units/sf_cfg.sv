// stub
module sf_cfg import sf_build_pkg::*, sf_pkg::*; (
  input logic clk,
  input logic rst_n,
  sf_ctl_if.cfg ctl,
  sf_stat_if.cfg stat,
  sf_thr_if.cfg thr,
  input logic [NUM_THREADS-1:0] park_req,
  output logic [NUM_THREADS-1:0] park_ack,
  input logic [NUM_THREADS-1:0] offline_req,
  output logic [NUM_THREADS-1:0] offline_ack,
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [11:0] paddr,
  input logic [31:0] pwdata,
  input logic [3:0] pstrb,
  input logic [2:0] pprot,
  output logic [31:0] prdata,
  output logic pready,
  output logic pslverr,
  output logic cfg_irq
);
endmodule
