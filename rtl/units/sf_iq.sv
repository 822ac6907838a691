// stub
module sf_iq import sf_build_pkg::*, sf_pkg::*; (
  input logic clk,
  input logic rst_n,
  sf_iq_ds_if.iq iq_ds,
  sf_sched_if.iq sched,
  sf_kill_if.dst kill,
  sf_ctl_if.unit ctl,
  sf_stat_if.iq stat
);
endmodule
