// =============================================================================
// sf_freelist_fv.sv : free list proof harness
// =============================================================================

module sf_freelist_fv
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter logic [3:0] CHECKS       = 4'b1111,
    parameter bit         ASSUME_HEADS = 1'b0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic  [WIDTH-1:0]       alloc_valid,
    input logic  [WIDTH-1:0]       alloc_fp,
    input tid_t  [WIDTH-1:0]       alloc_tid,
    input logic  [WIDTH-1:0]       inc_valid,
    input ptag_t [WIDTH-1:0]       inc_tag,
    input ptag_t [WIDTH-1:0]       rc_tag,
    input logic  [WIDTH-1:0]       rel_valid,
    input ptag_t [WIDTH-1:0]       rel_tag,
    input logic  [WIDTH-1:0]       occ_valid,
    input tid_t  [WIDTH-1:0]       occ_tid,
    input logic  [WIDTH-1:0]       occ_fp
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
  // Unit
  // ---------------------------------------------------------------------------
  sf_rename_if  rename_bus ();
  sf_release_if release_bus ();
  sf_regcnt_if  regcnt_bus ();
  sf_ctl_if     ctl_bus ();

  assign rename_bus.alloc_valid  = alloc_valid;
  assign rename_bus.alloc_fp     = alloc_fp;
  assign rename_bus.alloc_tid    = alloc_tid;
  assign rename_bus.inc_valid    = inc_valid;
  assign rename_bus.inc_tag      = inc_tag;
  assign rename_bus.rc_tag       = rc_tag;
  assign release_bus.rel_valid   = rel_valid;
  assign release_bus.rel_tag     = rel_tag;
  assign release_bus.occ_valid   = occ_valid;
  assign release_bus.occ_tid     = occ_tid;
  assign release_bus.occ_fp      = occ_fp;
  assign ctl_bus.state           = '{default: TS_ACTIVE};
  assign ctl_bus.init            = '0;
  assign ctl_bus.weight          = '0;
  assign ctl_bus.starve_bound    = '0;
  assign ctl_bus.limit           = '0;
  assign ctl_bus.reserve         = '0;
  assign ctl_bus.fence           = '0;
  assign ctl_bus.replay_thresh   = '0;

  sf_freelist u_freelist (
      .clk        (clk),
      .rst_n      (rst_n),
      .rename     (rename_bus.fl),
      .release_bus(release_bus.fl),
      .regcnt     (regcnt_bus.fl),
      .ctl        (ctl_bus.unit)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  sf_freelist_prop_chk #(
      .CHECKS      (CHECKS),
      .ASSUME_HEADS(ASSUME_HEADS)
  ) u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .int_head   (rename_bus.int_head),
      .fp_head    (rename_bus.fp_head),
      .int_avail  (rename_bus.int_avail),
      .fp_avail   (rename_bus.fp_avail),
      .alloc_valid(alloc_valid),
      .alloc_fp   (alloc_fp),
      .alloc_tid  (alloc_tid),
      .inc_valid  (inc_valid),
      .inc_tag    (inc_tag),
      .rc_tag     (rc_tag),
      .rc_extra   (rename_bus.rc_extra),
      .rel_valid  (rel_valid),
      .rel_tag    (rel_tag),
      .occ_valid  (occ_valid),
      .occ_tid    (occ_tid),
      .occ_fp     (occ_fp),
      .int_occ    (regcnt_bus.int_occ),
      .fp_occ     (regcnt_bus.fp_occ),
      .int_free   (regcnt_bus.int_free),
      .fp_free    (regcnt_bus.fp_free)
  );

  // ---------------------------------------------------------------------------
  // Reach of the proof
  // ---------------------------------------------------------------------------
  // Every case below must be reached within the depth of the bounded tasks:
  // pops, references and releases in one cycle, an empty integer list that
  // fills again, and a register popped for the second time.
  logic [INT_PREGS-1:0] popped_once_q;
  logic                 emptied_q;
  logic                 all_events;
  logic                 second_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped_once_q <= '0;
      emptied_q     <= 1'b0;
    end else begin
      popped_once_q <= popped_once_q | u_prop.popped[0][INT_PREGS-1:0];
      if (regcnt_bus.int_free == '0) emptied_q <= 1'b1;
    end
  end

  assign all_events = (alloc_valid == '1) && (inc_valid != '0) && (rel_valid != '0) &&
                      (occ_valid != '0);
  assign second_pop = (popped_once_q & u_prop.popped[0][INT_PREGS-1:0]) != '0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (all_events);
      cover (emptied_q && rename_bus.int_avail == (SLOT_W + 1)'(WIDTH));
      cover (second_pop && all_events);
    end
  end

endmodule
