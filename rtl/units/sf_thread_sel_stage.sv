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

  // Staging is read as WIDTH banks of two rows. Every run of WIDTH entries
  // from any position holds one entry of each bank, so a read picks a row in
  // each bank and rotates the banks by the head bank.
  localparam int BANK_W = $clog2(WIDTH);

  typedef logic [BANK_W-1:0] bank_t;

  function automatic bank_t bank_of(ptr_t p);
    return bank_t'((int'(p) >= WIDTH) ? int'(p) - WIDTH : int'(p));
  endfunction

  bank_t                 head_bank;
  logic    [  WIDTH-1:0] near_row;
  uop_t    [  WIDTH-1:0] bank_uop;
  op_dec_t [  WIDTH-1:0] bank_dec;
  op_dec_t [  WIDTH-1:0] bank_dec_far;
  op_dec_t [2*WIDTH-1:0] stg_dec;

  always_comb begin
    head_bank = bank_of(head_q);
    for (int b = 0; b < WIDTH; b++) begin
      // row 1 holds the entry of bank b in the window when row 0 lies behind
      // the head
      near_row[b]     = int'(wrap(b + STG_DEPTH - int'(head_q))) >= WIDTH;
      bank_uop[b]     = near_row[b] ? stg_uop_q[b+WIDTH] : stg_uop_q[b];
      bank_dec[b]     = near_row[b] ? stg_dec_q[b+WIDTH] : stg_dec_q[b];
      bank_dec_far[b] = near_row[b] ? stg_dec_q[b] : stg_dec_q[b+WIDTH];
    end
    win_uop = '0;
    stg_dec = '0;
    for (int k = 0; k < WIDTH; k++) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (int'(head_bank) + k == b || int'(head_bank) + k == b + WIDTH) begin
          win_uop[k]       = win_uop[k] | bank_uop[b];
          stg_dec[k]       = stg_dec[k] | bank_dec[b];
          stg_dec[k+WIDTH] = stg_dec[k+WIDTH] | bank_dec_far[b];
        end
      end
    end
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

  // Lane j lands in bank (tail bank + j), so each bank takes one rotated
  // lane and only the write enable tells the rows apart.
  ptr_t                    tail_pos;
  bank_t                   tail_bank;
  uop_t    [    WIDTH-1:0] lane_uop;
  op_dec_t [    WIDTH-1:0] lane_dec;
  logic    [STG_DEPTH-1:0] write;

  always_comb begin
    tail_pos  = wrap(int'(head_q) + int'(count_q));
    tail_bank = bank_of(tail_pos);
    lane_uop  = '0;
    lane_dec  = '0;
    for (int b = 0; b < WIDTH; b++) begin
      for (int j = 0; j < WIDTH; j++) begin
        if (int'(tail_bank) + j == b || int'(tail_bank) + j == b + WIDTH) begin
          lane_uop[b] = lane_uop[b] | in_uop[j];
          lane_dec[b] = lane_dec[b] | in_dec[j];
        end
      end
    end
    write = '0;
    for (int j = 0; j < WIDTH; j++) begin
      if (num_t'(j) < accept_n) write[wrap(int'(tail_pos)+j)] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < STG_DEPTH; e++) begin
      if (write[e]) begin
        stg_uop_q[e] <= lane_uop[e%WIDTH];
        stg_dec_q[e] <= lane_dec[e%WIDTH];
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
      ext_dec[m]   = stg_dec[m];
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
      win_dec_q <= stg_dec[WIDTH-1:0];
    end else begin
      win_dec_q <= win_dec_d;
    end
  end

endmodule
