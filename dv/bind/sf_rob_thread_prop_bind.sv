// =============================================================================
// sf_rob_thread_prop_bind.sv : reorder buffer thread isolation binding
// =============================================================================

bind sf_rob sf_rob_thread_prop_chk u_rob_thread_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ds_valid   (rob_ds.valid),
    .ds_tid     (rob_ds.tid),
    .ds_seq     (rob_ds.seq),
    .ds_cls     (rob_ds.cls),
    .ds_adst    (rob_ds.adst),
    .ds_pdst    (rob_ds.pdst),
    .ds_br_tag  (rob_ds.br_tag),
    .ds_rob     (rob_ds.rob_id),
    .kill_valid (kill.valid),
    .kill_seq   (kill.seq),
    .init       (ctl.init),
    .hold       (recov.hold),
    .release_req(thr.release_req),
    .state      (ctl.state),
    .idle       (thr.idle),
    .rt_valid   (rt_valid),
    .rt         (rt),
    .seg_occ    (rob_ds.seg_occ),
    .tail_room  (rob_ds.tail_room),
    .ld_occ     (rob_ds.ld_occ),
    .st_occ     (rob_ds.st_occ)
);
