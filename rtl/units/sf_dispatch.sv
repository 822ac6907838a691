// stub
module sf_dispatch import sf_build_pkg::*, sf_pkg::*; (
  input logic clk,
  input logic rst_n,
  sf_ts_if.dst ts,
  sf_rn_if.ds rn,
  sf_ckpt_if.disp ckpt,
  sf_regcnt_if.disp regcnt,
  sf_allow_if.src allow,
  sf_rob_ds_if.disp rob_ds,
  sf_iq_ds_if.disp iq_ds,
  sf_busy_ds_if.disp busy_ds,
  sf_kill_if.dst kill,
  sf_ctl_if.unit ctl,
  sf_stat_if.disp stat,
  input logic [1:0] ld_grant,
  input logic [1:0] st_grant
);
endmodule
