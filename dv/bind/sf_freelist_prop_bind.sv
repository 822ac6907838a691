// =============================================================================
// sf_freelist_prop_bind.sv : free list port property binding
// =============================================================================

bind sf_freelist sf_freelist_prop_chk u_freelist_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .int_head   (rename.int_head),
    .fp_head    (rename.fp_head),
    .int_avail  (rename.int_avail),
    .fp_avail   (rename.fp_avail),
    .alloc_valid(rename.alloc_valid),
    .alloc_fp   (rename.alloc_fp),
    .alloc_tid  (rename.alloc_tid),
    .inc_valid  (rename.inc_valid),
    .inc_tag    (rename.inc_tag),
    .rc_tag     (rename.rc_tag),
    .rc_extra   (rename.rc_extra),
    .rel_valid  (release_bus.rel_valid),
    .rel_tag    (release_bus.rel_tag),
    .occ_valid  (release_bus.occ_valid),
    .occ_tid    (release_bus.occ_tid),
    .occ_fp     (release_bus.occ_fp),
    .int_occ    (regcnt.int_occ),
    .fp_occ     (regcnt.fp_occ),
    .int_free   (regcnt.int_free),
    .fp_free    (regcnt.fp_free)
);
