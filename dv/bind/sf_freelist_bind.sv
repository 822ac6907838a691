// =============================================================================
// sf_freelist_bind.sv : free list checker binding
// =============================================================================

bind sf_freelist_file sf_freelist_chk #(
    .PREGS(PREGS)
) u_freelist_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .free_q      (free_q),
    .count_q     (count_q),
    .push_valid_q(push_valid_q),
    .push_preg_q (push_preg_q),
    .head        (head),
    .avail       (avail),
    .alloc_valid (alloc_valid),
    .alloc_tid   (alloc_tid),
    .inc_valid   (inc_valid),
    .inc_preg    (inc_preg),
    .rel_valid   (rel_valid),
    .rel_preg    (rel_preg),
    .occ_valid   (occ_valid),
    .occ_tid     (occ_tid),
    .occ_q       (occ_q)
);
