// =============================================================================
// sf_freelist.sv : integer and FP free lists with reference counts
// =============================================================================

module sf_freelist
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          sf_rename_if.fl  rename,
          sf_release_if.fl release_bus,
          sf_regcnt_if.fl  regcnt,
          sf_ctl_if.unit   ctl
);

  localparam int FILES = 2;
  localparam int FILE_INT = 0;
  localparam int FILE_FP = 1;

  logic  [FILES-1:0][      WIDTH-1:0]      alloc_valid;
  logic  [FILES-1:0][      WIDTH-1:0]      inc_valid;
  logic  [FILES-1:0][      WIDTH-1:0]      rel_valid;
  logic  [FILES-1:0][      WIDTH-1:0]      occ_valid;
  logic  [FILES-1:0][      WIDTH-1:0]      rc_valid;
  preg_t [WIDTH-1:0]                       inc_preg;
  preg_t [WIDTH-1:0]                       rc_preg;
  preg_t [WIDTH-1:0]                       rel_preg;
  logic  [FILES-1:0][      WIDTH-1:0][2:0] rc_extra;
  preg_t [FILES-1:0][      WIDTH-1:0]      head;
  logic  [FILES-1:0][       SLOT_W:0]      avail;
  cnt_t  [FILES-1:0][NUM_THREADS-1:0]      occ;
  cnt_t  [FILES-1:0]                       free;

  // ---------------------------------------------------------------------------
  // Lane steering by file
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      alloc_valid[FILE_INT][i] = rename.alloc_valid[i] && !rename.alloc_fp[i];
      alloc_valid[FILE_FP][i]  = rename.alloc_valid[i] && rename.alloc_fp[i];
      inc_valid[FILE_INT][i]   = rename.inc_valid[i] && !rename.inc_tag[i].fp;
      inc_valid[FILE_FP][i]    = rename.inc_valid[i] && rename.inc_tag[i].fp;
      rel_valid[FILE_INT][i]   = release_bus.rel_valid[i] && !release_bus.rel_tag[i].fp;
      rel_valid[FILE_FP][i]    = release_bus.rel_valid[i] && release_bus.rel_tag[i].fp;
      occ_valid[FILE_INT][i]   = release_bus.occ_valid[i] && !release_bus.occ_fp[i];
      occ_valid[FILE_FP][i]    = release_bus.occ_valid[i] && release_bus.occ_fp[i];
      rc_valid[FILE_INT][i]    = !rename.rc_tag[i].fp;
      rc_valid[FILE_FP][i]     = rename.rc_tag[i].fp;
      inc_preg[i]              = rename.inc_tag[i].preg;
      rc_preg[i]               = rename.rc_tag[i].preg;
      rel_preg[i]              = release_bus.rel_tag[i].preg;
    end
  end

  // ---------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------
  sf_freelist_file #(
      .PREGS(INT_PREGS)
  ) u_int (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid[FILE_INT]),
      .alloc_tid  (rename.alloc_tid),
      .inc_valid  (inc_valid[FILE_INT]),
      .inc_preg   (inc_preg),
      .rc_valid   (rc_valid[FILE_INT]),
      .rc_preg    (rc_preg),
      .rc_extra   (rc_extra[FILE_INT]),
      .rel_valid  (rel_valid[FILE_INT]),
      .rel_preg   (rel_preg),
      .occ_valid  (occ_valid[FILE_INT]),
      .occ_tid    (release_bus.occ_tid),
      .head       (head[FILE_INT]),
      .avail      (avail[FILE_INT]),
      .occ        (occ[FILE_INT]),
      .free       (free[FILE_INT])
  );

  sf_freelist_file #(
      .PREGS(FP_PREGS)
  ) u_fp (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid[FILE_FP]),
      .alloc_tid  (rename.alloc_tid),
      .inc_valid  (inc_valid[FILE_FP]),
      .inc_preg   (inc_preg),
      .rc_valid   (rc_valid[FILE_FP]),
      .rc_preg    (rc_preg),
      .rc_extra   (rc_extra[FILE_FP]),
      .rel_valid  (rel_valid[FILE_FP]),
      .rel_preg   (rel_preg),
      .occ_valid  (occ_valid[FILE_FP]),
      .occ_tid    (release_bus.occ_tid),
      .head       (head[FILE_FP]),
      .avail      (avail[FILE_FP]),
      .occ        (occ[FILE_FP]),
      .free       (free[FILE_FP])
  );

  // ---------------------------------------------------------------------------
  // Outputs, each count read from its own file
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      rename.rc_extra[i] = rc_extra[FILE_FP][i] | rc_extra[FILE_INT][i];
    end
  end

  assign rename.int_head  = head[FILE_INT];
  assign rename.fp_head   = head[FILE_FP];
  assign rename.int_avail = avail[FILE_INT];
  assign rename.fp_avail  = avail[FILE_FP];
  assign regcnt.int_occ   = occ[FILE_INT];
  assign regcnt.fp_occ    = occ[FILE_FP];
  assign regcnt.int_free  = free[FILE_INT];
  assign regcnt.fp_free   = free[FILE_FP];

endmodule
