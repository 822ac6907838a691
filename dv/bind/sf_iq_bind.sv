// =============================================================================
// sf_iq_bind.sv : issue-queue checker binding
// =============================================================================

bind sf_iq_queue sf_iq_chk #(
    .Q      (Q),
    .SRC_INT(int'(SRC_INT)),
    .SRC_FP (int'(SRC_FP))
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ds_valid   (ds_valid),
    .ds_killed  (ds_killed),
    .ds_port    (ds_port),
    .ds_cls     (ds_cls),
    .ds_src     (ds_src),
    .valid_q    (valid_q),
    .issued_q   (issued_q),
    .write      (write),
    .tid_q      (tid_q),
    .seq_q      (seq_q),
    .cls_q      (cls_q),
    .own_q      (own_q),
    .div_cnt_q  (div_cnt_q),
    .cancel_any (cancel_any),
    .port_grant (port_grant),
    .pick_valid (pick_valid),
    .pick_pkt   (pick_pkt),
    .block      (block),
    .kill_valid (kill_valid),
    .kill_seq   (kill_seq),
    .cancel_mask(cancel_mask),
    .ld_replay  (ld_replay),
    .div_acc    (div_acc),
    .div_rej    (div_rej),
    .fdiv_acc   (fdiv_acc),
    .fdiv_rej   (fdiv_rej)
);
