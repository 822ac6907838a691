// =============================================================================
// sf_thread_sel_bind.sv : binds the thread select checker
// =============================================================================

bind sf_thread_sel sf_thread_sel_chk u_sf_thread_sel_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .g_valid     (g_valid),
    .g_tid       (g_tid),
    .g_seq       (g_seq),
    .g_dec       (g_dec),
    .g_ckpt      (g_ckpt),
    .g_queue     (g_queue),
    .g_port      (g_port),
    .rank0       (rank0),
    .ranked      (ranked),
    .active      (active),
    .hold        (recov.hold),
    .kill_valid  (kill.valid),
    .idle        (idle),
    .in_ready    (in_ready),
    .staged      (staged),
    .fence       (ctl.fence),
    .starve_bound(ctl.starve_bound),
    .win_valid   (win_valid),
    .win_dec     (win_dec),
    .win_uop     (win_uop),
    .allow       (allow.allow),
    .reach       (allow.reach),
    .pool        (allow.pool),
    .room_short  (room_short),
    .fit_open    (open),
    .fit_rest    (fit_rest)
);
