// =============================================================================
// sf_dispatch_bind.sv : binds the dispatch checker
// =============================================================================

bind sf_dispatch sf_dispatch_chk #(
    .SUM_W(SUM_W)
) u_sf_dispatch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rn_valid  (rn.valid),
    .ds_valid  (ds_valid_q),
    .lane_valid(iq_ds.valid),
    .lane_queue(iq_ds.queue),
    .lane_port (iq_ds.port),
    .lane_tid  (iq_ds.tid),
    .lane_seq  (iq_ds.seq),
    .lane_rob  (iq_ds.rob),
    .lane_cls  (iq_ds.cls),
    .ld_total  (ld_total),
    .st_total  (st_total),
    .occ       (occ),
    .part      (part),
    .limit     (ctl.limit)
);
