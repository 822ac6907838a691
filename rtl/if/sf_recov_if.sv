// =============================================================================
// sf_recov_if.sv : recovery requests, walker undo writes, resolutions
// =============================================================================

interface sf_recov_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  // restore request, in the kill cycle or later
  logic                          req_valid;
  tid_t                          req_tid;
  logic                          req_commit;
  ckpt_id_t                      req_ckpt;
  preg_t [MAP_ENTRIES-1:0]       cm_map;

  // backward walk undo writes, one thread per cycle, apply in lane order
  logic  [WIDTH-1:0]             undo_valid;
  tid_t                          undo_tid;
  areg_t [WIDTH-1:0]             undo_areg;
  preg_t [WIDTH-1:0]             undo_preg;

  // thread may not be picked (restore, walk or interlock pending)
  logic  [NUM_THREADS-1:0]       hold;

  // resolutions of live branches, registered
  logic  [NUM_BR_PORTS-1:0]      res_valid;
  tid_t  [NUM_BR_PORTS-1:0]      res_tid;
  seq_t  [NUM_BR_PORTS-1:0]      res_seq;
  logic  [NUM_BR_PORTS-1:0]      res_mispredict;
  logic  [NUM_BR_PORTS-1:0]      res_ckpt_valid;
  ckpt_id_t [NUM_BR_PORTS-1:0]   res_ckpt;

  modport rob  (output req_valid, req_tid, req_commit, req_ckpt, cm_map,
                       undo_valid, undo_tid, undo_areg, undo_preg, hold,
                       res_valid, res_tid, res_seq, res_mispredict, res_ckpt_valid, res_ckpt);
  modport ckpt (input  req_valid, req_tid, req_commit, req_ckpt, cm_map,
                       res_valid, res_tid, res_seq, res_mispredict, res_ckpt_valid, res_ckpt);
  modport rat  (input  undo_valid, undo_tid, undo_areg, undo_preg);
  modport ts   (input  hold, res_valid, res_tid, res_seq, res_mispredict,
                       res_ckpt_valid, res_ckpt);

endinterface
