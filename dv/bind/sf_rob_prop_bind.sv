// =============================================================================
// sf_rob_prop_bind.sv : retire order property binding
// =============================================================================

bind sf_rob sf_rob_prop_chk u_rob_prop_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rt_valid  (rt_valid),
    .rt        (rt),
    .init      (ctl.init),
    .kill_valid(kill.valid),
    .kill_seq  (kill.seq)
);
