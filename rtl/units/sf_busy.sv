// stub
module sf_busy import sf_build_pkg::*, sf_pkg::*; (
  input logic clk,
  input logic rst_n,
  sf_busy_ds_if.busy busy_ds,
  sf_sched_if.busy sched,
  sf_kill_if.dst kill,
  input logic [NUM_LD_PORTS-1:0] refill_valid,
  input tid_t [NUM_LD_PORTS-1:0] refill_tid,
  input ptag_t [NUM_LD_PORTS-1:0] refill_tag,
  input logic div_acc,
  input lat_t div_acc_lat,
  input logic div_rej,
  input logic fdiv_acc,
  input lat_t fdiv_acc_lat,
  input logic fdiv_rej
);
endmodule
