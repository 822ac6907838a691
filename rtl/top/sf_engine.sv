// =============================================================================
// sf_engine.sv : SMT rename, schedule and replay engine top level
// =============================================================================

module sf_engine
  import sf_build_pkg::*, sf_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // ---------------------------------------------------------------------------
  // Micro-op input lanes
  // ---------------------------------------------------------------------------
  input  logic [NUM_THREADS-1:0][WIDTH-1:0]    in_valid,
  input  uop_t [NUM_THREADS-1:0][WIDTH-1:0]    in_uop,
  output logic [NUM_THREADS-1:0]               in_ready,

  // ---------------------------------------------------------------------------
  // Issue ports
  // ---------------------------------------------------------------------------
  output logic [NUM_PORTS-1:0]                 is_valid,
  output pkt_t [NUM_PORTS-1:0]                 is_pkt,

  // ---------------------------------------------------------------------------
  // Kill bus and shadow kill
  // ---------------------------------------------------------------------------
  output logic [NUM_THREADS-1:0]               kill_valid,
  output seq_t [NUM_THREADS-1:0]               kill_seq,
  output shadow_t                              skill_mask,

  // ---------------------------------------------------------------------------
  // Writeback
  // ---------------------------------------------------------------------------
  input  logic    [NUM_PORTS-1:0]              wb_valid,
  input  tid_t    [NUM_PORTS-1:0]              wb_tid,
  input  rob_id_t [NUM_PORTS-1:0]              wb_rob,
  input  logic    [NUM_PORTS-1:0]              wb_exc,
  input  cause_t  [NUM_PORTS-1:0]              wb_cause,
  input  fflags_t [NUM_PORTS-1:0]              wb_fflags,

  // ---------------------------------------------------------------------------
  // Load responses and refills
  // ---------------------------------------------------------------------------
  input  logic     [NUM_LD_PORTS-1:0]          ld_resp_valid,
  input  ld_resp_e [NUM_LD_PORTS-1:0]          ld_resp_kind,
  input  tid_t     [NUM_LD_PORTS-1:0]          ld_resp_tid,
  input  rob_id_t  [NUM_LD_PORTS-1:0]          ld_resp_rob,
  input  logic     [NUM_LD_PORTS-1:0]          ld_resp_exc,
  input  cause_t   [NUM_LD_PORTS-1:0]          ld_resp_cause,

  input  logic     [NUM_LD_PORTS-1:0]          refill_valid,
  input  tid_t     [NUM_LD_PORTS-1:0]          refill_tid,
  input  rob_id_t  [NUM_LD_PORTS-1:0]          refill_rob,
  input  ptag_t    [NUM_LD_PORTS-1:0]          refill_tag,
  input  logic     [NUM_LD_PORTS-1:0]          refill_exc,
  input  cause_t   [NUM_LD_PORTS-1:0]          refill_cause,

  // ---------------------------------------------------------------------------
  // Divider reports
  // ---------------------------------------------------------------------------
  input  logic                                 div_acc,
  input  lat_t                                 div_acc_lat,
  input  logic                                 div_rej,
  input  logic                                 fdiv_acc,
  input  lat_t                                 fdiv_acc_lat,
  input  logic                                 fdiv_rej,

  // ---------------------------------------------------------------------------
  // Branch resolution
  // ---------------------------------------------------------------------------
  input  logic     [NUM_BR_PORTS-1:0]          br_valid,
  input  tid_t     [NUM_BR_PORTS-1:0]          br_tid,
  input  seq_t     [NUM_BR_PORTS-1:0]          br_seq,
  input  rob_id_t  [NUM_BR_PORTS-1:0]          br_rob,
  input  logic     [NUM_BR_PORTS-1:0]          br_ckpt_valid,
  input  ckpt_id_t [NUM_BR_PORTS-1:0]          br_ckpt,
  input  logic     [NUM_BR_PORTS-1:0]          br_mispredict,

  // ---------------------------------------------------------------------------
  // Load and store slot grants
  // ---------------------------------------------------------------------------
  input  logic [1:0]                           ld_grant,
  input  logic [1:0]                           st_grant,

  // ---------------------------------------------------------------------------
  // Retire and trap reports
  // ---------------------------------------------------------------------------
  output logic    [WIDTH-1:0]                  rt_valid,
  output retire_t [WIDTH-1:0]                  rt,

  output logic       [NUM_THREADS-1:0]         trap_valid,
  output trap_kind_e [NUM_THREADS-1:0]         trap_kind,
  output cause_t     [NUM_THREADS-1:0]         trap_cause,
  output seq_t       [NUM_THREADS-1:0]         trap_seq,
  output brtag_t     [NUM_THREADS-1:0]         trap_brtag,

  // ---------------------------------------------------------------------------
  // Thread control
  // ---------------------------------------------------------------------------
  input  logic [NUM_THREADS-1:0]               park_req,
  output logic [NUM_THREADS-1:0]               park_ack,
  input  logic [NUM_THREADS-1:0]               offline_req,
  output logic [NUM_THREADS-1:0]               offline_ack,
  input  logic [NUM_THREADS-1:0]               irq_req,
  output logic [NUM_THREADS-1:0]               irq_ack,

  // ---------------------------------------------------------------------------
  // APB4 configuration port
  // ---------------------------------------------------------------------------
  input  logic                                 psel,
  input  logic                                 penable,
  input  logic                                 pwrite,
  input  logic [11:0]                          paddr,
  input  logic [31:0]                          pwdata,
  input  logic [3:0]                           pstrb,
  input  logic [2:0]                           pprot,
  output logic [31:0]                          prdata,
  output logic                                 pready,
  output logic                                 pslverr,
  output logic                                 cfg_irq
);

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  sf_kill_if    kill_bus ();
  sf_ts_if      ts_grp ();
  sf_allow_if   allowance ();
  sf_rename_if  rename ();
  sf_release_if release_bus ();
  sf_regcnt_if  regcnt ();
  sf_ckpt_if    ckpt_bus ();
  sf_recov_if   recov ();
  sf_rn_if      rn_grp ();
  sf_rob_ds_if  rob_ds ();
  sf_iq_ds_if   iq_ds ();
  sf_busy_ds_if busy_ds ();
  sf_sched_if   sched ();
  sf_ctl_if     ctl ();
  sf_stat_if    stat ();
  sf_thr_if     thr ();

  logic    [      WIDTH-1:0] rob_rt_valid;
  logic    [NUM_THREADS-1:0] rob_trap_valid;
  logic    [NUM_THREADS-1:0] rob_irq_ack;
  shadow_t                   replay_skill_mask;

  logic   [NUM_THREADS-1:0][WIDTH-1:0] accepted;
  brtag_t [NUM_THREADS-1:0][WIDTH-1:0] accepted_br_tag;

  // Accepted lanes, for the branch tags of trap reports
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < WIDTH; j++) begin
        accepted[t][j]        = in_valid[t][j] && in_ready[t];
        accepted_br_tag[t][j] = in_uop[t][j].br_tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Thread select and rename
  // ---------------------------------------------------------------------------
  sf_thread_sel u_thread_sel (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_uop   (in_uop),
    .in_ready (in_ready),
    .ts       (ts_grp.src),
    .allow    (allowance.dst),
    .recov    (recov.ts),
    .kill     (kill_bus.dst),
    .ctl      (ctl.unit),
    .stat     (stat.ts)
  );

  sf_rat u_rat (
    .clk    (clk),
    .rst_n  (rst_n),
    .ts     (ts_grp.dst),
    .rename (rename.rat),
    .ckpt   (ckpt_bus.rat),
    .recov  (recov.rat),
    .kill   (kill_bus.dst),
    .ctl    (ctl.unit),
    .rn     (rn_grp.rat)
  );

  sf_freelist u_freelist (
    .clk     (clk),
    .rst_n   (rst_n),
    .rename  (rename.fl),
    .release_bus (release_bus.fl),
    .regcnt  (regcnt.fl),
    .ctl     (ctl.unit)
  );

  sf_ckpt u_ckpt (
    .clk   (clk),
    .rst_n (rst_n),
    .ts    (ts_grp.dst),
    .ckpt  (ckpt_bus.ckpt),
    .recov (recov.ckpt),
    .kill  (kill_bus.dst)
  );

  sf_dispatch u_dispatch (
    .clk      (clk),
    .rst_n    (rst_n),
    .ts       (ts_grp.dst),
    .rn       (rn_grp.ds),
    .ckpt     (ckpt_bus.disp),
    .regcnt   (regcnt.disp),
    .allow    (allowance.src),
    .rob_ds   (rob_ds.disp),
    .iq_ds    (iq_ds.disp),
    .busy_ds  (busy_ds.disp),
    .kill     (kill_bus.dst),
    .ctl      (ctl.unit),
    .stat     (stat.disp),
    .ld_grant (ld_grant),
    .st_grant (st_grant)
  );

  // ---------------------------------------------------------------------------
  // Reorder buffer and recovery
  // ---------------------------------------------------------------------------
  sf_rob u_rob (
    .clk           (clk),
    .rst_n         (rst_n),
    .rob_ds        (rob_ds.rob),
    .release_bus   (release_bus.rob),
    .recov         (recov.rob),
    .kill          (kill_bus.src),
    .thr           (thr.rob),
    .ctl           (ctl.unit),
    .stat          (stat.rob),
    .acc_valid     (accepted),
    .acc_br_tag    (accepted_br_tag),
    .wb_valid      (wb_valid),
    .wb_tid        (wb_tid),
    .wb_rob        (wb_rob),
    .wb_exc        (wb_exc),
    .wb_cause      (wb_cause),
    .wb_fflags     (wb_fflags),
    .ld_resp_valid (ld_resp_valid),
    .ld_resp_kind  (ld_resp_kind),
    .ld_resp_tid   (ld_resp_tid),
    .ld_resp_rob   (ld_resp_rob),
    .ld_resp_exc   (ld_resp_exc),
    .ld_resp_cause (ld_resp_cause),
    .refill_valid  (refill_valid),
    .refill_tid    (refill_tid),
    .refill_rob    (refill_rob),
    .refill_exc    (refill_exc),
    .refill_cause  (refill_cause),
    .br_valid      (br_valid),
    .br_tid        (br_tid),
    .br_seq        (br_seq),
    .br_rob        (br_rob),
    .br_ckpt_valid (br_ckpt_valid),
    .br_ckpt       (br_ckpt),
    .br_mispredict (br_mispredict),
    .rt_valid      (rob_rt_valid),
    .rt            (rt),
    .trap_valid    (rob_trap_valid),
    .trap_kind     (trap_kind),
    .trap_cause    (trap_cause),
    .trap_seq      (trap_seq),
    .trap_brtag    (trap_brtag),
    .irq_req       (irq_req),
    .irq_ack       (rob_irq_ack)
  );

  assign kill_seq   = kill_bus.seq;

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  sf_iq u_iq (
    .clk   (clk),
    .rst_n (rst_n),
    .iq_ds (iq_ds.iq),
    .sched (sched.iq),
    .kill  (kill_bus.dst),
    .ctl   (ctl.unit),
    .stat  (stat.iq)
  );

  assign is_pkt   = sched.iss_pkt;

  sf_busy u_busy (
    .clk          (clk),
    .rst_n        (rst_n),
    .busy_ds      (busy_ds.busy),
    .sched        (sched.busy),
    .kill         (kill_bus.dst),
    .refill_valid (refill_valid),
    .refill_tid   (refill_tid),
    .refill_tag   (refill_tag),
    .div_acc      (div_acc),
    .div_acc_lat  (div_acc_lat),
    .div_rej      (div_rej),
    .fdiv_acc     (fdiv_acc),
    .fdiv_acc_lat (fdiv_acc_lat),
    .fdiv_rej     (fdiv_rej)
  );

  sf_replay u_replay (
    .clk           (clk),
    .rst_n         (rst_n),
    .sched         (sched.replay),
    .kill          (kill_bus.dst),
    .ctl           (ctl.unit),
    .stat          (stat.replay),
    .ld_resp_valid (ld_resp_valid),
    .ld_resp_kind  (ld_resp_kind),
    .skill_mask    (replay_skill_mask)
  );

  // ---------------------------------------------------------------------------
  // Valid outputs held low in reset
  // ---------------------------------------------------------------------------
  // Reset is synchronous, so the output flops keep their old values during
  // the first reset cycle. Every valid and acknowledge is gated by rst_n to
  // keep it low from that cycle on.
  assign is_valid   = sched.iss_valid & {NUM_PORTS{rst_n}};
  assign kill_valid = kill_bus.valid & {NUM_THREADS{rst_n}};
  assign skill_mask = replay_skill_mask & {SHADOW_W{rst_n}};
  assign rt_valid   = rob_rt_valid & {WIDTH{rst_n}};
  assign trap_valid = rob_trap_valid & {NUM_THREADS{rst_n}};
  assign irq_ack    = rob_irq_ack & {NUM_THREADS{rst_n}};

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  sf_cfg u_cfg (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl         (ctl.cfg),
    .stat        (stat.cfg),
    .thr         (thr.cfg),
    .park_req    (park_req),
    .park_ack    (park_ack),
    .offline_req (offline_req),
    .offline_ack (offline_ack),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pprot       (pprot),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .cfg_irq     (cfg_irq)
  );

endmodule
