// stub
module sf_thread_sel import sf_build_pkg::*, sf_pkg::*; (
  input logic clk,
  input logic rst_n,
  input  logic [NUM_THREADS-1:0][WIDTH-1:0] in_valid,
  input  uop_t [NUM_THREADS-1:0][WIDTH-1:0] in_uop,
  output logic [NUM_THREADS-1:0] in_ready,
  sf_ts_if.src ts,
  sf_allow_if.dst allow,
  sf_recov_if.ts recov,
  sf_kill_if.dst kill,
  sf_ctl_if.unit ctl,
  sf_stat_if.ts stat
);
endmodule
