// =============================================================================
// sf_freelist_syn_top.sv : flat ports around sf_freelist for unit timing
// =============================================================================

module sf_freelist_syn_top
  import sf_build_pkg::*, sf_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,

  // ---------------------------------------------------------------------------
  // Rename
  // ---------------------------------------------------------------------------
  output preg_t         [WIDTH-1:0]                    rename_int_head,
  output preg_t         [WIDTH-1:0]                    rename_fp_head,
  output logic          [SLOT_W:0]                     rename_int_avail,
  output logic          [SLOT_W:0]                     rename_fp_avail,
  output logic          [WIDTH-1:0][2:0]               rename_rc_extra,
  input  logic          [WIDTH-1:0]                    rename_alloc_valid,
  input  logic          [WIDTH-1:0]                    rename_alloc_fp,
  input  tid_t          [WIDTH-1:0]                    rename_alloc_tid,
  input  logic          [WIDTH-1:0]                    rename_inc_valid,
  input  ptag_t         [WIDTH-1:0]                    rename_inc_tag,
  input  ptag_t         [WIDTH-1:0]                    rename_rc_tag,

  // ---------------------------------------------------------------------------
  // Releases and counts
  // ---------------------------------------------------------------------------
  input  logic          [WIDTH-1:0]                    release_bus_rel_valid,
  input  ptag_t         [WIDTH-1:0]                    release_bus_rel_tag,
  input  logic          [WIDTH-1:0]                    release_bus_occ_valid,
  input  tid_t          [WIDTH-1:0]                    release_bus_occ_tid,
  input  logic          [WIDTH-1:0]                    release_bus_occ_fp,
  output cnt_t          [NUM_THREADS-1:0]              regcnt_int_occ,
  output cnt_t          [NUM_THREADS-1:0]              regcnt_fp_occ,
  output cnt_t                                         regcnt_int_free,
  output cnt_t                                         regcnt_fp_free,

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  input  thread_state_e [NUM_THREADS-1:0]              ctl_state,
  input  logic          [NUM_THREADS-1:0]              ctl_init,
  input  logic          [NUM_THREADS-1:0][3:0]         ctl_weight,
  input  logic          [5:0]                          ctl_starve_bound,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_limit,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_reserve,
  input  logic          [NUM_PORTS-1:0]                ctl_fence,
  input  logic          [7:0]                          ctl_replay_thresh
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_rename_if  rename ();
  sf_release_if release_bus ();
  sf_regcnt_if  regcnt ();
  sf_ctl_if     ctl ();

  assign rename_int_head    = rename.int_head;
  assign rename_fp_head     = rename.fp_head;
  assign rename_int_avail   = rename.int_avail;
  assign rename_fp_avail    = rename.fp_avail;
  assign rename_rc_extra    = rename.rc_extra;
  assign rename.alloc_valid = rename_alloc_valid;
  assign rename.alloc_fp    = rename_alloc_fp;
  assign rename.alloc_tid   = rename_alloc_tid;
  assign rename.inc_valid   = rename_inc_valid;
  assign rename.inc_tag     = rename_inc_tag;
  assign rename.rc_tag      = rename_rc_tag;

  assign release_bus.rel_valid = release_bus_rel_valid;
  assign release_bus.rel_tag   = release_bus_rel_tag;
  assign release_bus.occ_valid = release_bus_occ_valid;
  assign release_bus.occ_tid   = release_bus_occ_tid;
  assign release_bus.occ_fp    = release_bus_occ_fp;

  assign regcnt_int_occ  = regcnt.int_occ;
  assign regcnt_fp_occ   = regcnt.fp_occ;
  assign regcnt_int_free = regcnt.int_free;
  assign regcnt_fp_free  = regcnt.fp_free;

  assign ctl.state         = ctl_state;
  assign ctl.init          = ctl_init;
  assign ctl.weight        = ctl_weight;
  assign ctl.starve_bound  = ctl_starve_bound;
  assign ctl.limit         = ctl_limit;
  assign ctl.reserve       = ctl_reserve;
  assign ctl.fence         = ctl_fence;
  assign ctl.replay_thresh = ctl_replay_thresh;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_freelist u_freelist (
    .clk         (clk),
    .rst_n       (rst_n),
    .rename      (rename.fl),
    .release_bus (release_bus.fl),
    .regcnt      (regcnt.fl),
    .ctl         (ctl.unit)
  );

endmodule
