// stub
module sf_freelist import sf_build_pkg::*, sf_pkg::*; (
  input logic clk,
  input logic rst_n,
  sf_rename_if.fl rename,
  sf_release_if.fl release_bus,
  sf_regcnt_if.fl regcnt,
  sf_ctl_if.unit ctl
);
endmodule
