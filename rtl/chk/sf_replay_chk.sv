// =============================================================================
// sf_replay_chk.sv : load shadow and replay assertions
// =============================================================================

module sf_replay_chk
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [$clog2(SHADOW_SLOTS)-1:0] slot_now,
    input shadow_t                            cancel_mask,
    input shadow_t                            clear_mask,
    input logic    [            SHADOW_W-1:0] ld_done,
    input logic    [            SHADOW_W-1:0] ld_replay,
    input shadow_t                            skill_mask,
    input logic    [         NUM_THREADS-1:0] throttle,
    input logic    [                     7:0] window,

    input logic     [NUM_LD_PORTS-1:0] ld_resp_valid,
    input ld_resp_e [NUM_LD_PORTS-1:0] ld_resp_kind,

    // shadow records and whether the kill bus hits their load this cycle
    input logic [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_valid,
    input logic [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_drop,
    input logic [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_killed
);

  // ---------------------------------------------------------------------------
  // Outcome masks
  // ---------------------------------------------------------------------------
  a_slot_advances :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 slot_now == $past(slot_now) + 1'b1);

  a_cancel_clear_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (cancel_mask & clear_mask) == '0);

  a_done_replay_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_done & ld_replay) == '0);

  a_clear_means_done :
  assert property (@(posedge clk) disable iff (!rst_n) (clear_mask & ~ld_done) == '0);

  a_replay_is_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_replay & ~cancel_mask) == '0);

  a_done_has_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_done & ~(cancel_mask | clear_mask)) == '0);

  a_skill_is_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) skill_mask == cancel_mask);

  a_throttle_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 throttle != $past(
      throttle
  ) |-> $past(
      &window
  ));

  // ---------------------------------------------------------------------------
  // Responses, per load port and slot
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_LD_PORTS; p++) begin : g_port
    a_resp_kind_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      ld_resp_valid[p] |-> ld_resp_kind[p] inside {LR_HIT, LR_MISS, LR_BANK});

    for (genvar s = 0; s < SHADOW_SLOTS; s++) begin : g_slot
      localparam int BIT = p * SHADOW_SLOTS + s;

      // the load-store queue answers only a load it was sent
      a_resp_has_load :
      assert property (@(posedge clk) disable iff (!rst_n)
        ld_resp_valid[p] && slot_now == s |-> rec_valid[p][s]);

      a_live_load_answered :
      assert property (@(posedge clk) disable iff (!rst_n)
        slot_now == s && rec_valid[p][s] && !rec_drop[p][s] && !rec_killed[p][s] |-> ld_resp_valid[p]);

      // dependents of a miss or bank conflict are cancelled within two cycles
      a_miss_cancels :
      assert property (@(posedge clk) disable iff (!rst_n)
        ld_resp_valid[p] && ld_resp_kind[p] != LR_HIT && slot_now == s |=> cancel_mask[BIT]);

      a_drop_cancels_own_bit :
      assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[p][s] && rec_drop[p][s] |-> cancel_mask[BIT]);

      a_outcome_needs_record :
      assert property (@(posedge clk) disable iff (!rst_n)
        cancel_mask[BIT] || clear_mask[BIT] |-> rec_valid[p][s]);

      a_kill_beats_response :
      assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[p][s] && rec_killed[p][s] |-> !ld_done[BIT] && !ld_replay[BIT] && !clear_mask[BIT]);
    end
  end

endmodule
