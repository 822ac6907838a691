// =============================================================================
// sf_dispatch_syn_top.sv : flat ports around sf_dispatch for unit timing
// =============================================================================

module sf_dispatch_syn_top
  import sf_build_pkg::*, sf_pkg::*;
#(
  localparam int NSRC  = 3,
  localparam int STD_N = (STD_LANES > 0) ? STD_LANES : 1
) (
  input  logic                                            clk,
  input  logic                                            rst_n,

  // ---------------------------------------------------------------------------
  // Groups from thread select and rename
  // ---------------------------------------------------------------------------
  input  logic          [WIDTH-1:0]                       ts_valid,
  input  tid_t          [WIDTH-1:0]                       ts_tid,
  input  seq_t          [WIDTH-1:0]                       ts_seq,
  input  uop_t          [WIDTH-1:0]                       ts_uop,
  input  logic          [WIDTH-1:0]                       ts_ckpt,
  input  queue_t        [WIDTH-1:0]                       ts_queue,
  input  port_t         [WIDTH-1:0]                       ts_port,
  input  logic          [WIDTH-1:0]                       rn_valid,
  input  tid_t          [WIDTH-1:0]                       rn_tid,
  input  seq_t          [WIDTH-1:0]                       rn_seq,
  input  uop_t          [WIDTH-1:0]                       rn_uop,
  input  psrc_t         [WIDTH-1:0]                       rn_src1,
  input  psrc_t         [WIDTH-1:0]                       rn_src2,
  input  psrc_t         [WIDTH-1:0]                       rn_src3,
  input  psrc_t         [WIDTH-1:0]                       rn_dst,
  input  preg_t         [WIDTH-1:0]                       rn_old,
  input  logic          [WIDTH-1:0]                       rn_alloc,
  input  logic          [WIDTH-1:0]                       rn_elim,
  input  logic          [WIDTH-1:0]                       rn_zero,

  // ---------------------------------------------------------------------------
  // Counts and allowances
  // ---------------------------------------------------------------------------
  input  logic          [WIDTH-1:0]                       ckpt_rn2_valid,
  input  ckpt_id_t      [WIDTH-1:0]                       ckpt_rn2_id,
  input  cnt_t          [NUM_THREADS-1:0]                 ckpt_occ,
  input  cnt_t                                            ckpt_free_cnt,
  input  cnt_t          [NUM_THREADS-1:0]                 regcnt_int_occ,
  input  cnt_t          [NUM_THREADS-1:0]                 regcnt_fp_occ,
  input  cnt_t                                            regcnt_int_free,
  input  cnt_t                                            regcnt_fp_free,
  output cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0]    allow_allow,
  output logic          [NUM_THREADS-1:0][OFF_W:0]        allow_tail_room,
  output logic                                            allow_int_b_first,
  output cnt_t          [NUM_RES-1:0]                     allow_pool,

  // ---------------------------------------------------------------------------
  // Reorder buffer writes
  // ---------------------------------------------------------------------------
  output logic          [WIDTH-1:0]                       rob_ds_valid,
  output tid_t          [WIDTH-1:0]                       rob_ds_tid,
  output seq_t          [WIDTH-1:0]                       rob_ds_seq,
  output op_class_e     [WIDTH-1:0]                       rob_ds_cls,
  output areg_t         [WIDTH-1:0]                       rob_ds_adst,
  output ptag_t         [WIDTH-1:0]                       rob_ds_pdst,
  output preg_t         [WIDTH-1:0]                       rob_ds_pold,
  output logic          [WIDTH-1:0]                       rob_ds_alloc,
  output logic          [WIDTH-1:0]                       rob_ds_done,
  output logic          [WIDTH-1:0]                       rob_ds_two_halves,
  output logic          [WIDTH-1:0]                       rob_ds_ckpt_valid,
  output ckpt_id_t      [WIDTH-1:0]                       rob_ds_ckpt,
  output brtag_t        [WIDTH-1:0]                       rob_ds_br_tag,
  output logic          [WIDTH-1:0]                       rob_ds_serial,
  input  rob_id_t       [WIDTH-1:0]                       rob_ds_rob_id,
  input  cnt_t          [NUM_THREADS-1:0]                 rob_ds_seg_occ,
  input  cnt_t                                            rob_ds_seg_free,
  input  logic          [NUM_THREADS-1:0][OFF_W:0]        rob_ds_tail_room,

  // ---------------------------------------------------------------------------
  // Issue queue writes
  // ---------------------------------------------------------------------------
  output logic          [WIDTH-1:0]                       iq_ds_valid,
  output queue_t        [WIDTH-1:0]                       iq_ds_queue,
  output port_t         [WIDTH-1:0]                       iq_ds_port,
  output tid_t          [WIDTH-1:0]                       iq_ds_tid,
  output seq_t          [WIDTH-1:0]                       iq_ds_seq,
  output rob_id_t       [WIDTH-1:0]                       iq_ds_rob,
  output op_class_e     [WIDTH-1:0]                       iq_ds_cls,
  output func_t         [WIDTH-1:0]                       iq_ds_func,
  output psrc_t         [WIDTH-1:0][NSRC-1:0]             iq_ds_src,
  output logic          [WIDTH-1:0][NSRC-1:0]             iq_ds_src_ready,
  output shadow_t       [WIDTH-1:0][NSRC-1:0]             iq_ds_src_shadow,
  output logic          [WIDTH-1:0][NSRC-1:0]             iq_ds_src_prod_valid,
  output logic          [WIDTH-1:0][NSRC-1:0]             iq_ds_src_prod_b,
  output iq_idx_t       [WIDTH-1:0][NSRC-1:0]             iq_ds_src_prod_idx,
  output psrc_t         [WIDTH-1:0]                       iq_ds_dst,
  output logic          [WIDTH-1:0]                       iq_ds_ckpt_valid,
  output ckpt_id_t      [WIDTH-1:0]                       iq_ds_ckpt,
  output logic          [STD_N-1:0]                       iq_ds_std_valid,
  output psrc_t         [STD_N-1:0]                       iq_ds_std_src,
  output logic          [STD_N-1:0]                       iq_ds_std_src_ready,
  output shadow_t       [STD_N-1:0]                       iq_ds_std_src_shadow,
  output logic          [STD_N-1:0]                       iq_ds_std_src_prod_valid,
  output logic          [STD_N-1:0]                       iq_ds_std_src_prod_b,
  output iq_idx_t       [STD_N-1:0]                       iq_ds_std_src_prod_idx,
  input  iq_idx_t       [WIDTH-1:0]                       iq_ds_idx,
  input  cnt_t          [NUM_QUEUES-1:0][NUM_THREADS-1:0] iq_ds_occ,
  input  cnt_t          [NUM_QUEUES-1:0]                  iq_ds_free_cnt,
  input  logic          [SLOT_W:0]                        iq_ds_ld_credit_ret,
  input  logic          [SLOT_W:0]                        iq_ds_st_credit_ret,

  // ---------------------------------------------------------------------------
  // Busy table lookups
  // ---------------------------------------------------------------------------
  output ptag_t         [WIDTH-1:0][NSRC-1:0]             busy_ds_src_tag,
  output logic          [WIDTH-1:0]                       busy_ds_dst_valid,
  output ptag_t         [WIDTH-1:0]                       busy_ds_dst_tag,
  output logic          [WIDTH-1:0]                       busy_ds_dst_prod_valid,
  output logic          [WIDTH-1:0]                       busy_ds_dst_prod_b,
  output iq_idx_t       [WIDTH-1:0]                       busy_ds_dst_prod_idx,
  input  logic          [WIDTH-1:0][NSRC-1:0]             busy_ds_src_ready,
  input  shadow_t       [WIDTH-1:0][NSRC-1:0]             busy_ds_src_shadow,
  input  logic          [WIDTH-1:0][NSRC-1:0]             busy_ds_src_prod_valid,
  input  logic          [WIDTH-1:0][NSRC-1:0]             busy_ds_src_prod_b,
  input  iq_idx_t       [WIDTH-1:0][NSRC-1:0]             busy_ds_src_prod_idx,

  // ---------------------------------------------------------------------------
  // Kill bus, configuration and status
  // ---------------------------------------------------------------------------
  input  logic          [NUM_THREADS-1:0]                 kill_valid,
  input  seq_t          [NUM_THREADS-1:0]                 kill_seq,
  input  thread_state_e [NUM_THREADS-1:0]                 ctl_state,
  input  logic          [NUM_THREADS-1:0]                 ctl_init,
  input  logic          [NUM_THREADS-1:0][3:0]            ctl_weight,
  input  logic          [5:0]                             ctl_starve_bound,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0]    ctl_limit,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0]    ctl_reserve,
  input  logic          [NUM_PORTS-1:0]                   ctl_fence,
  input  logic          [7:0]                             ctl_replay_thresh,
  output logic          [NUM_THREADS-1:0][SLOT_W:0]       stat_renamed,
  output cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0]    stat_occ,
  output cnt_t                                            stat_int_free,
  output cnt_t                                            stat_fp_free,

  // ---------------------------------------------------------------------------
  // Load and store slot grants
  // ---------------------------------------------------------------------------
  input  logic          [1:0]                             ld_grant,
  input  logic          [1:0]                             st_grant
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_ts_if      ts ();
  sf_rn_if      rn ();
  sf_ckpt_if    ckpt ();
  sf_regcnt_if  regcnt ();
  sf_allow_if   allow ();
  sf_rob_ds_if  rob_ds ();
  sf_iq_ds_if   iq_ds ();
  sf_busy_ds_if busy_ds ();
  sf_kill_if    kill ();
  sf_ctl_if     ctl ();
  sf_stat_if    stat ();

  assign ts.valid = ts_valid;
  assign ts.tid   = ts_tid;
  assign ts.seq   = ts_seq;
  assign ts.uop   = ts_uop;
  assign ts.ckpt  = ts_ckpt;
  assign ts.queue = ts_queue;
  assign ts.port  = ts_port;

  assign rn.valid = rn_valid;
  assign rn.tid   = rn_tid;
  assign rn.seq   = rn_seq;
  assign rn.uop   = rn_uop;
  assign rn.src1  = rn_src1;
  assign rn.src2  = rn_src2;
  assign rn.src3  = rn_src3;
  assign rn.dst   = rn_dst;
  assign rn.old   = rn_old;
  assign rn.alloc = rn_alloc;
  assign rn.elim  = rn_elim;
  assign rn.zero  = rn_zero;

  assign ckpt.rn2_valid = ckpt_rn2_valid;
  assign ckpt.rn2_id    = ckpt_rn2_id;
  assign ckpt.occ       = ckpt_occ;
  assign ckpt.free_cnt  = ckpt_free_cnt;

  assign regcnt.int_occ  = regcnt_int_occ;
  assign regcnt.fp_occ   = regcnt_fp_occ;
  assign regcnt.int_free = regcnt_int_free;
  assign regcnt.fp_free  = regcnt_fp_free;

  assign allow_allow       = allow.allow;
  assign allow_tail_room   = allow.tail_room;
  assign allow_int_b_first = allow.int_b_first;
  assign allow_pool        = allow.pool;

  assign rob_ds_valid      = rob_ds.valid;
  assign rob_ds_tid        = rob_ds.tid;
  assign rob_ds_seq        = rob_ds.seq;
  assign rob_ds_cls        = rob_ds.cls;
  assign rob_ds_adst       = rob_ds.adst;
  assign rob_ds_pdst       = rob_ds.pdst;
  assign rob_ds_pold       = rob_ds.pold;
  assign rob_ds_alloc      = rob_ds.alloc;
  assign rob_ds_done       = rob_ds.done;
  assign rob_ds_two_halves = rob_ds.two_halves;
  assign rob_ds_ckpt_valid = rob_ds.ckpt_valid;
  assign rob_ds_ckpt       = rob_ds.ckpt;
  assign rob_ds_br_tag     = rob_ds.br_tag;
  assign rob_ds_serial     = rob_ds.serial;
  assign rob_ds.rob_id     = rob_ds_rob_id;
  assign rob_ds.seg_occ    = rob_ds_seg_occ;
  assign rob_ds.seg_free   = rob_ds_seg_free;
  assign rob_ds.tail_room  = rob_ds_tail_room;

  assign iq_ds_valid          = iq_ds.valid;
  assign iq_ds_queue          = iq_ds.queue;
  assign iq_ds_port           = iq_ds.port;
  assign iq_ds_tid            = iq_ds.tid;
  assign iq_ds_seq            = iq_ds.seq;
  assign iq_ds_rob            = iq_ds.rob;
  assign iq_ds_cls            = iq_ds.cls;
  assign iq_ds_func           = iq_ds.func;
  assign iq_ds_src            = iq_ds.src;
  assign iq_ds_src_ready      = iq_ds.src_ready;
  assign iq_ds_src_shadow     = iq_ds.src_shadow;
  assign iq_ds_src_prod_valid = iq_ds.src_prod_valid;
  assign iq_ds_src_prod_b     = iq_ds.src_prod_b;
  assign iq_ds_src_prod_idx   = iq_ds.src_prod_idx;
  assign iq_ds_dst            = iq_ds.dst;
  assign iq_ds_ckpt_valid     = iq_ds.ckpt_valid;
  assign iq_ds_ckpt           = iq_ds.ckpt;

  assign iq_ds_std_valid          = iq_ds.std_valid;
  assign iq_ds_std_src            = iq_ds.std_src;
  assign iq_ds_std_src_ready      = iq_ds.std_src_ready;
  assign iq_ds_std_src_shadow     = iq_ds.std_src_shadow;
  assign iq_ds_std_src_prod_valid = iq_ds.std_src_prod_valid;
  assign iq_ds_std_src_prod_b     = iq_ds.std_src_prod_b;
  assign iq_ds_std_src_prod_idx   = iq_ds.std_src_prod_idx;

  assign iq_ds.idx            = iq_ds_idx;
  assign iq_ds.occ            = iq_ds_occ;
  assign iq_ds.free_cnt       = iq_ds_free_cnt;
  assign iq_ds.ld_credit_ret  = iq_ds_ld_credit_ret;
  assign iq_ds.st_credit_ret  = iq_ds_st_credit_ret;

  assign busy_ds_src_tag        = busy_ds.src_tag;
  assign busy_ds_dst_valid      = busy_ds.dst_valid;
  assign busy_ds_dst_tag        = busy_ds.dst_tag;
  assign busy_ds_dst_prod_valid = busy_ds.dst_prod_valid;
  assign busy_ds_dst_prod_b     = busy_ds.dst_prod_b;
  assign busy_ds_dst_prod_idx   = busy_ds.dst_prod_idx;
  assign busy_ds.src_ready      = busy_ds_src_ready;
  assign busy_ds.src_shadow     = busy_ds_src_shadow;
  assign busy_ds.src_prod_valid = busy_ds_src_prod_valid;
  assign busy_ds.src_prod_b     = busy_ds_src_prod_b;
  assign busy_ds.src_prod_idx   = busy_ds_src_prod_idx;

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

  assign stat_renamed = stat.renamed;
  assign stat_occ      = stat.occ;
  assign stat_int_free = stat.int_free;
  assign stat_fp_free  = stat.fp_free;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_dispatch u_dispatch (
    .clk      (clk),
    .rst_n    (rst_n),
    .ts       (ts.dst),
    .rn       (rn.ds),
    .ckpt     (ckpt.disp),
    .regcnt   (regcnt.disp),
    .allow    (allow.src),
    .rob_ds   (rob_ds.disp),
    .iq_ds    (iq_ds.disp),
    .busy_ds  (busy_ds.disp),
    .kill     (kill.dst),
    .ctl      (ctl.unit),
    .stat     (stat.disp),
    .ld_grant (ld_grant),
    .st_grant (st_grant)
  );

endmodule
