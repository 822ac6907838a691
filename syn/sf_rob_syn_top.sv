// =============================================================================
// sf_rob_syn_top.sv : flat ports around sf_rob for unit timing
// =============================================================================

module sf_rob_syn_top
  import sf_build_pkg::*, sf_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,

  // ---------------------------------------------------------------------------
  // Dispatch writes
  // ---------------------------------------------------------------------------
  input  logic          [WIDTH-1:0]                    rob_ds_valid,
  input  tid_t          [WIDTH-1:0]                    rob_ds_tid,
  input  seq_t          [WIDTH-1:0]                    rob_ds_seq,
  input  op_class_e     [WIDTH-1:0]                    rob_ds_cls,
  input  areg_t         [WIDTH-1:0]                    rob_ds_adst,
  input  ptag_t         [WIDTH-1:0]                    rob_ds_pdst,
  input  preg_t         [WIDTH-1:0]                    rob_ds_pold,
  input  logic          [WIDTH-1:0]                    rob_ds_alloc,
  input  logic          [WIDTH-1:0]                    rob_ds_done,
  input  logic          [WIDTH-1:0]                    rob_ds_two_halves,
  input  logic          [WIDTH-1:0]                    rob_ds_ckpt_valid,
  input  ckpt_id_t      [WIDTH-1:0]                    rob_ds_ckpt,
  input  brtag_t        [WIDTH-1:0]                    rob_ds_br_tag,
  input  logic          [WIDTH-1:0]                    rob_ds_serial,
  output rob_id_t       [WIDTH-1:0]                    rob_ds_rob_id,
  output cnt_t          [NUM_THREADS-1:0]              rob_ds_seg_occ,
  output cnt_t                                         rob_ds_seg_free,
  output logic          [NUM_THREADS-1:0][OFF_W:0]     rob_ds_tail_room,

  // ---------------------------------------------------------------------------
  // Releases and recovery
  // ---------------------------------------------------------------------------
  output logic          [WIDTH-1:0]                    release_bus_rel_valid,
  output ptag_t         [WIDTH-1:0]                    release_bus_rel_tag,
  output logic          [WIDTH-1:0]                    release_bus_occ_valid,
  output tid_t          [WIDTH-1:0]                    release_bus_occ_tid,
  output logic          [WIDTH-1:0]                    release_bus_occ_fp,
  output logic                                         recov_req_valid,
  output tid_t                                         recov_req_tid,
  output logic                                         recov_req_commit,
  output ckpt_id_t                                     recov_req_ckpt,
  output preg_t         [MAP_ENTRIES-1:0]              recov_cm_map,
  output logic          [WIDTH-1:0]                    recov_undo_valid,
  output tid_t                                         recov_undo_tid,
  output areg_t         [WIDTH-1:0]                    recov_undo_areg,
  output preg_t         [WIDTH-1:0]                    recov_undo_preg,
  output logic          [NUM_THREADS-1:0]              recov_hold,
  output logic          [NUM_BR_PORTS-1:0]             recov_res_valid,
  output tid_t          [NUM_BR_PORTS-1:0]             recov_res_tid,
  output seq_t          [NUM_BR_PORTS-1:0]             recov_res_seq,
  output logic          [NUM_BR_PORTS-1:0]             recov_res_mispredict,
  output logic          [NUM_BR_PORTS-1:0]             recov_res_ckpt_valid,
  output ckpt_id_t      [NUM_BR_PORTS-1:0]             recov_res_ckpt,

  // ---------------------------------------------------------------------------
  // Kill bus, thread control and status
  // ---------------------------------------------------------------------------
  output logic          [NUM_THREADS-1:0]              kill_valid,
  output seq_t          [NUM_THREADS-1:0]              kill_seq,
  input  logic          [NUM_THREADS-1:0]              thr_flush_req,
  input  logic          [NUM_THREADS-1:0]              thr_flush_report,
  input  logic          [NUM_THREADS-1:0]              thr_release_req,
  output logic          [NUM_THREADS-1:0]              thr_flush_ack,
  output logic          [NUM_THREADS-1:0]              thr_release_done,
  output logic          [NUM_THREADS-1:0]              thr_idle,
  input  thread_state_e [NUM_THREADS-1:0]              ctl_state,
  input  logic          [NUM_THREADS-1:0]              ctl_init,
  input  logic          [NUM_THREADS-1:0][3:0]         ctl_weight,
  input  logic          [5:0]                          ctl_starve_bound,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_limit,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_reserve,
  input  logic          [NUM_PORTS-1:0]                ctl_fence,
  input  logic          [7:0]                          ctl_replay_thresh,
  output logic          [NUM_THREADS-1:0][SLOT_W:0]    stat_retired,

  // ---------------------------------------------------------------------------
  // Completions, resolutions and reports
  // ---------------------------------------------------------------------------
  input  logic          [NUM_PORTS-1:0]                wb_valid,
  input  tid_t          [NUM_PORTS-1:0]                wb_tid,
  input  rob_id_t       [NUM_PORTS-1:0]                wb_rob,
  input  logic          [NUM_PORTS-1:0]                wb_exc,
  input  cause_t        [NUM_PORTS-1:0]                wb_cause,
  input  fflags_t       [NUM_PORTS-1:0]                wb_fflags,
  input  logic          [NUM_LD_PORTS-1:0]             ld_resp_valid,
  input  ld_resp_e      [NUM_LD_PORTS-1:0]             ld_resp_kind,
  input  tid_t          [NUM_LD_PORTS-1:0]             ld_resp_tid,
  input  rob_id_t       [NUM_LD_PORTS-1:0]             ld_resp_rob,
  input  logic          [NUM_LD_PORTS-1:0]             ld_resp_exc,
  input  cause_t        [NUM_LD_PORTS-1:0]             ld_resp_cause,
  input  logic          [NUM_LD_PORTS-1:0]             refill_valid,
  input  tid_t          [NUM_LD_PORTS-1:0]             refill_tid,
  input  rob_id_t       [NUM_LD_PORTS-1:0]             refill_rob,
  input  logic          [NUM_LD_PORTS-1:0]             refill_exc,
  input  cause_t        [NUM_LD_PORTS-1:0]             refill_cause,
  input  logic          [NUM_BR_PORTS-1:0]             br_valid,
  input  tid_t          [NUM_BR_PORTS-1:0]             br_tid,
  input  seq_t          [NUM_BR_PORTS-1:0]             br_seq,
  input  rob_id_t       [NUM_BR_PORTS-1:0]             br_rob,
  input  logic          [NUM_BR_PORTS-1:0]             br_ckpt_valid,
  input  ckpt_id_t      [NUM_BR_PORTS-1:0]             br_ckpt,
  input  logic          [NUM_BR_PORTS-1:0]             br_mispredict,
  output logic          [WIDTH-1:0]                    rt_valid,
  output retire_t       [WIDTH-1:0]                    rt,
  output logic          [NUM_THREADS-1:0]              trap_valid,
  output trap_kind_e    [NUM_THREADS-1:0]              trap_kind,
  output cause_t        [NUM_THREADS-1:0]              trap_cause,
  output seq_t          [NUM_THREADS-1:0]              trap_seq,
  output brtag_t        [NUM_THREADS-1:0]              trap_brtag,
  input  logic          [NUM_THREADS-1:0]              irq_req,
  output logic          [NUM_THREADS-1:0]              irq_ack
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_rob_ds_if  rob_ds ();
  sf_release_if release_bus ();
  sf_recov_if   recov ();
  sf_kill_if    kill ();
  sf_thr_if     thr ();
  sf_ctl_if     ctl ();
  sf_stat_if    stat ();

  assign rob_ds.valid      = rob_ds_valid;
  assign rob_ds.tid        = rob_ds_tid;
  assign rob_ds.seq        = rob_ds_seq;
  assign rob_ds.cls        = rob_ds_cls;
  assign rob_ds.adst       = rob_ds_adst;
  assign rob_ds.pdst       = rob_ds_pdst;
  assign rob_ds.pold       = rob_ds_pold;
  assign rob_ds.alloc      = rob_ds_alloc;
  assign rob_ds.done       = rob_ds_done;
  assign rob_ds.two_halves = rob_ds_two_halves;
  assign rob_ds.ckpt_valid = rob_ds_ckpt_valid;
  assign rob_ds.ckpt       = rob_ds_ckpt;
  assign rob_ds.br_tag     = rob_ds_br_tag;
  assign rob_ds.serial     = rob_ds_serial;
  assign rob_ds_rob_id     = rob_ds.rob_id;
  assign rob_ds_seg_occ    = rob_ds.seg_occ;
  assign rob_ds_seg_free   = rob_ds.seg_free;
  assign rob_ds_tail_room  = rob_ds.tail_room;

  assign release_bus_rel_valid = release_bus.rel_valid;
  assign release_bus_rel_tag   = release_bus.rel_tag;
  assign release_bus_occ_valid = release_bus.occ_valid;
  assign release_bus_occ_tid   = release_bus.occ_tid;
  assign release_bus_occ_fp    = release_bus.occ_fp;

  assign recov_req_valid      = recov.req_valid;
  assign recov_req_tid        = recov.req_tid;
  assign recov_req_commit     = recov.req_commit;
  assign recov_req_ckpt       = recov.req_ckpt;
  assign recov_cm_map         = recov.cm_map;
  assign recov_undo_valid     = recov.undo_valid;
  assign recov_undo_tid       = recov.undo_tid;
  assign recov_undo_areg      = recov.undo_areg;
  assign recov_undo_preg      = recov.undo_preg;
  assign recov_hold           = recov.hold;
  assign recov_res_valid      = recov.res_valid;
  assign recov_res_tid        = recov.res_tid;
  assign recov_res_seq        = recov.res_seq;
  assign recov_res_mispredict = recov.res_mispredict;
  assign recov_res_ckpt_valid = recov.res_ckpt_valid;
  assign recov_res_ckpt       = recov.res_ckpt;

  assign kill_valid = kill.valid;
  assign kill_seq   = kill.seq;

  assign thr.flush_req    = thr_flush_req;
  assign thr.flush_report = thr_flush_report;
  assign thr.release_req  = thr_release_req;
  assign thr_flush_ack    = thr.flush_ack;
  assign thr_release_done = thr.release_done;
  assign thr_idle         = thr.idle;

  assign ctl.state         = ctl_state;
  assign ctl.init          = ctl_init;
  assign ctl.weight        = ctl_weight;
  assign ctl.starve_bound  = ctl_starve_bound;
  assign ctl.limit         = ctl_limit;
  assign ctl.reserve       = ctl_reserve;
  assign ctl.fence         = ctl_fence;
  assign ctl.replay_thresh = ctl_replay_thresh;

  assign stat_retired = stat.retired;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_rob u_rob (
    .clk           (clk),
    .rst_n         (rst_n),
    .rob_ds        (rob_ds.rob),
    .release_bus   (release_bus.rob),
    .recov         (recov.rob),
    .kill          (kill.src),
    .thr           (thr.rob),
    .ctl           (ctl.unit),
    .stat          (stat.rob),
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
    .rt_valid      (rt_valid),
    .rt            (rt),
    .trap_valid    (trap_valid),
    .trap_kind     (trap_kind),
    .trap_cause    (trap_cause),
    .trap_seq      (trap_seq),
    .trap_brtag    (trap_brtag),
    .irq_req       (irq_req),
    .irq_ack       (irq_ack)
  );

endmodule
