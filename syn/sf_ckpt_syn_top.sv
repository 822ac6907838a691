// =============================================================================
// sf_ckpt_syn_top.sv : flat ports around sf_ckpt for unit timing
// =============================================================================

module sf_ckpt_syn_top
  import sf_build_pkg::*, sf_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,

  // ---------------------------------------------------------------------------
  // Group from thread select
  // ---------------------------------------------------------------------------
  input  logic     [WIDTH-1:0]            ts_valid,
  input  tid_t     [WIDTH-1:0]            ts_tid,
  input  seq_t     [WIDTH-1:0]            ts_seq,
  input  uop_t     [WIDTH-1:0]            ts_uop,
  input  logic     [WIDTH-1:0]            ts_ckpt,
  input  queue_t   [WIDTH-1:0]            ts_queue,
  input  port_t    [WIDTH-1:0]            ts_port,

  // ---------------------------------------------------------------------------
  // Checkpoint store
  // ---------------------------------------------------------------------------
  output logic     [WIDTH-1:0]            ckpt_rn2_valid,
  output ckpt_id_t [WIDTH-1:0]            ckpt_rn2_id,
  output logic                            ckpt_rs_valid,
  output tid_t                            ckpt_rs_tid,
  output preg_t    [MAP_ENTRIES-1:0]      ckpt_rs_map,
  output cnt_t     [NUM_THREADS-1:0]      ckpt_occ,
  output cnt_t                            ckpt_free_cnt,
  input  logic     [1:0]                  ckpt_snap_valid,
  input  tid_t     [1:0]                  ckpt_snap_tid,
  input  seq_t     [1:0]                  ckpt_snap_seq,
  input  ckpt_id_t [1:0]                  ckpt_snap_id,
  input  preg_t    [1:0][MAP_ENTRIES-1:0] ckpt_snap_map,

  // ---------------------------------------------------------------------------
  // Recovery and kill bus
  // ---------------------------------------------------------------------------
  input  logic                            recov_req_valid,
  input  tid_t                            recov_req_tid,
  input  logic                            recov_req_commit,
  input  ckpt_id_t                        recov_req_ckpt,
  input  preg_t    [MAP_ENTRIES-1:0]      recov_cm_map,
  input  logic     [NUM_BR_PORTS-1:0]     recov_res_valid,
  input  tid_t     [NUM_BR_PORTS-1:0]     recov_res_tid,
  input  seq_t     [NUM_BR_PORTS-1:0]     recov_res_seq,
  input  logic     [NUM_BR_PORTS-1:0]     recov_res_mispredict,
  input  logic     [NUM_BR_PORTS-1:0]     recov_res_ckpt_valid,
  input  ckpt_id_t [NUM_BR_PORTS-1:0]     recov_res_ckpt,
  input  logic     [NUM_THREADS-1:0]      kill_valid,
  input  seq_t     [NUM_THREADS-1:0]      kill_seq
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_ts_if    ts ();
  sf_ckpt_if  ckpt ();
  sf_recov_if recov ();
  sf_kill_if  kill ();

  assign ts.valid = ts_valid;
  assign ts.tid   = ts_tid;
  assign ts.seq   = ts_seq;
  assign ts.uop   = ts_uop;
  assign ts.ckpt  = ts_ckpt;
  assign ts.queue = ts_queue;
  assign ts.port  = ts_port;

  assign ckpt_rn2_valid  = ckpt.rn2_valid;
  assign ckpt_rn2_id     = ckpt.rn2_id;
  assign ckpt_rs_valid   = ckpt.rs_valid;
  assign ckpt_rs_tid     = ckpt.rs_tid;
  assign ckpt_rs_map     = ckpt.rs_map;
  assign ckpt_occ        = ckpt.occ;
  assign ckpt_free_cnt   = ckpt.free_cnt;
  assign ckpt.snap_valid = ckpt_snap_valid;
  assign ckpt.snap_tid   = ckpt_snap_tid;
  assign ckpt.snap_seq   = ckpt_snap_seq;
  assign ckpt.snap_id    = ckpt_snap_id;
  assign ckpt.snap_map   = ckpt_snap_map;

  assign recov.req_valid      = recov_req_valid;
  assign recov.req_tid        = recov_req_tid;
  assign recov.req_commit     = recov_req_commit;
  assign recov.req_ckpt       = recov_req_ckpt;
  assign recov.cm_map         = recov_cm_map;
  assign recov.res_valid      = recov_res_valid;
  assign recov.res_tid        = recov_res_tid;
  assign recov.res_seq        = recov_res_seq;
  assign recov.res_mispredict = recov_res_mispredict;
  assign recov.res_ckpt_valid = recov_res_ckpt_valid;
  assign recov.res_ckpt       = recov_res_ckpt;

  assign kill.valid = kill_valid;
  assign kill.seq   = kill_seq;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_ckpt u_ckpt (
    .clk   (clk),
    .rst_n (rst_n),
    .ts    (ts.dst),
    .ckpt  (ckpt.ckpt),
    .recov (recov.ckpt),
    .kill  (kill.dst)
  );

endmodule
