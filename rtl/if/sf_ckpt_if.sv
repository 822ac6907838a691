// =============================================================================
// sf_ckpt_if.sv : checkpoint snapshots, ids and restores
// =============================================================================

interface sf_ckpt_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  // ids for the branches of the RN2 group that take a checkpoint
  logic     [WIDTH-1:0] rn2_valid;
  ckpt_id_t [WIDTH-1:0] rn2_id;

  // snapshot writes in RN2, table as it stands just after the branch
  logic  [1:0]                                 snap_valid;
  tid_t  [1:0]                                 snap_tid;
  seq_t  [1:0]                                 snap_seq;
  ckpt_id_t [1:0]                              snap_id;
  preg_t [1:0][MAP_ENTRIES-1:0]                snap_map;

  // restore of a whole speculative table, one cycle after the request
  logic                                        rs_valid;
  tid_t                                        rs_tid;
  preg_t [MAP_ENTRIES-1:0]                     rs_map;

  // occupancy for the allowances
  cnt_t  [NUM_THREADS-1:0]                     occ;
  cnt_t                                        free_cnt;

  modport ckpt (output rn2_valid, rn2_id, rs_valid, rs_tid, rs_map, occ, free_cnt,
                input  snap_valid, snap_tid, snap_seq, snap_id, snap_map);
  modport rat  (input  rn2_valid, rn2_id, rs_valid, rs_tid, rs_map,
                output snap_valid, snap_tid, snap_seq, snap_id, snap_map);
  modport disp (input  rn2_valid, rn2_id, occ, free_cnt);

endinterface
