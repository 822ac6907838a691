// stub
module sf_ckpt import sf_build_pkg::*, sf_pkg::*; (
  input logic clk,
  input logic rst_n,
  sf_ts_if.dst ts,
  sf_ckpt_if.ckpt ckpt,
  sf_recov_if.ckpt recov,
  sf_kill_if.dst kill
);
endmodule
