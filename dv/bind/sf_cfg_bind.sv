// =============================================================================
// sf_cfg_bind.sv : binds the configuration unit checker
// =============================================================================

bind sf_cfg sf_cfg_chk u_sf_cfg_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .pslverr     (pslverr),
    .mode        (mode_q),
    .busy        (busy),
    .state       (ctl.state),
    .init        (ctl.init),
    .weight      (ctl.weight),
    .starve_bound(ctl.starve_bound),
    .limit       (ctl.limit),
    .reserve     (ctl.reserve),
    .fence       (ctl.fence),
    .park_req    (park_req_q),
    .park_ack    (park_ack),
    .flush_req   (thr.flush_req),
    .flush_ack   (thr.flush_ack),
    .release_req (thr.release_req),
    .release_done(thr.release_done)
);
