// =============================================================================
// sf_engine_bind.sv : binds the engine port checker
// =============================================================================

bind sf_engine sf_engine_chk u_sf_engine_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .cfg_irq(cfg_irq)
);
