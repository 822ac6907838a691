// =============================================================================
// sf_ckpt_thread_fv.sv : checkpoint isolation proof harness
// =============================================================================

module sf_ckpt_thread_fv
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
    input logic                                    req_valid,
    input tid_t                                    req_tid,
    input logic                                    req_commit,
    input ckpt_id_t                                req_ckpt,
    input preg_t    [MAP_ENTRIES-1:0]              cm_map,
    input logic     [NUM_BR_PORTS-1:0]             res_valid,
    input tid_t     [NUM_BR_PORTS-1:0]             res_tid,
    input seq_t     [NUM_BR_PORTS-1:0]             res_seq,
    input logic     [NUM_BR_PORTS-1:0]             res_mispredict,
    input logic     [NUM_BR_PORTS-1:0]             res_ckpt_valid,
    input ckpt_id_t [NUM_BR_PORTS-1:0]             res_ckpt,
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
  // Buses
  // ---------------------------------------------------------------------------
  // Rename forms the snapshots, so the checkpoint writes are the real ones.
  // Recovery requests, resolutions, kills and undo writes are left free.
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

  assign recov.req_valid      = req_valid;
  assign recov.req_tid        = req_tid;
  assign recov.req_commit     = req_commit;
  assign recov.req_ckpt       = req_ckpt;
  assign recov.cm_map         = cm_map;
  assign recov.undo_valid     = undo_valid;
  assign recov.undo_tid       = undo_tid;
  assign recov.undo_areg      = undo_areg;
  assign recov.undo_preg      = undo_preg;
  assign recov.hold           = '0;
  assign recov.res_valid      = res_valid;
  assign recov.res_tid        = res_tid;
  assign recov.res_seq        = res_seq;
  assign recov.res_mispredict = res_mispredict;
  assign recov.res_ckpt_valid = res_ckpt_valid;
  assign recov.res_ckpt       = res_ckpt;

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

  sf_ckpt u_ckpt (
      .clk  (clk),
      .rst_n(rst_n),
      .ts   (ts.dst),
      .ckpt (ckpt.ckpt),
      .recov(recov.ckpt),
      .kill (kill.dst)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  sf_ckpt_thread_prop_chk u_prop (
      .clk       (clk),
      .rst_n     (rst_n),
      .ts_valid  (ts.valid),
      .ts_tid    (ts.tid),
      .ts_ckpt   (ts.ckpt),
      .kill_valid(kill.valid),
      .req_valid (recov.req_valid),
      .req_tid   (recov.req_tid),
      .res_valid (recov.res_valid),
      .res_tid   (recov.res_tid),
      .snap_valid(ckpt.snap_valid),
      .snap_tid  (ckpt.snap_tid),
      .snap_id   (ckpt.snap_id),
      .used      (u_ckpt.used_q),
      .owner     (u_ckpt.owner_q),
      .branch_seq(u_ckpt.branch_seq_q),
      .map       (u_ckpt.map_q),
      .occ       (ckpt.occ)
  );

  // ---------------------------------------------------------------------------
  // Reach of the proof
  // ---------------------------------------------------------------------------
  // A held checkpoint and a snapshot of one thread beside a kill or restore
  // of the other
  logic held_beside;
  logic written_beside;

  always_comb begin
    held_beside    = 1'b0;
    written_beside = 1'b0;
    for (int c = 0; c < CKPTS; c++) begin
      if (u_ckpt.used_q[c] && !u_prop.own_event[u_ckpt.owner_q[c]] &&
          u_prop.own_event[!u_ckpt.owner_q[c]])
        held_beside = 1'b1;
      if (u_prop.own_write[c] && u_prop.own_event[!u_ckpt.owner_q[c]]) written_beside = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (held_beside);
      cover (written_beside);
    end
  end

endmodule
