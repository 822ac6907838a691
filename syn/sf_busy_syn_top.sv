// =============================================================================
// sf_busy_syn_top.sv : flat ports around sf_busy for unit timing
// =============================================================================

module sf_busy_syn_top
  import sf_build_pkg::*, sf_pkg::*;
#(
  localparam int NSRC = 3,
  localparam int NWK  = 16
) (
  input  logic                                     clk,
  input  logic                                     rst_n,

  // ---------------------------------------------------------------------------
  // Dispatch lookups
  // ---------------------------------------------------------------------------
  input  ptag_t   [WIDTH-1:0][NSRC-1:0]            busy_ds_src_tag,
  input  logic    [WIDTH-1:0]                      busy_ds_dst_valid,
  input  ptag_t   [WIDTH-1:0]                      busy_ds_dst_tag,
  input  logic    [WIDTH-1:0]                      busy_ds_dst_prod_valid,
  input  logic    [WIDTH-1:0]                      busy_ds_dst_prod_b,
  input  iq_idx_t [WIDTH-1:0]                      busy_ds_dst_prod_idx,
  output logic    [WIDTH-1:0][NSRC-1:0]            busy_ds_src_ready,
  output shadow_t [WIDTH-1:0][NSRC-1:0]            busy_ds_src_shadow,
  output logic    [WIDTH-1:0][NSRC-1:0]            busy_ds_src_prod_valid,
  output logic    [WIDTH-1:0][NSRC-1:0]            busy_ds_src_prod_b,
  output iq_idx_t [WIDTH-1:0][NSRC-1:0]            busy_ds_src_prod_idx,

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  input  logic    [NUM_PORTS-1:0]                  sched_iss_valid,
  input  pkt_t    [NUM_PORTS-1:0]                  sched_iss_pkt,
  input  logic    [$clog2(SHADOW_SLOTS)-1:0]       sched_slot_now,
  input  shadow_t                                  sched_cancel_mask,
  input  shadow_t                                  sched_clear_mask,
  input  logic    [NUM_THREADS-1:0]                sched_throttle,
  output logic    [NWK-1:0]                        sched_wk_valid,
  output ptag_t   [NWK-1:0]                        sched_wk_tag,
  output shadow_t [NWK-1:0]                        sched_wk_shadow,
  output logic    [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_block,
  output logic                                     sched_div_acc,
  output logic                                     sched_div_rej,
  output logic                                     sched_fdiv_acc,
  output logic                                     sched_fdiv_rej,

  // ---------------------------------------------------------------------------
  // Kill bus
  // ---------------------------------------------------------------------------
  input  logic    [NUM_THREADS-1:0]                kill_valid,
  input  seq_t    [NUM_THREADS-1:0]                kill_seq,

  // ---------------------------------------------------------------------------
  // Refills and divider reports
  // ---------------------------------------------------------------------------
  input  logic    [NUM_LD_PORTS-1:0]               refill_valid,
  input  tid_t    [NUM_LD_PORTS-1:0]               refill_tid,
  input  ptag_t   [NUM_LD_PORTS-1:0]               refill_tag,
  input  logic                                     div_acc,
  input  lat_t                                     div_acc_lat,
  input  logic                                     div_rej,
  input  logic                                     fdiv_acc,
  input  lat_t                                     fdiv_acc_lat,
  input  logic                                     fdiv_rej
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_busy_ds_if busy_ds ();
  sf_sched_if   sched ();
  sf_kill_if    kill ();

  assign busy_ds.src_tag        = busy_ds_src_tag;
  assign busy_ds.dst_valid      = busy_ds_dst_valid;
  assign busy_ds.dst_tag        = busy_ds_dst_tag;
  assign busy_ds.dst_prod_valid = busy_ds_dst_prod_valid;
  assign busy_ds.dst_prod_b     = busy_ds_dst_prod_b;
  assign busy_ds.dst_prod_idx   = busy_ds_dst_prod_idx;
  assign busy_ds_src_ready      = busy_ds.src_ready;
  assign busy_ds_src_shadow     = busy_ds.src_shadow;
  assign busy_ds_src_prod_valid = busy_ds.src_prod_valid;
  assign busy_ds_src_prod_b     = busy_ds.src_prod_b;
  assign busy_ds_src_prod_idx   = busy_ds.src_prod_idx;

  assign sched.iss_valid   = sched_iss_valid;
  assign sched.iss_pkt     = sched_iss_pkt;
  assign sched.slot_now    = sched_slot_now;
  assign sched.cancel_mask = sched_cancel_mask;
  assign sched.clear_mask  = sched_clear_mask;
  assign sched.throttle    = sched_throttle;
  assign sched_wk_valid    = sched.wk_valid;
  assign sched_wk_tag      = sched.wk_tag;
  assign sched_wk_shadow   = sched.wk_shadow;
  assign sched_block       = sched.block;
  assign sched_div_acc     = sched.div_acc;
  assign sched_div_rej     = sched.div_rej;
  assign sched_fdiv_acc    = sched.fdiv_acc;
  assign sched_fdiv_rej    = sched.fdiv_rej;

  assign kill.valid = kill_valid;
  assign kill.seq   = kill_seq;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_busy u_busy (
    .clk          (clk),
    .rst_n        (rst_n),
    .busy_ds      (busy_ds.busy),
    .sched        (sched.busy),
    .kill         (kill.dst),
    .refill_valid (refill_valid),
    .refill_tid   (refill_tid),
    .refill_tag   (refill_tag),
    .div_acc      (div_acc),
    .div_acc_lat  (div_acc_lat),
    .div_rej      (div_rej),
    .fdiv_acc     (fdiv_acc),
    .fdiv_acc_lat (fdiv_acc_lat),
    .fdiv_rej     (fdiv_rej)
  );

endmodule
