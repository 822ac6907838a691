// =============================================================================
// sf_rat_thread_prop_bind.sv : alias-table thread isolation binding
// =============================================================================

bind sf_rat sf_rat_thread_prop_chk u_rat_thread_prop_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ts_valid  (ts.valid),
    .ts_tid    (ts.tid),
    .ts_seq    (ts.seq),
    .ts_uop    (ts.uop),
    .kill_valid(kill.valid),
    .kill_seq  (kill.seq),
    .init      (ctl.init),
    .undo_valid(recov.undo_valid),
    .undo_tid  (recov.undo_tid),
    .rs_valid  (ckpt.rs_valid),
    .rs_tid    (ckpt.rs_tid),
    .rn_valid  (rn.valid),
    .rn_tid    (rn.tid),
    .rn_uop    (rn.uop),
    .rn_dst    (rn.dst),
    .map       (u_table.map_q)
);
