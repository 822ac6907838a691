// =============================================================================
// sf_cfg_chk.sv : configuration unit assertions
// =============================================================================

module sf_cfg_chk
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,

    // configuration in force
    input logic          [            2:0]              mode,
    input logic                                         busy,
    input thread_state_e [NUM_THREADS-1:0]              state,
    input logic          [NUM_THREADS-1:0]              init,
    input logic          [NUM_THREADS-1:0][        3:0] weight,
    input logic          [            5:0]              starve_bound,
    input cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] limit,
    input cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] reserve,
    input logic          [  NUM_PORTS-1:0]              fence,

    // handshakes
    input logic [NUM_THREADS-1:0] park_req,
    input logic [NUM_THREADS-1:0] park_ack,
    input logic [NUM_THREADS-1:0] flush_req,
    input logic [NUM_THREADS-1:0] flush_ack,
    input logic [NUM_THREADS-1:0] release_req,
    input logic [NUM_THREADS-1:0] release_done
);

  // ---------------------------------------------------------------------------
  // Reference limits
  // ---------------------------------------------------------------------------
  function automatic int capacity(int r);
    if (r == RES_ROB) return ROB_SEGS;
    if (r == RES_IREG) return INT_SPEC_POOL;
    if (r == RES_FREG) return FP_SPEC_POOL;
    if (r == RES_CKPT) return CKPTS;
    if (r == RES_LDC) return LD_CREDITS;
    if (r == RES_STC) return ST_CREDITS;
    return Q_ENTRIES[r-RES_Q0];
  endfunction

  function automatic int floor_of(int r);
    if (r == RES_IREG || r == RES_FREG) return 6;
    if (r == RES_ROB) return 2;
    if (r == RES_CKPT) return 0;
    return 1;
  endfunction

  logic partitions_ok;
  logic fence_ok;

  always_comb begin
    partitions_ok = 1'b1;
    for (int r = 0; r < NUM_RES; r++) begin
      int reserved;
      reserved = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (reserve[t][r] > limit[t][r]) partitions_ok = 1'b0;
        if (int'(reserve[t][r]) < floor_of(r)) partitions_ok = 1'b0;
        if (t < int'(mode)) reserved = reserved + int'(reserve[t][r]);
      end
      if (reserved > capacity(r)) partitions_ok = 1'b0;
    end
  end

  always_comb begin
    fence_ok = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fence[p]) begin
        if (PORT_SIBLING[p] < 0) fence_ok = 1'b0;
        else if (fence[PORT_SIBLING[p]]) fence_ok = 1'b0;
        else if ((PORT_CLASSES[p] & ~PORT_CLASSES[PORT_SIBLING[p]]) != '0) fence_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  // ---------------------------------------------------------------------------
  // Configuration in force
  // ---------------------------------------------------------------------------
  a_mode_supported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mode == 3'd1 || mode == 3'd2 || mode == 3'd4) && int'(mode) <= NUM_THREADS);

  // The values sampled at the reset edge are power-up values, so the first
  // cycle after a reset is not compared with them.
  logic out_of_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  a_mode_change_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_of_reset_q && mode != $past(mode) |-> $past(!busy));

  a_partitions :
  assert property (@(posedge clk) disable iff (!rst_n) partitions_ok);

  a_fence_has_sibling :
  assert property (@(posedge clk) disable iff (!rst_n) fence_ok);

  a_starve_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    starve_bound != '0 && int'(starve_bound) <= STARVE_BOUND_MAX);

  // ---------------------------------------------------------------------------
  // Thread sequences
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_weight :
    assert property (@(posedge clk) disable iff (!rst_n) weight[t] != '0);

    a_init_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) init[t] |-> state[t] == TS_OFFLINE ##1 !init[t]);

    a_online_after_init :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[t] == TS_OFFLINE && !init[t] |=> state[t] == TS_OFFLINE);

    // a thread brought online under a park request parks at once
    a_init_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
      init[t] && park_req[t] |=> state[t] != TS_ACTIVE);

    a_active_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[t] == TS_ACTIVE |=> state[t] inside {TS_ACTIVE, TS_STOPPING});

    a_stopping_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[t] == TS_STOPPING |=> state[t] inside {TS_STOPPING, TS_PARKED, TS_RELEASING, TS_ACTIVE});

    a_parked_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[t] == TS_PARKED |=> state[t] inside {TS_PARKED, TS_ACTIVE, TS_RELEASING});

    a_releasing_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[t] == TS_RELEASING |=> state[t] inside {TS_RELEASING, TS_OFFLINE});

    a_flush_while_stopping :
    assert property (@(posedge clk) disable iff (!rst_n) flush_req[t] |-> state[t] == TS_STOPPING);

    a_flush_held :
    assert property (@(posedge clk) disable iff (!rst_n) flush_req[t] && !flush_ack[t] |=> flush_req[t]);

    a_release_while_releasing :
    assert property (@(posedge clk) disable iff (!rst_n) release_req[t] |-> state[t] == TS_RELEASING);

    a_release_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_req[t] && !release_done[t] |=> release_req[t]);

    a_park_ack :
    assert property (@(posedge clk) disable iff (!rst_n) park_ack[t] == (state[t] == TS_PARKED));

    // recovery answers only a pending request
    a_flush_ack_requested :
    assert property (@(posedge clk) disable iff (!rst_n) flush_ack[t] |-> flush_req[t]);

    a_release_done_requested :
    assert property (@(posedge clk) disable iff (!rst_n) release_done[t] |-> release_req[t]);
  end

endmodule
