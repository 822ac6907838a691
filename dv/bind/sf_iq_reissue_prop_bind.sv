// =============================================================================
// sf_iq_reissue_prop_bind.sv : reissue once per cancel binding
// =============================================================================

bind sf_iq_queue sf_iq_reissue_prop_chk #(
    .Q(Q)
) u_reissue_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .pick_valid (pick_valid),
    .pick_pkt   (pick_pkt),
    .pick_idx   (pick_idx),
    .cancel_mask(cancel_mask),
    .clear_mask (clear_mask),
    .ld_replay  (ld_replay),
    .slot_now   (slot_now),
    .div_rej    (div_rej),
    .fdiv_rej   (fdiv_rej),
    .kill_valid (kill_valid),
    .kill_seq   (kill_seq),
    .valid      (valid_r),
    .issued     (issued_r)
);
