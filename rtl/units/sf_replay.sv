// stub
module sf_replay import sf_build_pkg::*, sf_pkg::*; (
  input logic clk,
  input logic rst_n,
  sf_sched_if.replay sched,
  sf_kill_if.dst kill,
  sf_ctl_if.unit ctl,
  sf_stat_if.replay stat,
  input logic [NUM_LD_PORTS-1:0] ld_resp_valid,
  input ld_resp_e [NUM_LD_PORTS-1:0] ld_resp_kind,
  output shadow_t skill_mask
);
endmodule
