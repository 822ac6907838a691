// =============================================================================
// sf_cfg_prop_chk.sv : thread handshakes and their response bounds
// =============================================================================

module sf_cfg_prop_chk
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input thread_state_e [NUM_THREADS-1:0] state,
    input logic          [NUM_THREADS-1:0] init,
    input logic          [NUM_THREADS-1:0] flush_req,
    input logic          [NUM_THREADS-1:0] flush_ack,
    input logic          [NUM_THREADS-1:0] release_req,
    input logic          [NUM_THREADS-1:0] release_done,
    input logic          [NUM_THREADS-1:0] idle,
    input logic          [NUM_THREADS-1:0] park_req,
    input logic          [NUM_THREADS-1:0] park_ack,
    input logic          [NUM_THREADS-1:0] offline_req,
    input logic          [NUM_THREADS-1:0] offline_ack
);

  // A new request level acts in the second cycle after it is first sampled,
  // so a thread may show it for two cycles before its state moves.
  localparam int REQ_LAG = 2;

  typedef logic [1:0] lag_t;

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  logic          [NUM_THREADS-1:0] up_q;
  logic          [NUM_THREADS-1:0] up2_q;
  thread_state_e [NUM_THREADS-1:0] state_q;
  logic          [NUM_THREADS-1:0] init_q;
  logic          [NUM_THREADS-1:0] flush_req_q;
  logic          [NUM_THREADS-1:0] flush_ack_q;
  logic          [NUM_THREADS-1:0] release_req_q;
  logic          [NUM_THREADS-1:0] release_done_q;
  logic          [NUM_THREADS-1:0] offline_req_q;
  logic          [NUM_THREADS-1:0] offline_req_q2;
  logic          [NUM_THREADS-1:0] idle_q;
  logic          [NUM_THREADS-1:0] flushed_q;
  logic          [NUM_THREADS-1:0] flushed_q2;
  lag_t          [NUM_THREADS-1:0] park_wait_q;
  lag_t          [NUM_THREADS-1:0] stop_wait_q;
  lag_t          [NUM_THREADS-1:0] unpark_wait_q;

  logic          [NUM_THREADS-1:0] park_pending;
  logic          [NUM_THREADS-1:0] stop_pending;
  logic          [NUM_THREADS-1:0] unpark_pending;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      park_pending[t]   = (state[t] == TS_ACTIVE) && park_req[t];
      stop_pending[t]   = (state[t] == TS_ACTIVE) && offline_req[t];
      unpark_pending[t] = (state[t] == TS_PARKED) && !park_req[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q           <= '0;
      up2_q          <= '0;
      state_q        <= '{default: TS_OFFLINE};
      init_q         <= '0;
      flush_req_q    <= '0;
      flush_ack_q    <= '0;
      release_req_q  <= '0;
      release_done_q <= '0;
      offline_req_q  <= '0;
      offline_req_q2 <= '0;
      idle_q         <= '0;
      flushed_q      <= '0;
      flushed_q2     <= '0;
      park_wait_q    <= '0;
      stop_wait_q    <= '0;
      unpark_wait_q  <= '0;
    end else begin
      up_q           <= '1;
      up2_q          <= up_q;
      state_q        <= state;
      init_q         <= init;
      flush_req_q    <= flush_req;
      flush_ack_q    <= flush_ack;
      release_req_q  <= release_req;
      release_done_q <= release_done;
      offline_req_q  <= offline_req;
      offline_req_q2 <= offline_req_q;
      idle_q         <= idle;
      flushed_q2     <= flushed_q;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (state[t] != TS_STOPPING) flushed_q[t] <= 1'b0;
        else if (flush_req[t] && flush_ack[t]) flushed_q[t] <= 1'b1;
        park_wait_q[t]   <= !park_pending[t] ? '0 :
                            (park_wait_q[t] == lag_t'(REQ_LAG)) ? park_wait_q[t] : park_wait_q[t] + 1'b1;
        stop_wait_q[t]   <= !stop_pending[t] ? '0 :
                            (stop_wait_q[t] == lag_t'(REQ_LAG)) ? stop_wait_q[t] : stop_wait_q[t] + 1'b1;
        unpark_wait_q[t] <= !unpark_pending[t] ? '0 :
                            (unpark_wait_q[t] == lag_t'(REQ_LAG)) ? unpark_wait_q[t] :
                            unpark_wait_q[t] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties of each thread
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] flush_held;
  logic [NUM_THREADS-1:0] flush_ended;
  logic [NUM_THREADS-1:0] flush_stopping;
  logic [NUM_THREADS-1:0] release_held;
  logic [NUM_THREADS-1:0] release_ended;
  logic [NUM_THREADS-1:0] release_releasing;
  logic [NUM_THREADS-1:0] idle_flush;
  logic [NUM_THREADS-1:0] stop_done;
  logic [NUM_THREADS-1:0] release_offline;
  logic [NUM_THREADS-1:0] park_ack_ok;
  logic [NUM_THREADS-1:0] offline_ack_ok;
  logic [NUM_THREADS-1:0] park_bound;
  logic [NUM_THREADS-1:0] stop_bound;
  logic [NUM_THREADS-1:0] unpark_bound;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      // Flush held through its acknowledge, then dropped, and only while stopping
      flush_held[t]     = !(up_q[t] && flush_req_q[t] && !flush_ack_q[t]) || flush_req[t];
      flush_ended[t]    = !(up_q[t] && flush_req_q[t] && flush_ack_q[t]) || !flush_req[t];
      flush_stopping[t] = !flush_req[t] || (state[t] == TS_STOPPING);

      // Release held through its done, then dropped, and only while releasing
      release_held[t]      = !(up_q[t] && release_req_q[t] && !release_done_q[t]) || release_req[t];
      release_ended[t]     = !(up_q[t] && release_req_q[t] && release_done_q[t]) || !release_req[t];
      release_releasing[t] = !release_req[t] || (state[t] == TS_RELEASING);

      // A stopping thread that has gone idle flushes in the next cycle, and
      // one that has flushed and gone idle leaves STOPPING in the next cycle.
      idle_flush[t] = !(up_q[t] && state_q[t] == TS_STOPPING && state[t] == TS_STOPPING &&
                        idle_q[t] && !flushed_q[t] && !flush_ack_q[t]) || flush_req[t];
      stop_done[t]  = !(up_q[t] && state_q[t] == TS_STOPPING && flushed_q2[t] && idle_q[t]) ||
                      (state[t] != TS_STOPPING);
      release_offline[t] = !(up_q[t] && state_q[t] == TS_RELEASING && release_done_q[t]) ||
                           (state[t] == TS_OFFLINE);

      // Acknowledges
      park_ack_ok[t]    = park_ack[t] == (state[t] == TS_PARKED);
      offline_ack_ok[t] = !up2_q[t] ||
                          (offline_ack[t] == (state_q[t] == TS_OFFLINE && !init_q[t] && offline_req_q2[t]));

      // Requests act within their lag
      park_bound[t]   = !(park_pending[t] && park_wait_q[t] == lag_t'(REQ_LAG));
      stop_bound[t]   = !(stop_pending[t] && stop_wait_q[t] == lag_t'(REQ_LAG));
      unpark_bound[t] = !(unpark_pending[t] && unpark_wait_q[t] == lag_t'(REQ_LAG));
    end
  end

  logic handshakes_ok;
  logic progress_ok;
  logic acks_ok;

  assign handshakes_ok = &{flush_held, flush_ended, flush_stopping,
                           release_held, release_ended, release_releasing};
  assign progress_ok   = &{idle_flush, stop_done, release_offline,
                           park_bound, stop_bound, unpark_bound};
  assign acks_ok       = &{park_ack_ok, offline_ack_ok};

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (handshakes_ok);
      assert (progress_ok);
      assert (acks_ok);
    end
  end
`else
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_flush_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      flush_req[t] && !flush_ack[t] |=> flush_req[t])
    else $error("thread %0d: flush request dropped before its acknowledge", t);

    a_flush_ended :
    assert property (@(posedge clk) disable iff (!rst_n)
      flush_req[t] && flush_ack[t] |=> !flush_req[t])
    else $error("thread %0d: flush request held past its acknowledge", t);

    a_flush_stopping :
    assert property (@(posedge clk) disable iff (!rst_n) flush_req[t] |-> state[t] == TS_STOPPING)
    else $error("thread %0d: flush request outside STOPPING", t);

    a_release_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_req[t] && !release_done[t] |=> release_req[t])
    else $error("thread %0d: release request dropped before it was done", t);

    a_release_ended :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_req[t] && release_done[t] |=> !release_req[t])
    else $error("thread %0d: release request held past its done", t);

    a_release_releasing :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_req[t] |-> state[t] == TS_RELEASING)
    else $error("thread %0d: release request outside RELEASING", t);

    a_idle_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[t] == TS_STOPPING && idle[t] && !flushed_q[t] && !flush_ack[t] ##1
      state[t] == TS_STOPPING |-> flush_req[t])
    else $error("thread %0d: no flush in the cycle after it went idle while stopping", t);

    a_stop_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[t] == TS_STOPPING && flushed_q[t] && idle[t] |=> state[t] != TS_STOPPING)
    else $error("thread %0d: still stopping after its flush and idle", t);

    a_release_offline :
    assert property (@(posedge clk) disable iff (!rst_n)
      state[t] == TS_RELEASING && release_done[t] |=> state[t] == TS_OFFLINE)
    else $error("thread %0d: not offline in the cycle after its release", t);

    a_park_ack :
    assert property (@(posedge clk) disable iff (!rst_n) park_ack[t] == (state[t] == TS_PARKED))
    else $error("thread %0d: park acknowledge differs from PARKED", t);

    a_offline_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
      up2_q[t] |-> offline_ack[t] == ($past(state[t]) == TS_OFFLINE && !$past(init[t]) &&
                                      $past(offline_req[t], 2)))
    else $error("thread %0d: offline acknowledge differs from its request and state", t);

    a_park_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      park_pending[t] |-> park_wait_q[t] < lag_t'(REQ_LAG))
    else $error("thread %0d: still active %0d cycles into its park request", t, REQ_LAG);

    a_stop_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      stop_pending[t] |-> stop_wait_q[t] < lag_t'(REQ_LAG))
    else $error("thread %0d: still active %0d cycles into its offline request", t, REQ_LAG);

    a_unpark_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      unpark_pending[t] |-> unpark_wait_q[t] < lag_t'(REQ_LAG))
    else $error("thread %0d: still parked %0d cycles after its park request fell", t, REQ_LAG);
  end
`endif

endmodule
