// =============================================================================
// sf_ckpt_thread_prop_bind.sv : checkpoint thread isolation binding
// =============================================================================

bind sf_ckpt sf_ckpt_thread_prop_chk u_ckpt_thread_prop_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ts_valid  (ts.valid),
    .ts_tid    (ts.tid),
    .ts_ckpt   (ts.ckpt),
    .kill_valid(kill.valid),
    .req_valid (recov.req_valid),
    .req_tid   (recov.req_tid),
    .res_valid (recov.res_valid),
    .res_tid   (recov.res_tid),
    .snap_valid(ckpt.snap_valid),
    .snap_tid  (ckpt.snap_tid),
    .snap_id   (ckpt.snap_id),
    .used      (used_q),
    .owner     (owner_q),
    .branch_seq(branch_seq_q),
    .map       (map_q),
    .occ       (ckpt.occ)
);
