// =============================================================================
// sf_iq_syn_top.sv : flat ports around sf_iq for unit timing
// =============================================================================

module sf_iq_syn_top
  import sf_build_pkg::*, sf_pkg::*;
#(
  localparam int NSRC = 3,
  localparam int STD_N = (STD_LANES > 0) ? STD_LANES : 1,
  localparam int NWK  = 16
) (
  input  logic                                       clk,
  input  logic                                       rst_n,

  // ---------------------------------------------------------------------------
  // Dispatch writes
  // ---------------------------------------------------------------------------
  input  logic      [WIDTH-1:0]                      iq_ds_valid,
  input  queue_t    [WIDTH-1:0]                      iq_ds_queue,
  input  port_t     [WIDTH-1:0]                      iq_ds_port,
  input  tid_t      [WIDTH-1:0]                      iq_ds_tid,
  input  seq_t      [WIDTH-1:0]                      iq_ds_seq,
  input  rob_id_t   [WIDTH-1:0]                      iq_ds_rob,
  input  op_class_e [WIDTH-1:0]                      iq_ds_cls,
  input  func_t     [WIDTH-1:0]                      iq_ds_func,
  input  psrc_t     [WIDTH-1:0][NSRC-1:0]            iq_ds_src,
  input  logic      [WIDTH-1:0][NSRC-1:0]            iq_ds_src_ready,
  input  shadow_t   [WIDTH-1:0][NSRC-1:0]            iq_ds_src_shadow,
  input  logic      [WIDTH-1:0][NSRC-1:0]            iq_ds_src_prod_valid,
  input  logic      [WIDTH-1:0][NSRC-1:0]            iq_ds_src_prod_b,
  input  iq_idx_t   [WIDTH-1:0][NSRC-1:0]            iq_ds_src_prod_idx,
  input  psrc_t     [WIDTH-1:0]                      iq_ds_dst,
  input  logic      [WIDTH-1:0]                      iq_ds_ckpt_valid,
  input  ckpt_id_t  [WIDTH-1:0]                      iq_ds_ckpt,
  input  logic      [STD_N-1:0]                      iq_ds_std_valid,
  input  psrc_t     [STD_N-1:0]                      iq_ds_std_src,
  input  logic      [STD_N-1:0]                      iq_ds_std_src_ready,
  input  shadow_t   [STD_N-1:0]                      iq_ds_std_src_shadow,
  input  logic      [STD_N-1:0]                      iq_ds_std_src_prod_valid,
  input  logic      [STD_N-1:0]                      iq_ds_std_src_prod_b,
  input  iq_idx_t   [STD_N-1:0]                      iq_ds_std_src_prod_idx,
  output iq_idx_t   [WIDTH-1:0]                      iq_ds_idx,
  output cnt_t      [NUM_QUEUES-1:0][NUM_THREADS-1:0] iq_ds_occ,
  output cnt_t      [NUM_QUEUES-1:0]                 iq_ds_free_cnt,
  output logic      [SLOT_W:0]                       iq_ds_ld_credit_ret,
  output logic      [SLOT_W:0]                       iq_ds_st_credit_ret,

  // ---------------------------------------------------------------------------
  // Issue ports and scheduler control
  // ---------------------------------------------------------------------------
  output logic    [NUM_PORTS-1:0]                    sched_iss_valid,
  output pkt_t    [NUM_PORTS-1:0]                    sched_iss_pkt,
  input  logic    [NWK-1:0]                          sched_wk_valid,
  input  ptag_t   [NWK-1:0]                          sched_wk_tag,
  input  shadow_t [NWK-1:0]                          sched_wk_shadow,
  input  logic    [NUM_PORTS-1:0][NUM_CLASSES-1:0]   sched_block,
  input  logic                                       sched_div_acc,
  input  logic                                       sched_div_rej,
  input  logic                                       sched_fdiv_acc,
  input  logic                                       sched_fdiv_rej,
  input  logic    [$clog2(SHADOW_SLOTS)-1:0]         sched_slot_now,
  input  shadow_t                                    sched_cancel_mask,
  input  shadow_t                                    sched_clear_mask,
  input  logic    [SHADOW_W-1:0]                     sched_ld_done,
  input  logic    [SHADOW_W-1:0]                     sched_ld_replay,

  // ---------------------------------------------------------------------------
  // Kill bus, configuration and status
  // ---------------------------------------------------------------------------
  input  logic          [NUM_THREADS-1:0]              kill_valid,
  input  seq_t          [NUM_THREADS-1:0]              kill_seq,
  input  thread_state_e [NUM_THREADS-1:0]              ctl_state,
  input  logic          [NUM_THREADS-1:0]              ctl_init,
  input  logic          [NUM_THREADS-1:0][3:0]         ctl_weight,
  input  logic          [5:0]                          ctl_starve_bound,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_limit,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_reserve,
  input  logic          [NUM_PORTS-1:0]                ctl_fence,
  input  logic          [7:0]                          ctl_replay_thresh,
  output logic          [NUM_PORTS-1:0]                stat_port_busy
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_iq_ds_if iq_ds ();
  sf_sched_if sched ();
  sf_kill_if  kill ();
  sf_ctl_if   ctl ();
  sf_stat_if  stat ();

  assign iq_ds.valid          = iq_ds_valid;
  assign iq_ds.queue          = iq_ds_queue;
  assign iq_ds.port           = iq_ds_port;
  assign iq_ds.tid            = iq_ds_tid;
  assign iq_ds.seq            = iq_ds_seq;
  assign iq_ds.rob            = iq_ds_rob;
  assign iq_ds.cls            = iq_ds_cls;
  assign iq_ds.func           = iq_ds_func;
  assign iq_ds.src            = iq_ds_src;
  assign iq_ds.src_ready      = iq_ds_src_ready;
  assign iq_ds.src_shadow     = iq_ds_src_shadow;
  assign iq_ds.src_prod_valid = iq_ds_src_prod_valid;
  assign iq_ds.src_prod_b     = iq_ds_src_prod_b;
  assign iq_ds.src_prod_idx   = iq_ds_src_prod_idx;
  assign iq_ds.dst            = iq_ds_dst;
  assign iq_ds.ckpt_valid     = iq_ds_ckpt_valid;
  assign iq_ds.ckpt           = iq_ds_ckpt;

  assign iq_ds.std_valid          = iq_ds_std_valid;
  assign iq_ds.std_src            = iq_ds_std_src;
  assign iq_ds.std_src_ready      = iq_ds_std_src_ready;
  assign iq_ds.std_src_shadow     = iq_ds_std_src_shadow;
  assign iq_ds.std_src_prod_valid = iq_ds_std_src_prod_valid;
  assign iq_ds.std_src_prod_b     = iq_ds_std_src_prod_b;
  assign iq_ds.std_src_prod_idx   = iq_ds_std_src_prod_idx;

  assign iq_ds_idx            = iq_ds.idx;
  assign iq_ds_occ            = iq_ds.occ;
  assign iq_ds_free_cnt       = iq_ds.free_cnt;
  assign iq_ds_ld_credit_ret  = iq_ds.ld_credit_ret;
  assign iq_ds_st_credit_ret  = iq_ds.st_credit_ret;

  assign sched_iss_valid      = sched.iss_valid;
  assign sched_iss_pkt        = sched.iss_pkt;
  assign sched.wk_valid       = sched_wk_valid;
  assign sched.wk_tag         = sched_wk_tag;
  assign sched.wk_shadow      = sched_wk_shadow;
  assign sched.block          = sched_block;
  assign sched.div_acc        = sched_div_acc;
  assign sched.div_rej        = sched_div_rej;
  assign sched.fdiv_acc       = sched_fdiv_acc;
  assign sched.fdiv_rej       = sched_fdiv_rej;
  assign sched.slot_now       = sched_slot_now;
  assign sched.cancel_mask    = sched_cancel_mask;
  assign sched.clear_mask     = sched_clear_mask;
  assign sched.ld_done        = sched_ld_done;
  assign sched.ld_replay      = sched_ld_replay;

  assign kill.valid           = kill_valid;
  assign kill.seq             = kill_seq;

  assign ctl.state            = ctl_state;
  assign ctl.init             = ctl_init;
  assign ctl.weight           = ctl_weight;
  assign ctl.starve_bound     = ctl_starve_bound;
  assign ctl.limit            = ctl_limit;
  assign ctl.reserve          = ctl_reserve;
  assign ctl.fence            = ctl_fence;
  assign ctl.replay_thresh    = ctl_replay_thresh;

  assign stat_port_busy       = stat.port_busy;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_iq u_iq (
    .clk   (clk),
    .rst_n (rst_n),
    .iq_ds (iq_ds.iq),
    .sched (sched.iq),
    .kill  (kill.dst),
    .ctl   (ctl.unit),
    .stat  (stat.iq)
  );

endmodule
