// =============================================================================
// tb_top.sv : top-level testbench around sf_engine
// =============================================================================

module tb_top;

  import sf_build_pkg::*;
  import sf_pkg::*;
  import sf_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  sf_tb_if bus (.clk(clk));

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  sf_engine dut (
    .clk           (clk),
    .rst_n         (bus.rst_n),
    .in_valid      (bus.in_valid),
    .in_uop        (bus.in_uop),
    .in_ready      (bus.in_ready),
    .is_valid      (bus.is_valid),
    .is_pkt        (bus.is_pkt),
    .kill_valid    (bus.kill_valid),
    .kill_seq      (bus.kill_seq),
    .skill_mask    (bus.skill_mask),
    .wb_valid      (bus.wb_valid),
    .wb_tid        (bus.wb_tid),
    .wb_rob        (bus.wb_rob),
    .wb_exc        (bus.wb_exc),
    .wb_cause      (bus.wb_cause),
    .wb_fflags     (bus.wb_fflags),
    .ld_resp_valid (bus.ld_resp_valid),
    .ld_resp_kind  (bus.ld_resp_kind),
    .ld_resp_tid   (bus.ld_resp_tid),
    .ld_resp_rob   (bus.ld_resp_rob),
    .ld_resp_exc   (bus.ld_resp_exc),
    .ld_resp_cause (bus.ld_resp_cause),
    .refill_valid  (bus.refill_valid),
    .refill_tid    (bus.refill_tid),
    .refill_rob    (bus.refill_rob),
    .refill_tag    (bus.refill_tag),
    .refill_exc    (bus.refill_exc),
    .refill_cause  (bus.refill_cause),
    .div_acc       (bus.div_acc),
    .div_acc_lat   (bus.div_acc_lat),
    .div_rej       (bus.div_rej),
    .fdiv_acc      (bus.fdiv_acc),
    .fdiv_acc_lat  (bus.fdiv_acc_lat),
    .fdiv_rej      (bus.fdiv_rej),
    .br_valid      (bus.br_valid),
    .br_tid        (bus.br_tid),
    .br_seq        (bus.br_seq),
    .br_rob        (bus.br_rob),
    .br_ckpt_valid (bus.br_ckpt_valid),
    .br_ckpt       (bus.br_ckpt),
    .br_mispredict (bus.br_mispredict),
    .ld_grant      (bus.ld_grant),
    .st_grant      (bus.st_grant),
    .rt_valid      (bus.rt_valid),
    .rt            (bus.rt),
    .trap_valid    (bus.trap_valid),
    .trap_kind     (bus.trap_kind),
    .trap_cause    (bus.trap_cause),
    .trap_seq      (bus.trap_seq),
    .trap_brtag    (bus.trap_brtag),
    .park_req      (bus.park_req),
    .park_ack      (bus.park_ack),
    .offline_req   (bus.offline_req),
    .offline_ack   (bus.offline_ack),
    .irq_req       (bus.irq_req),
    .irq_ack       (bus.irq_ack),
    .psel          (bus.psel),
    .penable       (bus.penable),
    .pwrite        (bus.pwrite),
    .paddr         (bus.paddr),
    .pwdata        (bus.pwdata),
    .pstrb         (bus.pstrb),
    .pprot         (bus.pprot),
    .prdata        (bus.prdata),
    .pready        (bus.pready),
    .pslverr       (bus.pslverr),
    .cfg_irq       (bus.cfg_irq)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    sf_tb_env env;
    env = new(bus);
    env.run();
  end

endmodule
