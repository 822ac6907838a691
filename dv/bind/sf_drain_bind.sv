// =============================================================================
// sf_drain_bind.sv : binds the drained-count checker to the engine
// =============================================================================

bind sf_engine sf_drain_chk u_drain_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .idle    (thr.idle),
    .ts_valid(ts_grp.valid),
    .ts_tid  (ts_grp.tid),
    .int_occ (regcnt.int_occ),
    .fp_occ  (regcnt.fp_occ),
    .int_free(regcnt.int_free),
    .fp_free (regcnt.fp_free),
    .occ_reg (stat.occ),
    .map     (u_rat.u_table.map_q),
    .state   (ctl.state),
    .init    (ctl.init)
);
