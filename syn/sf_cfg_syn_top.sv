// =============================================================================
// sf_cfg_syn_top.sv : flat ports around sf_cfg for unit timing
// =============================================================================

module sf_cfg_syn_top
  import sf_build_pkg::*, sf_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,

  // ---------------------------------------------------------------------------
  // Configuration and status
  // ---------------------------------------------------------------------------
  output thread_state_e [NUM_THREADS-1:0]              ctl_state,
  output logic          [NUM_THREADS-1:0]              ctl_init,
  output logic          [NUM_THREADS-1:0][3:0]         ctl_weight,
  output logic          [5:0]                          ctl_starve_bound,
  output cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_limit,
  output cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_reserve,
  output logic          [NUM_PORTS-1:0]                ctl_fence,
  output logic          [7:0]                          ctl_replay_thresh,
  input  logic          [NUM_THREADS-1:0][SLOT_W:0]    stat_renamed,
  input  logic          [NUM_THREADS-1:0][SLOT_W:0]    stat_retired,
  input  logic          [NUM_THREADS-1:0][REPLAY_W-1:0] stat_replayed,
  input  stall_e        [NUM_THREADS-1:0]              stat_stall,
  input  logic          [NUM_THREADS-1:0]              stat_ckpt_fallback,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] stat_occ,
  input  cnt_t                                         stat_int_free,
  input  cnt_t                                         stat_fp_free,
  input  logic          [NUM_PORTS-1:0]                stat_port_busy,

  // ---------------------------------------------------------------------------
  // Thread control
  // ---------------------------------------------------------------------------
  output logic          [NUM_THREADS-1:0]              thr_flush_req,
  output logic          [NUM_THREADS-1:0]              thr_flush_report,
  output logic          [NUM_THREADS-1:0]              thr_release_req,
  input  logic          [NUM_THREADS-1:0]              thr_flush_ack,
  input  logic          [NUM_THREADS-1:0]              thr_release_done,
  input  logic          [NUM_THREADS-1:0]              thr_idle,

  // ---------------------------------------------------------------------------
  // Thread requests and APB4 port
  // ---------------------------------------------------------------------------
  input  logic          [NUM_THREADS-1:0]              park_req,
  output logic          [NUM_THREADS-1:0]              park_ack,
  input  logic          [NUM_THREADS-1:0]              offline_req,
  output logic          [NUM_THREADS-1:0]              offline_ack,
  input  logic                                         psel,
  input  logic                                         penable,
  input  logic                                         pwrite,
  input  logic          [11:0]                         paddr,
  input  logic          [31:0]                         pwdata,
  input  logic          [3:0]                          pstrb,
  input  logic          [2:0]                          pprot,
  output logic          [31:0]                         prdata,
  output logic                                         pready,
  output logic                                         pslverr,
  output logic                                         cfg_irq
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_ctl_if  ctl ();
  sf_stat_if stat ();
  sf_thr_if  thr ();

  assign ctl_state         = ctl.state;
  assign ctl_init          = ctl.init;
  assign ctl_weight        = ctl.weight;
  assign ctl_starve_bound  = ctl.starve_bound;
  assign ctl_limit         = ctl.limit;
  assign ctl_reserve       = ctl.reserve;
  assign ctl_fence         = ctl.fence;
  assign ctl_replay_thresh = ctl.replay_thresh;

  assign stat.renamed       = stat_renamed;
  assign stat.retired       = stat_retired;
  assign stat.replayed      = stat_replayed;
  assign stat.stall         = stat_stall;
  assign stat.ckpt_fallback = stat_ckpt_fallback;
  assign stat.occ           = stat_occ;
  assign stat.int_free      = stat_int_free;
  assign stat.fp_free       = stat_fp_free;
  assign stat.port_busy     = stat_port_busy;

  assign thr_flush_req    = thr.flush_req;
  assign thr_flush_report = thr.flush_report;
  assign thr_release_req  = thr.release_req;
  assign thr.flush_ack    = thr_flush_ack;
  assign thr.release_done = thr_release_done;
  assign thr.idle         = thr_idle;

  // ---------------------------------------------------------------------------
  // Unit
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
