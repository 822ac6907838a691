// =============================================================================
// sf_ckpt_bind.sv : binds the checkpoint store checker
// =============================================================================

bind sf_ckpt sf_ckpt_chk u_sf_ckpt_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ts_valid      (ts.valid),
    .ts_ckpt       (ts.ckpt),
    .take          (take),
    .used          (used_q),
    .owner         (owner_q),
    .branch_seq    (branch_seq_q),
    .alloc         (alloc),
    .release_mask  (release_mask),
    .rn2_valid     (ckpt.rn2_valid),
    .rn2_id        (ckpt.rn2_id),
    .snap_valid    (ckpt.snap_valid),
    .snap_tid      (ckpt.snap_tid),
    .snap_seq      (ckpt.snap_seq),
    .snap_id       (ckpt.snap_id),
    .rs_valid      (ckpt.rs_valid),
    .rs_tid        (ckpt.rs_tid),
    .occ           (ckpt.occ),
    .free_cnt      (ckpt.free_cnt),
    .req_valid     (recov.req_valid),
    .req_tid       (recov.req_tid),
    .req_commit    (recov.req_commit),
    .req_ckpt      (recov.req_ckpt),
    .res_valid     (recov.res_valid),
    .res_tid       (recov.res_tid),
    .res_seq       (recov.res_seq),
    .res_ckpt_valid(recov.res_ckpt_valid),
    .res_ckpt      (recov.res_ckpt)
);
