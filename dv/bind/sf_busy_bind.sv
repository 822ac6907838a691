// =============================================================================
// sf_busy_bind.sv : binds the busy table checker
// =============================================================================

// The busy table has no lane valid bits of its own. They come from the
// renamed group of the enclosing level (rn_grp in the engine and in the unit
// testbench), so that an empty DS lane is not judged.
bind sf_busy sf_busy_chk u_sf_busy_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .iss_valid     (sched.iss_valid),
    .iss_pkt       (sched.iss_pkt),
    .block         (sched.block),
    .cancel_mask   (sched.cancel_mask),
    .clear_mask    (sched.clear_mask),
    .wk_valid      (lane_valid),
    .wk_tag        (lane_tag),
    .wk_shadow     (lane_shadow),
    .ds_valid      (rn_grp.valid),
    .dst_valid     (busy_ds.dst_valid),
    .dst_tag       (busy_ds.dst_tag),
    .dst_prod_valid(busy_ds.dst_prod_valid),
    .src_tag       (busy_ds.src_tag),
    .div_acc       (div_acc),
    .div_acc_lat   (div_acc_lat),
    .div_rej       (div_rej),
    .div_sent      (u_div.sent_q.valid),
    .fdiv_acc      (fdiv_acc),
    .fdiv_acc_lat  (fdiv_acc_lat),
    .fdiv_rej      (fdiv_rej),
    .fdiv_sent     (u_fdiv.sent_q.valid),
    .iq_div_acc    (sched.div_acc),
    .iq_div_rej    (sched.div_rej),
    .iq_fdiv_acc   (sched.fdiv_acc),
    .iq_fdiv_rej   (sched.fdiv_rej)
);
