// =============================================================================
// sf_replay_m29_fv.sv : sf_replay against its mutant m29, same inputs
// =============================================================================

module sf_replay_m29_fv
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic          [   NUM_PORTS-1:0]           iss_valid,
    input pkt_t          [   NUM_PORTS-1:0]           iss_pkt,
    input logic          [ NUM_THREADS-1:0]           kill_valid,
    input seq_t          [ NUM_THREADS-1:0]           kill_seq,
    input logic          [               7:0]         replay_thresh,
    input logic          [NUM_LD_PORTS-1:0]           ld_resp_valid,
    input ld_resp_e      [NUM_LD_PORTS-1:0]           ld_resp_kind
);

  localparam int COPIES = 2;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Unit and mutant
  // ---------------------------------------------------------------------------
  sf_sched_if sched_bus[COPIES] ();
  sf_kill_if  kill_bus [COPIES] ();
  sf_ctl_if   ctl_bus  [COPIES] ();
  sf_stat_if  stat_bus [COPIES] ();
  shadow_t    skill_mask [COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : g_bus
    assign sched_bus[c].iss_valid   = iss_valid;
    assign sched_bus[c].iss_pkt     = iss_pkt;
    assign kill_bus[c].valid        = kill_valid;
    assign kill_bus[c].seq          = kill_seq;
    assign ctl_bus[c].state         = '{default: TS_ACTIVE};
    assign ctl_bus[c].init          = '0;
    assign ctl_bus[c].weight        = '0;
    assign ctl_bus[c].starve_bound  = '0;
    assign ctl_bus[c].limit         = '0;
    assign ctl_bus[c].reserve       = '0;
    assign ctl_bus[c].fence         = '0;
    assign ctl_bus[c].replay_thresh = replay_thresh;
  end

  sf_replay u_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .sched        (sched_bus[0].replay),
      .kill         (kill_bus[0].dst),
      .ctl          (ctl_bus[0].unit),
      .stat         (stat_bus[0].replay),
      .ld_resp_valid(ld_resp_valid),
      .ld_resp_kind (ld_resp_kind),
      .skill_mask   (skill_mask[0])
  );

  sf_replay_mutant u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .sched        (sched_bus[1].replay),
      .kill         (kill_bus[1].dst),
      .ctl          (ctl_bus[1].unit),
      .stat         (stat_bus[1].replay),
      .ld_resp_valid(ld_resp_valid),
      .ld_resp_kind (ld_resp_kind),
      .skill_mask   (skill_mask[1])
  );

  // ---------------------------------------------------------------------------
  // Every output equal in every cycle
  // ---------------------------------------------------------------------------
  logic same;

  assign same = (sched_bus[0].slot_now == sched_bus[1].slot_now) &&
                (sched_bus[0].cancel_mask == sched_bus[1].cancel_mask) &&
                (sched_bus[0].clear_mask == sched_bus[1].clear_mask) &&
                (sched_bus[0].ld_done == sched_bus[1].ld_done) &&
                (sched_bus[0].ld_replay == sched_bus[1].ld_replay) &&
                (sched_bus[0].throttle == sched_bus[1].throttle) &&
                (stat_bus[0].replayed == stat_bus[1].replayed) &&
                (skill_mask[0] == skill_mask[1]);

  always_comb begin
    if (!first_q) assert (same);
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // The two copies hold the same state except the registered response kind,
  // which differs only after a reset cycle, when no shadow record is valid.
  // These are proven with the outputs, so the induction stays sound. They
  // name every register of the unit, so a register added later fails the
  // proof until it is listed here.
  logic same_state;
  logic records_idle;

  assign same_state = (u_unit.slot_q == u_mutant.slot_q) &&
                      (u_unit.resp_valid_q == u_mutant.resp_valid_q) &&
                      (u_unit.rec_q == u_mutant.rec_q) &&
                      (u_unit.clear_prev_q == u_mutant.clear_prev_q) &&
                      (u_unit.replayed_q == u_mutant.replayed_q) &&
                      (u_unit.window_q == u_mutant.window_q) &&
                      (u_unit.acc_q == u_mutant.acc_q) &&
                      (u_unit.throttle_q == u_mutant.throttle_q);

  always_comb begin
    records_idle = 1'b1;
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      for (int s = 0; s < SHADOW_SLOTS; s++) begin
        if (u_unit.rec_q[p][s].valid) records_idle = 1'b0;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      assert (same_state);
      assert ((u_unit.resp_kind_q == u_mutant.resp_kind_q) || records_idle);
    end
  end

endmodule
