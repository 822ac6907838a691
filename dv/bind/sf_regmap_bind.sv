// =============================================================================
// sf_regmap_bind.sv : binds the register map checker to the engine
// =============================================================================

bind sf_engine sf_regmap_chk u_regmap_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .map       (u_rat.u_table.map_q),
    .int_mapped(u_freelist.u_int.u_freelist_chk.mapped),
    .fp_mapped (u_freelist.u_fp.u_freelist_chk.mapped),
    .state     (ctl.state),
    .init      (ctl.init),
    .hold      (recov.hold)
);
