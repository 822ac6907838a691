// =============================================================================
// sf_rat_table_bind.sv : alias-table checker binding
// =============================================================================

bind sf_rat_table sf_rat_table_chk #(
    .ENTRY_W(ENTRY_W)
) u_rat_table_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .map_q     (map_q),
    .map_d     (map_d),
    .wr_valid  (wr_valid),
    .wr_tid    (wr_tid),
    .wr_entry  (wr_entry),
    .undo_valid(undo_valid),
    .undo_tid  (undo_tid),
    .undo_entry(undo_entry),
    .rs_valid  (rs_valid),
    .rs_tid    (rs_tid),
    .init      (init)
);
