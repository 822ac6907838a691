// =============================================================================
// sf_rob_tags.sv : branch tags of accepted ops not yet dispatched
// =============================================================================

module sf_rob_tags
  import sf_build_pkg::*, sf_pkg::*;
#(
    // A thread can have 5*WIDTH accepted ops ahead of dispatch, 2*WIDTH
    // staged and a group each in RN1, RN2 and DS.
    localparam int TAG_DEPTH = 2 ** $clog2(6 * WIDTH),
    localparam int TAG_W     = $clog2(TAG_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // lanes accepted at the engine input
    input logic   [NUM_THREADS-1:0][WIDTH-1:0] acc_valid,
    input brtag_t [NUM_THREADS-1:0][WIDTH-1:0] acc_br_tag,

    // numbering
    input logic [NUM_THREADS-1:0] kill_valid,
    input seq_t [NUM_THREADS-1:0] kill_seq,
    input logic [NUM_THREADS-1:0] init,

    // op at the next sequence number to retire
    input  seq_t   [NUM_THREADS-1:0] next_seq,
    output logic   [NUM_THREADS-1:0] next_valid,
    output brtag_t [NUM_THREADS-1:0] next_br_tag
);

  typedef logic [TAG_W-1:0] index_t;
  typedef logic [SLOT_W:0] count_t;

  brtag_t [NUM_THREADS-1:0][TAG_DEPTH-1:0] tag_q;
  seq_t   [NUM_THREADS-1:0]                accept_seq_q;
  count_t [NUM_THREADS-1:0]                accept_n;

  // ---------------------------------------------------------------------------
  // Accepted prefix
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic run;
      run         = 1'b1;
      accept_n[t] = '0;
      for (int j = 0; j < WIDTH; j++) begin
        run = run && acc_valid[t][j];
        if (run) accept_n[t] = accept_n[t] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Numbering as thread select assigns it
  // ---------------------------------------------------------------------------
  // A kill or an init never meets an accepted lane, because in_ready is low
  // in both cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_seq_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (init[t]) accept_seq_q[t] <= '0;
        else if (kill_valid[t]) accept_seq_q[t] <= kill_seq[t];
        else accept_seq_q[t] <= accept_seq_q[t] + seq_t'(accept_n[t]);
      end
    end
  end

  // Each entry picks the lane that lands on it, so the table is plain flops
  // rather than a memory with a write port per lane.
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < TAG_DEPTH; e++) begin
        index_t lane;
        lane = index_t'(e) - index_t'(accept_seq_q[t]);
        if (lane < index_t'(accept_n[t])) tag_q[t][e] <= acc_br_tag[t][lane[SLOT_W-1:0]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup, with the lanes accepted in this cycle passed through
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      next_valid[t]  = accept_seq_q[t] != next_seq[t];
      next_br_tag[t] = tag_q[t][index_t'(next_seq[t])];
      if (!next_valid[t] && accept_n[t] != '0) begin
        next_valid[t]  = 1'b1;
        next_br_tag[t] = acc_br_tag[t][0];
      end
    end
  end

endmodule
