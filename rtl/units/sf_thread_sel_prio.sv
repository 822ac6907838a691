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

  localparam int CASES = 4;

  logic  [NUM_THREADS-1:0][            5:0]            wait_q;
  logic  [NUM_THREADS-1:0][            5:0]            wait_up;
  logic  [NUM_THREADS-1:0]                             clear;
  logic  [NUM_THREADS-1:0]                             clear_q;
  tid_t                                                rr_q;
  logic  [            5:0]                             starve_at;
  logic  [NUM_THREADS-1:0]                             starve_up;
  logic                                                starve_clear;
  prod_t [NUM_THREADS-1:0][NUM_THREADS-1:0]            scaled;
  logic  [NUM_THREADS-1:0][NUM_THREADS-1:0][CASES-1:0] order_d;
  logic  [NUM_THREADS-1:0][NUM_THREADS-1:0][CASES-1:0] order_q;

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
        wait_q[t] <= clear[t] ? '0 : wait_up[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order for the next group
  // ---------------------------------------------------------------------------
  // The order of each pair is formed for the four ways the pick of this
  // cycle can clear their two counts, and the next cycle selects one by the
  // registered clears, so the order uses the counts of the pick it serves.
  // A thread is starving one cycle before its wait could pass the bound
  // behind every other starving thread.
  assign starve_at    = (starve_bound > 6'(NUM_THREADS)) ? starve_bound - 6'(NUM_THREADS) : '0;
  assign starve_clear = starve_at == '0;

  function automatic int rr_rank(int t, tid_t first);
    return (t >= int'(first)) ? t - int'(first) : t - int'(first) + NUM_THREADS;
  endfunction

  always_comb begin
    for (int i = 0; i < NUM_THREADS; i++) begin
      clear[i]     = init[i] || !ready[i] || served[i];
      wait_up[i]   = (wait_q[i] == 6'(WAIT_MAX)) ? wait_q[i] : wait_q[i] + 1'b1;
      starve_up[i] = wait_up[i] >= starve_at;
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
        for (int c = 0; c < CASES; c++) begin
          logic       clear_i;
          logic       clear_j;
          logic [5:0] wait_i;
          logic [5:0] wait_j;
          logic       starve_i;
          logic       starve_j;
          logic       rr_first;
          clear_i  = c[1];
          clear_j  = c[0];
          wait_i   = clear_i ? '0 : wait_up[i];
          wait_j   = clear_j ? '0 : wait_up[j];
          starve_i = clear_i ? starve_clear : starve_up[i];
          starve_j = clear_j ? starve_clear : starve_up[j];
          rr_first = rr_rank(i, rr_q) < rr_rank(j, rr_q);
          if (i == j) order_d[i][j][c] = 1'b0;
          else if (starve_i != starve_j) order_d[i][j][c] = starve_i;
          else if (starve_i && wait_i != wait_j) order_d[i][j][c] = wait_i > wait_j;
          else if (!starve_i && scaled[i][j] != scaled[j][i])
            order_d[i][j][c] = scaled[i][j] < scaled[j][i];
          else order_d[i][j][c] = rr_first;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q    <= '0;
      clear_q <= '1;
      for (int i = 0; i < NUM_THREADS; i++) begin
        for (int j = 0; j < NUM_THREADS; j++) order_q[i][j] <= {CASES{i < j}};
      end
    end else begin
      rr_q    <= (int'(rr_q) == NUM_THREADS - 1) ? '0 : rr_q + 1'b1;
      clear_q <= clear;
      order_q <= order_d;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_THREADS; i++) begin
      for (int j = 0; j < NUM_THREADS; j++) ahead[i][j] = order_q[i][j][{clear_q[i], clear_q[j]}];
    end
  end

endmodule
