// =============================================================================
// sf_thread_sel_syn_top.sv : flat ports around sf_thread_sel for unit timing
// =============================================================================

module sf_thread_sel_syn_top
  import sf_build_pkg::*, sf_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,

  // ---------------------------------------------------------------------------
  // Micro-op input lanes
  // ---------------------------------------------------------------------------
  input  logic          [NUM_THREADS-1:0][WIDTH-1:0]   in_valid,
  input  uop_t          [NUM_THREADS-1:0][WIDTH-1:0]   in_uop,
  output logic          [NUM_THREADS-1:0]              in_ready,

  // ---------------------------------------------------------------------------
  // Group to rename
  // ---------------------------------------------------------------------------
  output logic          [WIDTH-1:0]                    ts_valid,
  output tid_t          [WIDTH-1:0]                    ts_tid,
  output seq_t          [WIDTH-1:0]                    ts_seq,
  output uop_t          [WIDTH-1:0]                    ts_uop,
  output logic          [WIDTH-1:0]                    ts_ckpt,
  output queue_t        [WIDTH-1:0]                    ts_queue,
  output port_t         [WIDTH-1:0]                    ts_port,

  // ---------------------------------------------------------------------------
  // Allowances and recovery
  // ---------------------------------------------------------------------------
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] allow_allow,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] allow_reach,
  input  logic          [NUM_THREADS-1:0][OFF_W:0]     allow_tail_room,
  input  logic                                         allow_int_b_first,
  input  cnt_t          [NUM_RES-1:0]                  allow_pool,
  input  logic          [NUM_THREADS-1:0]              recov_hold,
  input  logic          [NUM_BR_PORTS-1:0]             recov_res_valid,
  input  tid_t          [NUM_BR_PORTS-1:0]             recov_res_tid,
  input  seq_t          [NUM_BR_PORTS-1:0]             recov_res_seq,
  input  logic          [NUM_BR_PORTS-1:0]             recov_res_mispredict,
  input  logic          [NUM_BR_PORTS-1:0]             recov_res_ckpt_valid,
  input  ckpt_id_t      [NUM_BR_PORTS-1:0]             recov_res_ckpt,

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
  output stall_e        [NUM_THREADS-1:0]              stat_stall,
  output logic          [NUM_THREADS-1:0]              stat_ckpt_fallback,
  input  logic          [NUM_THREADS-1:0][SLOT_W:0]    stat_retired
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_ts_if    ts ();
  sf_allow_if allow ();
  sf_recov_if recov ();
  sf_kill_if  kill ();
  sf_ctl_if   ctl ();
  sf_stat_if  stat ();

  assign ts_valid = ts.valid;
  assign ts_tid   = ts.tid;
  assign ts_seq   = ts.seq;
  assign ts_uop   = ts.uop;
  assign ts_ckpt  = ts.ckpt;
  assign ts_queue = ts.queue;
  assign ts_port  = ts.port;

  assign allow.allow       = allow_allow;
  assign allow.reach       = allow_reach;
  assign allow.tail_room   = allow_tail_room;
  assign allow.int_b_first = allow_int_b_first;
  assign allow.pool        = allow_pool;

  assign recov.hold           = recov_hold;
  assign recov.res_valid      = recov_res_valid;
  assign recov.res_tid        = recov_res_tid;
  assign recov.res_seq        = recov_res_seq;
  assign recov.res_mispredict = recov_res_mispredict;
  assign recov.res_ckpt_valid = recov_res_ckpt_valid;
  assign recov.res_ckpt       = recov_res_ckpt;

  assign kill.valid = kill_valid;
  assign kill.seq   = kill_seq;

  assign ctl.state         = ctl_state;
  assign ctl.init          = ctl_init;
  assign ctl.weight        = ctl_weight;
  assign ctl.starve_bound  = ctl_starve_bound;
  assign ctl.limit         = ctl_limit;
  assign ctl.reserve       = ctl_reserve;
  assign ctl.fence         = ctl_fence;
  assign ctl.replay_thresh = ctl_replay_thresh;

  assign stat_stall         = stat.stall;
  assign stat_ckpt_fallback = stat.ckpt_fallback;
  assign stat.retired       = stat_retired;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_thread_sel u_thread_sel (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_uop   (in_uop),
    .in_ready (in_ready),
    .ts       (ts.src),
    .allow    (allow.dst),
    .recov    (recov.ts),
    .kill     (kill.dst),
    .ctl      (ctl.unit),
    .stat     (stat.ts)
  );

endmodule
