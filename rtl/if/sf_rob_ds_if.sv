// =============================================================================
// sf_rob_ds_if.sv : dispatch writes into the reorder buffer
// =============================================================================

interface sf_rob_ds_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  logic     [WIDTH-1:0] valid;
  tid_t     [WIDTH-1:0] tid;
  seq_t     [WIDTH-1:0] seq;
  op_class_e [WIDTH-1:0] cls;
  areg_t    [WIDTH-1:0] adst;
  ptag_t    [WIDTH-1:0] pdst;
  preg_t    [WIDTH-1:0] pold;
  logic     [WIDTH-1:0] alloc;
  logic     [WIDTH-1:0] done;
  logic     [WIDTH-1:0] two_halves;
  logic     [WIDTH-1:0] ckpt_valid;
  ckpt_id_t [WIDTH-1:0] ckpt;
  brtag_t   [WIDTH-1:0] br_tag;
  logic     [WIDTH-1:0] serial;

  // entry for each valid slot, combinational from the registered tails
  rob_id_t  [WIDTH-1:0] rob_id;

  // segment counts for the allowances, registered
  cnt_t     [NUM_THREADS-1:0] seg_occ;
  cnt_t                       seg_free;
  logic     [NUM_THREADS-1:0][OFF_W:0] tail_room;

  // loads and stores (atomics in both) written live and not yet retired or
  // released by the walker, registered, for the credit partitions
  cnt_t     [NUM_THREADS-1:0] ld_occ;
  cnt_t     [NUM_THREADS-1:0] st_occ;

  modport disp (output valid, tid, seq, cls, adst, pdst, pold, alloc, done, two_halves,
                       ckpt_valid, ckpt, br_tag, serial,
                input  rob_id, seg_occ, seg_free, tail_room, ld_occ, st_occ);
  modport rob  (input  valid, tid, seq, cls, adst, pdst, pold, alloc, done, two_halves,
                       ckpt_valid, ckpt, br_tag, serial,
                output rob_id, seg_occ, seg_free, tail_room, ld_occ, st_occ);

endinterface
