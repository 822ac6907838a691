// stub
module sf_rat import sf_build_pkg::*, sf_pkg::*; (
  input logic clk,
  input logic rst_n,
  sf_ts_if.dst ts,
  sf_rename_if.rat rename,
  sf_ckpt_if.rat ckpt,
  sf_recov_if.rat recov,
  sf_kill_if.dst kill,
  sf_ctl_if.unit ctl,
  sf_rn_if.rat rn
);
endmodule
