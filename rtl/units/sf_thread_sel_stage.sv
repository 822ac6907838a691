// =============================================================================
// sf_thread_sel_stage.sv : one thread's staging buffer and sequence state
// =============================================================================

module sf_thread_sel_stage
  import sf_build_pkg::*, sf_pkg::*, sf_thread_sel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---------------------------------------------------------------------------
    // Input lanes
    // ---------------------------------------------------------------------------
    input  logic [WIDTH-1:0] in_valid,
    input  uop_t [WIDTH-1:0] in_uop,
    output logic             in_ready,

    // ---------------------------------------------------------------------------
    // Thread control
    // ---------------------------------------------------------------------------
    input logic            active,
    input logic            init,
    input logic            kill_valid,
    input seq_t            kill_seq,
    input logic [SLOT_W:0] retired,

    // ---------------------------------------------------------------------------
    // Picks
    // ---------------------------------------------------------------------------
    input logic [WIDTH-1:0] take,

    // ---------------------------------------------------------------------------
    // Oldest ops and state
    // ---------------------------------------------------------------------------
    output logic    [              WIDTH-1:0] win_valid,
    output uop_t    [              WIDTH-1:0] win_uop,
    output op_dec_t [              WIDTH-1:0] win_dec,
    output seq_t                              head_seq,
    output logic    [$clog2(STG_DEPTH+1)-1:0] staged,
    output seq_t                              in_flight,
    output logic                              idle,

    // ---------------------------------------------------------------------------
    // Staged and arriving ops behind the head
    // ---------------------------------------------------------------------------
    output logic    [2*WIDTH-1:0] ext_valid,
    output op_dec_t [2*WIDTH-1:0] ext_dec
);

  localparam int PTR_W = $clog2(STG_DEPTH);
  localparam int COUNT_W = $clog2(STG_DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic ptr_t wrap(int unsigned p);
    return ptr_t'((p >= STG_DEPTH) ? p - STG_DEPTH : p);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  uop_t    stg_uop_q [STG_DEPTH];
  op_dec_t stg_dec_q [STG_DEPTH];
  ptr_t    head_q;
  count_t  count_q;
  seq_t    head_seq_q;
  seq_t    ret_seq_q;

  // ---------------------------------------------------------------------------
  // Window of the oldest ops
  // ---------------------------------------------------------------------------
  // The valid bits and decode of the window are registered, so that a pick
  // starts from flops. The ops themselves are read through the head pointer.
  logic    [WIDTH-1:0] win_valid_q;
  op_dec_t [WIDTH-1:0] win_dec_q;

  always_comb begin
    for (int k = 0; k < WIDTH; k++) win_uop[k] = stg_uop_q[wrap(int'(head_q)+k)];
  end

  assign win_valid = win_valid_q;
  assign win_dec   = win_dec_q;

  assign head_seq  = head_seq_q;
  assign staged    = count_q;
  assign in_flight = head_seq_q - ret_seq_q;
  assign idle      = (head_seq_q == ret_seq_q);

  // ---------------------------------------------------------------------------
  // Input acceptance
  // ---------------------------------------------------------------------------
  num_t                accept_n;
  op_dec_t [WIDTH-1:0] in_dec;

  // Ready is gated by the reset input so that no lane transfers during reset.
  assign in_ready = rst_n && active && !init && !kill_valid && (count_q <= count_t'(WIDTH));

  always_comb begin
    logic run;
    run      = in_ready;
    accept_n = '0;
    for (int j = 0; j < WIDTH; j++) begin
      run = run && in_valid[j];
      if (run) accept_n = accept_n + 1'b1;
    end
  end

  always_comb begin
    for (int j = 0; j < WIDTH; j++) in_dec[j] = op_decode(in_uop[j]);
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < WIDTH; j++) begin
      if (num_t'(j) < accept_n) begin
        stg_uop_q[wrap(int'(head_q)+int'(count_q)+j)] <= in_uop[j];
        stg_dec_q[wrap(int'(head_q)+int'(count_q)+j)] <= in_dec[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers and sequence numbers
  // ---------------------------------------------------------------------------
  // A kill keeps only staged ops older than the flush point, so the next op
  // accepted takes the kill's sequence number. A thread that is not active
  // renames nothing, so its staged ops are dropped.
  seq_t kill_dist;
  count_t kept;
  ptr_t head_next;
  seq_t seq_next;
  count_t count_next;

  // The picks arrive late as a prefix of the window, so every outcome is
  // formed ahead and the one-hot end of the prefix selects one.
  logic [WIDTH:0] stop;

  always_comb begin
    stop[0] = !take[0];
    for (int e = 1; e < WIDTH; e++) stop[e] = take[e-1] && !take[e];
    stop[WIDTH] = take[WIDTH-1];

    head_next = '0;
    seq_next = '0;
    count_next = '0;
    for (int e = 0; e <= WIDTH; e++) begin
      if (stop[e]) begin
        head_next  = head_next | wrap(int'(head_q) + e);
        seq_next   = seq_next | (head_seq_q + seq_t'(e));
        count_next = count_next | (count_q + count_t'(accept_n) - count_t'(e));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next window
  // ---------------------------------------------------------------------------
  // Op m behind the head is staged or arrives now. The next window starts
  // at the end of the pick, or stays at the head on a kill.
  logic    [  WIDTH-1:0] win_valid_d;
  op_dec_t [  WIDTH-1:0] win_dec_d;

  always_comb begin
    for (int m = 0; m < 2 * WIDTH; m++) begin
      ext_valid[m] = count_t'(m) < count_q + count_t'(accept_n);
      ext_dec[m]   = stg_dec_q[wrap(int'(head_q)+m)];
      if (count_t'(m) >= count_q) begin
        for (int j = 0; j < WIDTH; j++) begin
          if (int'(count_q) + j == m) ext_dec[m] = in_dec[j];
        end
      end
    end

    win_valid_d = '0;
    win_dec_d   = '0;
    for (int e = 0; e <= WIDTH; e++) begin
      if (stop[e]) begin
        for (int k = 0; k < WIDTH; k++) begin
          win_valid_d[k] = win_valid_d[k] | ext_valid[e+k];
          win_dec_d[k]   = win_dec_d[k] | ext_dec[e+k];
        end
      end
    end
  end

  assign kill_dist = kill_seq - head_seq_q;

  always_comb begin
    if (kill_dist[SEQ_W-1] || kill_dist == '0) kept = '0;
    else if (kill_dist < seq_t'(count_q)) kept = count_t'(kill_dist);
    else kept = count_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q     <= '0;
      count_q    <= '0;
      head_seq_q <= '0;
      ret_seq_q  <= '0;
    end else if (init) begin
      head_q     <= '0;
      count_q    <= '0;
      head_seq_q <= '0;
      ret_seq_q  <= '0;
    end else begin
      ret_seq_q <= ret_seq_q + seq_t'(retired);
      if (kill_valid) begin
        count_q <= kept;
        if (kept == '0) head_seq_q <= kill_seq;
      end else if (!active) begin
        count_q <= '0;
      end else begin
        head_q     <= head_next;
        head_seq_q <= seq_next;
        count_q    <= count_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      win_valid_q <= '0;
    end else if (kill_valid) begin
      for (int k = 0; k < WIDTH; k++) win_valid_q[k] <= count_t'(k) < kept;
    end else if (!active) begin
      win_valid_q <= '0;
    end else begin
      win_valid_q <= win_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (kill_valid || !active) begin
      for (int k = 0; k < WIDTH; k++) win_dec_q[k] <= stg_dec_q[wrap(int'(head_q)+k)];
    end else begin
      win_dec_q <= win_dec_d;
    end
  end

endmodule
