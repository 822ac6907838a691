// =============================================================================
// sf_thread_sel_prio.sv : thread order for slot assignment, starvation counts
// =============================================================================

module sf_thread_sel_prio
  import sf_build_pkg::*, sf_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [NUM_THREADS-1:0]                  ready,
    input  logic [NUM_THREADS-1:0]                  served,
    input  seq_t [NUM_THREADS-1:0]                  in_flight,
    input  logic [NUM_THREADS-1:0][            3:0] weight,
    input  logic [            5:0]                  starve_bound,
    input  logic [NUM_THREADS-1:0]                  init,
    output logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead
);

  localparam int WAIT_MAX = 63;
  localparam int PROD_W = SEQ_W + 4;

  typedef logic [PROD_W-1:0] prod_t;

  logic [NUM_THREADS-1:0][            5:0] wait_q;
  logic [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_q;
  tid_t                                    rr_q;

  // ---------------------------------------------------------------------------
  // Starvation counts
  // ---------------------------------------------------------------------------
  // A thread that can rename but gets no slot counts up; a slot or nothing to
  // rename clears the count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (init[t] || !ready[t] || served[t]) wait_q[t] <= '0;
        else if (wait_q[t] != 6'(WAIT_MAX)) wait_q[t] <= wait_q[t] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order for the next group
  // ---------------------------------------------------------------------------
  // The order is taken from this cycle's counts, one cycle old when used.
  // Starving threads are flagged that many cycles early (one per thread that
  // may be ahead of it, plus the cycle of staleness), so that every thread
  // gets its slot within the bound.
  logic  [            5:0]                  starve_at;
  logic  [NUM_THREADS-1:0]                  starving;
  prod_t [NUM_THREADS-1:0][NUM_THREADS-1:0] scaled;
  logic  [NUM_THREADS-1:0][NUM_THREADS-1:0] ahead_d;

  assign starve_at = (starve_bound > 6'(NUM_THREADS)) ? starve_bound - 6'(NUM_THREADS) : '0;

  function automatic int rr_rank(int t, tid_t first);
    return (t >= int'(first)) ? t - int'(first) : t - int'(first) + NUM_THREADS;
  endfunction

  always_comb begin
    for (int i = 0; i < NUM_THREADS; i++) begin
      starving[i] = wait_q[i] >= starve_at;
      for (int j = 0; j < NUM_THREADS; j++) begin
        seq_t       count;
        logic [3:0] w;
        count        = in_flight[i][SEQ_W-1] ? '0 : in_flight[i];
        w            = (weight[j] == '0) ? 4'd1 : weight[j];
        scaled[i][j] = prod_t'(count) * prod_t'(w);
      end
    end
  end

  // i goes ahead of j: starving first, longest wait first, then the smaller
  // in-flight count per unit of weight, then round robin
  always_comb begin
    for (int i = 0; i < NUM_THREADS; i++) begin
      for (int j = 0; j < NUM_THREADS; j++) begin
        logic rr_first;
        rr_first = rr_rank(i, rr_q) < rr_rank(j, rr_q);
        if (i == j) ahead_d[i][j] = 1'b0;
        else if (starving[i] != starving[j]) ahead_d[i][j] = starving[i];
        else if (starving[i] && wait_q[i] != wait_q[j]) ahead_d[i][j] = wait_q[i] > wait_q[j];
        else if (!starving[i] && scaled[i][j] != scaled[j][i])
          ahead_d[i][j] = scaled[i][j] < scaled[j][i];
        else ahead_d[i][j] = rr_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
      for (int i = 0; i < NUM_THREADS; i++) begin
        for (int j = 0; j < NUM_THREADS; j++) ahead_q[i][j] <= (i < j);
      end
    end else begin
      rr_q    <= (int'(rr_q) == NUM_THREADS - 1) ? '0 : rr_q + 1'b1;
      ahead_q <= ahead_d;
    end
  end

  assign ahead = ahead_q;

endmodule
