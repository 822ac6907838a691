// =============================================================================
// sf_iq_prop_bind.sv : age matrix and pick property bindings
// =============================================================================

bind sf_iq_age sf_iq_age_prop_chk #(
    .ENTRIES(ENTRIES),
    .LANES  (LANES)
) u_age_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .lane_we    (lane_we),
    .lane_onehot(lane_onehot),
    .lane_before(lane_before),
    .elder      (elder)
);

bind sf_iq_pick sf_iq_pick_prop_chk #(
    .ENTRIES(ENTRIES)
) u_pick_prop_chk (
    .rst_n      (u_queue.rst_n),
    .req        (req),
    .spare_req  (spare_req),
    .sibling_req(sibling_req),
    .elder      (elder),
    .grant      (grant)
);
