// =============================================================================
// tb_rob_tags.sv : random test of the trap tag table
// =============================================================================

module tb_rob_tags
  import sf_build_pkg::*, sf_pkg::*;
;

  localparam int AHEAD_MAX = 5 * WIDTH;

  logic                                  clk;
  logic                                  rst_n;
  logic   [NUM_THREADS-1:0][WIDTH-1:0]   acc_valid;
  brtag_t [NUM_THREADS-1:0][WIDTH-1:0]   acc_br_tag;
  logic   [NUM_THREADS-1:0]              kill_valid;
  seq_t   [NUM_THREADS-1:0]              kill_seq;
  logic   [NUM_THREADS-1:0]              init;
  seq_t   [NUM_THREADS-1:0]              next_seq;
  logic   [NUM_THREADS-1:0]              next_valid;
  brtag_t [NUM_THREADS-1:0]              next_br_tag;

  sf_rob_tags dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .acc_valid  (acc_valid),
      .acc_br_tag (acc_br_tag),
      .kill_valid (kill_valid),
      .kill_seq   (kill_seq),
      .init       (init),
      .next_seq   (next_seq),
      .next_valid (next_valid),
      .next_br_tag(next_br_tag)
  );

  // ---------------------------------------------------------------------------
  // Reference: tags of the accepted ops not yet retired, by sequence number
  // ---------------------------------------------------------------------------
  brtag_t sent     [NUM_THREADS][$];
  seq_t   retired  [NUM_THREADS];
  int     errors;
  int     checks_tagged;
  int     checks_bypass;
  int     checks_empty;
  int     kills;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check_outputs(input int cycle);
    for (int t = 0; t < NUM_THREADS; t++) begin
      bit     expect_valid;
      brtag_t expect_tag;
      int     lanes;
      lanes = 0;
      while (lanes < WIDTH && acc_valid[t][lanes]) lanes++;
      expect_valid = sent[t].size() != 0 || lanes != 0;
      expect_tag   = sent[t].size() != 0 ? sent[t][0] : acc_br_tag[t][0];
      if (next_valid[t] !== expect_valid) begin
        $display("ERROR cycle %0d thread %0d: next_valid %b, expected %b", cycle, t, next_valid[t],
                 expect_valid);
        errors++;
      end else if (expect_valid && next_br_tag[t] !== expect_tag) begin
        $display("ERROR cycle %0d thread %0d: tag %02x, expected %02x", cycle, t, next_br_tag[t],
                 expect_tag);
        errors++;
      end else if (!expect_valid) begin
        checks_empty++;
      end else if (sent[t].size() == 0) begin
        checks_bypass++;
      end else begin
        checks_tagged++;
      end
    end
  endtask

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    errors        = 0;
    checks_tagged = 0;
    checks_bypass = 0;
    checks_empty  = 0;
    kills         = 0;
    acc_valid     = '0;
    acc_br_tag    = '0;
    kill_valid    = '0;
    kill_seq      = '0;
    init          = '0;
    next_seq      = '0;
    rst_n         = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      sent[t]    = {};
      retired[t] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < cycles; c++) begin
      // stimulus of this cycle
      for (int t = 0; t < NUM_THREADS; t++) begin
        int pick;
        kill_valid[t] = 1'b0;
        init[t]       = 1'b0;
        acc_valid[t]  = '0;
        pick          = int'($urandom_range(99));
        if (pick < 2) begin
          init[t] = 1'b1;
        end else if (pick < 10 && sent[t].size() != 0) begin
          kill_valid[t] = 1'b1;
          kill_seq[t]   = retired[t] + seq_t'($urandom_range(sent[t].size()));
        end else if (pick < 60) begin
          int lanes;
          lanes = int'($urandom_range(WIDTH));
          if (sent[t].size() + lanes > AHEAD_MAX) lanes = AHEAD_MAX - sent[t].size();
          for (int j = 0; j < WIDTH; j++) begin
            acc_valid[t][j]  = j < lanes;
            acc_br_tag[t][j] = brtag_t'($urandom);
          end
          // a lane after a gap is not accepted
          if ($urandom_range(9) == 0) acc_valid[t][WIDTH-1] = 1'b1;
        end
        next_seq[t] = retired[t];
      end
      #1;
      check_outputs(c);

      // reference update at the edge
      @(posedge clk);
      for (int t = 0; t < NUM_THREADS; t++) begin
        int take;
        if (init[t]) begin
          sent[t]    = {};
          retired[t] = '0;
          continue;
        end
        if (kill_valid[t]) begin
          int keep;
          keep = int'(seq_t'(kill_seq[t] - retired[t]));
          while (sent[t].size() > keep) void'(sent[t].pop_back());
          kills++;
          continue;
        end
        for (int j = 0; j < WIDTH; j++) begin
          if (!acc_valid[t][j]) break;
          sent[t].push_back(acc_br_tag[t][j]);
        end
        take = int'($urandom_range(sent[t].size() < 3 ? sent[t].size() : 3));
        repeat (take) begin
          void'(sent[t].pop_front());
          retired[t] = retired[t] + 1'b1;
        end
      end
      @(negedge clk);
    end

    $display("tags seed %0d: %0d cycles, %0d kills, %0d tagged, %0d passed through, %0d empty",
             seed, cycles, kills, checks_tagged, checks_bypass, checks_empty);
    if (checks_tagged == 0 || checks_bypass == 0 || checks_empty == 0 || kills == 0) begin
      $display("ERROR a case was never reached");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL tags: %0d errors", errors);
    $display("PASS tags");
    $finish;
  end

endmodule
