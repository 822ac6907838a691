// =============================================================================
// sf_replay_syn_top.sv : flat ports around sf_replay for unit timing
// =============================================================================

module sf_replay_syn_top
  import sf_build_pkg::*, sf_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  input  logic          [NUM_PORTS-1:0]                sched_iss_valid,
  input  pkt_t          [NUM_PORTS-1:0]                sched_iss_pkt,
  output logic          [$clog2(SHADOW_SLOTS)-1:0]     sched_slot_now,
  output shadow_t                                      sched_cancel_mask,
  output shadow_t                                      sched_clear_mask,
  output logic          [SHADOW_W-1:0]                 sched_ld_done,
  output logic          [SHADOW_W-1:0]                 sched_ld_replay,
  output logic          [NUM_THREADS-1:0]              sched_throttle,

  // ---------------------------------------------------------------------------
  // Kill bus, configuration and status
  // ---------------------------------------------------------------------------
  input  logic          [NUM_THREADS-1:0]              kill_valid,
  input  seq_t          [NUM_THREADS-1:0]              kill_seq,
  input  thread_state_e [NUM_THREADS-1:0]              ctl_state,
  input  logic          [NUM_THREADS-1:0]              ctl_init,
  input  logic          [NUM_THREADS-1:0][3:0]         ctl_weight,
  input  logic          [5:0]                          ctl_starve_bound,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_limit,
  input  cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] ctl_reserve,
  input  logic          [NUM_PORTS-1:0]                ctl_fence,
  input  logic          [7:0]                          ctl_replay_thresh,
  output logic          [NUM_THREADS-1:0][REPLAY_W-1:0] stat_replayed,

  // ---------------------------------------------------------------------------
  // Load responses and shadow kill
  // ---------------------------------------------------------------------------
  input  logic          [NUM_LD_PORTS-1:0]             ld_resp_valid,
  input  ld_resp_e      [NUM_LD_PORTS-1:0]             ld_resp_kind,
  output shadow_t                                      skill_mask
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  sf_sched_if sched ();
  sf_kill_if  kill ();
  sf_ctl_if   ctl ();
  sf_stat_if  stat ();

  assign sched.iss_valid   = sched_iss_valid;
  assign sched.iss_pkt     = sched_iss_pkt;
  assign sched_slot_now    = sched.slot_now;
  assign sched_cancel_mask = sched.cancel_mask;
  assign sched_clear_mask  = sched.clear_mask;
  assign sched_ld_done     = sched.ld_done;
  assign sched_ld_replay   = sched.ld_replay;
  assign sched_throttle    = sched.throttle;

  assign kill.valid = kill_valid;
  assign kill.seq   = kill_seq;

  assign ctl.state         = ctl_state;
  assign ctl.init          = ctl_init;
  assign ctl.weight        = ctl_weight;
  assign ctl.starve_bound  = ctl_starve_bound;
  assign ctl.limit         = ctl_limit;
  assign ctl.reserve       = ctl_reserve;
  assign ctl.fence         = ctl_fence;
  assign ctl.replay_thresh = ctl_replay_thresh;

  assign stat_replayed = stat.replayed;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_replay u_replay (
    .clk           (clk),
    .rst_n         (rst_n),
    .sched         (sched.replay),
    .kill          (kill.dst),
    .ctl           (ctl.unit),
    .stat          (stat.replay),
    .ld_resp_valid (ld_resp_valid),
    .ld_resp_kind  (ld_resp_kind),
    .skill_mask    (skill_mask)
  );

endmodule
