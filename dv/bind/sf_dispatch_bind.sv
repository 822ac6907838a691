// =============================================================================
// sf_dispatch_bind.sv : binds the dispatch checker
// =============================================================================

bind sf_dispatch sf_dispatch_chk #(
    .SUM_W(SUM_W)
) u_sf_dispatch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rn_valid      (rn.valid),
    .rn_tid        (rn.tid),
    .rn_alloc      (rn.alloc),
    .rn_dst        (rn.dst),
    .rn_src1       (rn.src1),
    .rn_src2       (rn.src2),
    .rn_src3       (rn.src3),
    .ds_valid      (ds_valid_q),
    .lane_valid    (iq_ds.valid),
    .lane_queue    (iq_ds.queue),
    .lane_port     (iq_ds.port),
    .lane_cls      (iq_ds.cls),
    .std_valid     (WIDTH'(iq_ds.std_valid)),
    .rn1_valid     (ts.valid),
    .rn1_tid       (ts.tid),
    .rn1_seq       (ts.seq),
    .rn1_uop       (ts.uop),
    .rn2_valid     (rn2_valid_q),
    .rn2_live      (rn2_live),
    .rn2_tid       (rn2_tid_q),
    .rn2_takes     (rn2_takes_q),
    .ds_stage_valid(ds_valid_q),
    .ds_tid        (ds_tid_q),
    .ds_seq        (ds_seq_q),
    .ds_takes      (ds_takes_q),
    .rob_valid     (rob_ds.valid),
    .rob_tid       (rob_ds.tid),
    .rob_seq       (rob_ds.seq),
    .rob_cls       (rob_ds.cls),
    .kill_valid    (kill.valid),
    .kill_seq      (kill.seq),
    .ld_total      (ld_total),
    .st_total      (st_total),
    .occ           (occ),
    .part          (part),
    .limit         (ctl.limit)
);
