// =============================================================================
// sf_rat_thread_fv.sv : alias-table isolation proof harness
// =============================================================================

module sf_rat_thread_fv
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic     [      WIDTH-1:0]              ts_valid,
    input tid_t     [      WIDTH-1:0]              ts_tid,
    input seq_t     [      WIDTH-1:0]              ts_seq,
    input uop_t     [      WIDTH-1:0]              ts_uop,
    input logic     [      WIDTH-1:0]              ts_ckpt,
    input preg_t    [      WIDTH-1:0]              int_head,
    input preg_t    [      WIDTH-1:0]              fp_head,
    input logic     [      WIDTH-1:0][2:0]         rc_extra,
    input logic     [      WIDTH-1:0]              ckpt_rn2_valid,
    input ckpt_id_t [      WIDTH-1:0]              ckpt_rn2_id,
    input logic                                    rs_valid,
    input tid_t                                    rs_tid,
    input preg_t    [MAP_ENTRIES-1:0]              rs_map,
    input logic     [      WIDTH-1:0]              undo_valid,
    input tid_t                                    undo_tid,
    input areg_t    [      WIDTH-1:0]              undo_areg,
    input preg_t    [      WIDTH-1:0]              undo_preg,
    input logic     [NUM_THREADS-1:0]              kill_valid,
    input seq_t     [NUM_THREADS-1:0]              kill_seq,
    input logic     [NUM_THREADS-1:0]              init
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Buses, every input left free
  // ---------------------------------------------------------------------------
  // The properties hold for any inputs, so none is constrained. Heads are
  // offered in full, which lets every rename allocate.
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
  assign ts.queue = '0;
  assign ts.port  = '0;

  assign rename.int_head  = int_head;
  assign rename.fp_head   = fp_head;
  assign rename.int_avail = (SLOT_W + 1)'(WIDTH);
  assign rename.fp_avail  = (SLOT_W + 1)'(WIDTH);
  assign rename.rc_extra  = rc_extra;

  assign ckpt.rn2_valid = ckpt_rn2_valid;
  assign ckpt.rn2_id    = ckpt_rn2_id;
  assign ckpt.rs_valid  = rs_valid;
  assign ckpt.rs_tid    = rs_tid;
  assign ckpt.rs_map    = rs_map;
  assign ckpt.occ       = '0;
  assign ckpt.free_cnt  = '0;

  assign recov.undo_valid = undo_valid;
  assign recov.undo_tid   = undo_tid;
  assign recov.undo_areg  = undo_areg;
  assign recov.undo_preg  = undo_preg;

  assign kill.valid = kill_valid;
  assign kill.seq   = kill_seq;

  assign ctl.state         = '0;
  assign ctl.init          = init;
  assign ctl.weight        = '0;
  assign ctl.starve_bound  = '0;
  assign ctl.limit         = '0;
  assign ctl.reserve       = '0;
  assign ctl.fence         = '0;
  assign ctl.replay_thresh = '0;

  sf_rat u_rat (
      .clk   (clk),
      .rst_n (rst_n),
      .ts    (ts.dst),
      .rename(rename.rat),
      .ckpt  (ckpt.rat),
      .recov (recov.rat),
      .kill  (kill.dst),
      .ctl   (ctl.unit),
      .rn    (rn.rat)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  sf_rat_thread_prop_chk u_prop (
      .clk       (clk),
      .rst_n     (rst_n),
      .ts_valid  (ts.valid),
      .ts_tid    (ts.tid),
      .ts_seq    (ts.seq),
      .ts_uop    (ts.uop),
      .kill_valid(kill.valid),
      .kill_seq  (kill.seq),
      .init      (ctl.init),
      .undo_valid(recov.undo_valid),
      .undo_tid  (recov.undo_tid),
      .rs_valid  (ckpt.rs_valid),
      .rs_tid    (ckpt.rs_tid),
      .rn_valid  (rn.valid),
      .rn_tid    (rn.tid),
      .rn_uop    (rn.uop),
      .rn_dst    (rn.dst),
      .map       (u_rat.u_table.map_q)
  );

  // ---------------------------------------------------------------------------
  // Reach of the proof
  // ---------------------------------------------------------------------------
  // A recovery of one thread beside a rename write of the other
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (u_prop.rn2_valid_q[0] && !kill_valid[u_prop.rn2_tid_q[0]] &&
             uop_writes_int(u_prop.rn2_uop_q[0]) &&
             ((kill_valid[!u_prop.rn2_tid_q[0]]) ||
              (undo_valid != '0 && undo_tid != u_prop.rn2_tid_q[0]) ||
              (rs_valid && rs_tid != u_prop.rn2_tid_q[0])));
      cover (rn.valid[0] && rn.dst[0].valid && u_prop.own_recovery_q[!rn.tid[0]]);
    end
  end

endmodule
