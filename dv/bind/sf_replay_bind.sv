// =============================================================================
// sf_replay_bind.sv : binds the replay checker
// =============================================================================

// The wakeup lanes are not inputs of the replay unit. They come from the busy
// table beside it, named u_busy in the engine and in the unit testbench.
bind sf_replay sf_replay_chk u_sf_replay_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_now     (slot_q),
    .cancel_mask  (cancel),
    .clear_mask   (confirm),
    .ld_done      (done),
    .ld_replay    (replay),
    .skill_mask   (skill_mask),
    .throttle     (throttle_q),
    .window       (window_q),
    .ld_resp_valid(ld_resp_valid),
    .ld_resp_kind (ld_resp_kind),
    .rec_valid    (rec_valid),
    .rec_drop     (rec_drop),
    .rec_killed   (rec_killed),
    .rec_tid      (rec_tid),
    .rec_seq      (rec_seq),
    .iss_valid    (sched.iss_valid),
    .iss_pkt      (sched.iss_pkt),
    .kill_valid   (kill.valid),
    .kill_seq     (kill.seq),
    .clear_prev   (clear_prev_q),
    .wk_valid     (u_busy.sched.wk_valid),
    .wk_tag       (u_busy.sched.wk_tag),
    .wk_shadow    (u_busy.sched.wk_shadow)
);
