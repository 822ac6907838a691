// =============================================================================
// sf_freelist_chk.sv : register state checks for one free list
// =============================================================================

module sf_freelist_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int PREGS = INT_PREGS,
    parameter int DEPTH = PREGS - 1,
    parameter int PTR_W = $clog2(DEPTH)
) (
    input logic                               clk,
    input logic                               rst_n,
    input preg_t [      DEPTH-1:0]            fifo_q,
    input logic  [      WIDTH-1:0][PTR_W-1:0] head_ptr_q,
    input logic  [      PTR_W-1:0]            tail_q,
    input cnt_t                               free_q,
    input logic  [      PREGS-1:0][      2:0] count_q,
    input logic  [      WIDTH-1:0]            push_valid_q,
    input preg_t [      WIDTH-1:0]            push_preg_q,
    input preg_t [      WIDTH-1:0]            head,
    input logic  [       SLOT_W:0]            avail,
    input logic  [      WIDTH-1:0]            alloc_valid,
    input tid_t  [      WIDTH-1:0]            alloc_tid,
    input logic  [      WIDTH-1:0]            inc_valid,
    input preg_t [      WIDTH-1:0]            inc_preg,
    input logic  [      WIDTH-1:0]            rel_valid,
    input preg_t [      WIDTH-1:0]            rel_preg,
    input logic  [      WIDTH-1:0]            occ_valid,
    input tid_t  [      WIDTH-1:0]            occ_tid,
    input cnt_t  [NUM_THREADS-1:0]            occ_q
);

  localparam int RC_MAX = 7;

  logic [PTR_W-1:0] head_q;

  assign head_q = head_ptr_q[0];

  // ---------------------------------------------------------------------------
  // Register states
  // ---------------------------------------------------------------------------
  // Each register is counted once for every state it is found in, and a total
  // other than one is a lost or duplicated register. The states are seen as
  // follows, at every clock edge:
  //   free              in the list between the head and free_q slots on
  //   mapped            reference count above zero
  //   awaiting release  count back at zero, push lane valid for this cycle
  // A register popped in RN2 has its count set in the same cycle as the head
  // moves past it, and a pushed one enters the list as its lane clears, so
  // the total never passes through zero or two.
  int   places    [PREGS];
  logic states_ok;
  int   bad_preg;

  always_comb begin
    int slot;
    int preg;
    for (int r = 0; r < PREGS; r++) begin
      places[r] = (count_q[r] != '0) ? 1 : 0;
    end
    for (int n = 0; n < DEPTH; n++) begin
      slot = (int'(head_q) + n) % DEPTH;
      preg = int'(fifo_q[slot]);
      if (n < int'(free_q) && preg < PREGS) begin
        places[preg] = places[preg] + 1;
      end
    end
    for (int i = 0; i < WIDTH; i++) begin
      preg = int'(push_preg_q[i]);
      if (push_valid_q[i] && preg < PREGS) begin
        places[preg] = places[preg] + 1;
      end
    end
    states_ok = places[0] == 0;
    bad_preg  = 0;
    for (int r = PREGS - 1; r > 0; r--) begin
      if (places[r] != 1) begin
        states_ok = 1'b0;
        bad_preg  = r;
      end
    end
  end

  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) states_ok)
  else $error("register p%0d is in %0d states", bad_preg, places[bad_preg]);

  logic head_lanes_ok;

  always_comb begin
    head_lanes_ok = 1'b1;
    for (int i = 1; i < WIDTH; i++) begin
      if (int'(head_ptr_q[i]) != (int'(head_q) + i) % DEPTH) head_lanes_ok = 1'b0;
    end
  end

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_q) <= DEPTH);

  a_head_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) head_lanes_ok);

  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(tail_q) == (int'(head_q) + int'(free_q)) % DEPTH);

  // ---------------------------------------------------------------------------
  // Pops
  // ---------------------------------------------------------------------------
  int pops;
  logic [PREGS-1:0] set;

  always_comb begin
    int preg;
    pops = $countones(alloc_valid);
    set  = '0;
    for (int i = 0; i < WIDTH; i++) begin
      preg = int'(head[i]);
      if (i < pops && preg < PREGS) begin
        set[preg] = 1'b1;
      end
    end
  end

  a_pop_avail :
  assert property (@(posedge clk) disable iff (!rst_n) pops <= int'(avail))
  else $error("%0d pops with %0d registers available", pops, avail);

  // ---------------------------------------------------------------------------
  // Count updates
  // ---------------------------------------------------------------------------
  logic counts_ok;
  int   bad_count;

  always_comb begin
    counts_ok = 1'b1;
    bad_count = 0;
    for (int r = PREGS - 1; r >= 0; r--) begin
      int sum;
      int incs;
      int rels;
      incs = 0;
      rels = 0;
      for (int i = 0; i < WIDTH; i++) begin
        if (inc_valid[i] && int'(inc_preg[i]) == r) incs++;
        if (rel_valid[i] && int'(rel_preg[i]) == r) rels++;
      end
      sum = (set[r] ? 1 : int'(count_q[r])) + incs - rels;
      // p0 takes any number of references and never changes
      if (r != 0 && (sum < 0 || sum > RC_MAX || (set[r] && rels != 0) ||
                     (incs != 0 && !set[r] && count_q[r] == '0))) begin
        counts_ok = 1'b0;
        bad_count = r;
      end
    end
  end

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok)
  else $error("count of p%0d leaves its range or changes while free", bad_count);

  a_p0_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_q[0] == '0);

  a_p0_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !set[0]);

  // ---------------------------------------------------------------------------
  // Pushes
  // ---------------------------------------------------------------------------
  logic pushes_ok;

  always_comb begin
    pushes_ok = 1'b1;
    for (int i = 0; i < WIDTH; i++) begin
      if (push_valid_q[i] && push_preg_q[i] == '0) pushes_ok = 1'b0;
      for (int k = 0; k < i; k++) begin
        if (push_valid_q[i] && push_valid_q[k] && push_preg_q[i] == push_preg_q[k]) begin
          pushes_ok = 1'b0;
        end
      end
    end
  end

  a_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) pushes_ok);

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  logic occ_ok;

  always_comb begin
    occ_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      int level;
      level = int'(occ_q[t]);
      for (int i = 0; i < WIDTH; i++) begin
        if (alloc_valid[i] && alloc_tid[i] == tid_t'(t)) level++;
        if (occ_valid[i] && occ_tid[i] == tid_t'(t)) level--;
      end
      if (level < 0 || level >= 2 ** CNT_W) occ_ok = 1'b0;
    end
  end

  a_occ_range :
  assert property (@(posedge clk) disable iff (!rst_n) occ_ok)
  else $error("occupancy leaves its range: %0p", occ_q);

endmodule
