// =============================================================================
// sf_rat_syn_top.sv : flat ports around sf_rat for unit timing
// =============================================================================

module sf_rat_syn_top
  import sf_build_pkg::*, sf_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,

  // ---------------------------------------------------------------------------
  // Group from thread select
  // ---------------------------------------------------------------------------
  input  logic          [WIDTH-1:0]                    ts_valid,
  input  tid_t          [WIDTH-1:0]                    ts_tid,
  input  seq_t          [WIDTH-1:0]                    ts_seq,
  input  uop_t          [WIDTH-1:0]                    ts_uop,
  input  logic          [WIDTH-1:0]                    ts_ckpt,
  input  queue_t        [WIDTH-1:0]                    ts_queue,
  input  port_t         [WIDTH-1:0]                    ts_port,

  // ---------------------------------------------------------------------------
  // Free lists
  // ---------------------------------------------------------------------------
  input  preg_t         [WIDTH-1:0]                    rename_int_head,
  input  preg_t         [WIDTH-1:0]                    rename_fp_head,
  input  logic          [SLOT_W:0]                     rename_int_avail,
  input  logic          [SLOT_W:0]                     rename_fp_avail,
  input  logic          [WIDTH-1:0][2:0]               rename_rc_extra,
  output logic          [WIDTH-1:0]                    rename_alloc_valid,
  output logic          [WIDTH-1:0]                    rename_alloc_fp,
  output tid_t          [WIDTH-1:0]                    rename_alloc_tid,
  output logic          [WIDTH-1:0]                    rename_inc_valid,
  output ptag_t         [WIDTH-1:0]                    rename_inc_tag,
  output ptag_t         [WIDTH-1:0]                    rename_rc_tag,

  // ---------------------------------------------------------------------------
  // Checkpoints and recovery
  // ---------------------------------------------------------------------------
  input  logic          [WIDTH-1:0]                    ckpt_rn2_valid,
  input  ckpt_id_t      [WIDTH-1:0]                    ckpt_rn2_id,
  input  logic                                         ckpt_rs_valid,
  input  tid_t                                         ckpt_rs_tid,
  input  preg_t         [MAP_ENTRIES-1:0]              ckpt_rs_map,
  output logic          [1:0]                          ckpt_snap_valid,
  output tid_t          [1:0]                          ckpt_snap_tid,
  output seq_t          [1:0]                          ckpt_snap_seq,
  output ckpt_id_t      [1:0]                          ckpt_snap_id,
  output preg_t         [1:0][MAP_ENTRIES-1:0]         ckpt_snap_map,
  input  logic          [WIDTH-1:0]                    recov_undo_valid,
  input  tid_t                                         recov_undo_tid,
  input  areg_t         [WIDTH-1:0]                    recov_undo_areg,
  input  preg_t         [WIDTH-1:0]                    recov_undo_preg,

  // ---------------------------------------------------------------------------
  // Kill bus and configuration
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

  // ---------------------------------------------------------------------------
  // Renamed group
  // ---------------------------------------------------------------------------
  output logic          [WIDTH-1:0]                    rn_valid,
  output tid_t          [WIDTH-1:0]                    rn_tid,
  output seq_t          [WIDTH-1:0]                    rn_seq,
  output uop_t          [WIDTH-1:0]                    rn_uop,
  output psrc_t         [WIDTH-1:0]                    rn_src1,
  output psrc_t         [WIDTH-1:0]                    rn_src2,
  output psrc_t         [WIDTH-1:0]                    rn_src3,
  output psrc_t         [WIDTH-1:0]                    rn_dst,
  output preg_t         [WIDTH-1:0]                    rn_old,
  output logic          [WIDTH-1:0]                    rn_alloc,
  output logic          [WIDTH-1:0]                    rn_elim,
  output logic          [WIDTH-1:0]                    rn_zero
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_ts_if     ts ();
  sf_rename_if rename ();
  sf_ckpt_if   ckpt ();
  sf_recov_if  recov ();
  sf_kill_if   kill ();
  sf_ctl_if    ctl ();
  sf_rn_if     rn ();

  assign ts.valid = ts_valid;
  assign ts.tid   = ts_tid;
  assign ts.seq   = ts_seq;
  assign ts.uop   = ts_uop;
  assign ts.ckpt  = ts_ckpt;
  assign ts.queue = ts_queue;
  assign ts.port  = ts_port;

  assign rename.int_head    = rename_int_head;
  assign rename.fp_head     = rename_fp_head;
  assign rename.int_avail   = rename_int_avail;
  assign rename.fp_avail    = rename_fp_avail;
  assign rename.rc_extra    = rename_rc_extra;
  assign rename_alloc_valid = rename.alloc_valid;
  assign rename_alloc_fp    = rename.alloc_fp;
  assign rename_alloc_tid   = rename.alloc_tid;
  assign rename_inc_valid   = rename.inc_valid;
  assign rename_inc_tag     = rename.inc_tag;
  assign rename_rc_tag      = rename.rc_tag;

  assign ckpt.rn2_valid  = ckpt_rn2_valid;
  assign ckpt.rn2_id     = ckpt_rn2_id;
  assign ckpt.rs_valid   = ckpt_rs_valid;
  assign ckpt.rs_tid     = ckpt_rs_tid;
  assign ckpt.rs_map     = ckpt_rs_map;
  assign ckpt_snap_valid = ckpt.snap_valid;
  assign ckpt_snap_tid   = ckpt.snap_tid;
  assign ckpt_snap_seq   = ckpt.snap_seq;
  assign ckpt_snap_id    = ckpt.snap_id;
  assign ckpt_snap_map   = ckpt.snap_map;

  assign recov.undo_valid = recov_undo_valid;
  assign recov.undo_tid   = recov_undo_tid;
  assign recov.undo_areg  = recov_undo_areg;
  assign recov.undo_preg  = recov_undo_preg;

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

  assign rn_valid = rn.valid;
  assign rn_tid   = rn.tid;
  assign rn_seq   = rn.seq;
  assign rn_uop   = rn.uop;
  assign rn_src1  = rn.src1;
  assign rn_src2  = rn.src2;
  assign rn_src3  = rn.src3;
  assign rn_dst   = rn.dst;
  assign rn_old   = rn.old;
  assign rn_alloc = rn.alloc;
  assign rn_elim  = rn.elim;
  assign rn_zero  = rn.zero;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_rat u_rat (
    .clk    (clk),
    .rst_n  (rst_n),
    .ts     (ts.dst),
    .rename (rename.rat),
    .ckpt   (ckpt.rat),
    .recov  (recov.rat),
    .kill   (kill.dst),
    .ctl    (ctl.unit),
    .rn     (rn.rat)
  );

endmodule
