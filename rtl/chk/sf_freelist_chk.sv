// =============================================================================
// sf_freelist_chk.sv : register state checks for one free list
// =============================================================================

module sf_freelist_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int PREGS = INT_PREGS,
    parameter int DEPTH = PREGS - 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input cnt_t                         free_q,
    input logic  [      PREGS-1:0][2:0] count_q,
    input logic  [      WIDTH-1:0]      push_valid_q,
    input preg_t [      WIDTH-1:0]      push_preg_q,
    input preg_t [      WIDTH-1:0]      head,
    input logic  [       SLOT_W:0]      avail,
    input logic  [      WIDTH-1:0]      alloc_valid,
    input tid_t  [      WIDTH-1:0]      alloc_tid,
    input logic  [      WIDTH-1:0]      inc_valid,
    input preg_t [      WIDTH-1:0]      inc_preg,
    input logic  [      WIDTH-1:0]      rel_valid,
    input preg_t [      WIDTH-1:0]      rel_preg,
    input logic  [      WIDTH-1:0]      occ_valid,
    input tid_t  [      WIDTH-1:0]      occ_tid,
    input cnt_t  [NUM_THREADS-1:0]      occ_q
);

  localparam int RC_MAX = 7;

  // ---------------------------------------------------------------------------
  // Reference list and counts
  // ---------------------------------------------------------------------------
  // The checker keeps its own list in order and its own count of every
  // register, both advanced at each clock edge from the unit's inputs and
  // its registered push lanes.
  int               list_q      [DEPTH];
  int               list_head_q;
  int               list_size_q;
  int               refs_q      [PREGS];
  logic [PREGS-1:0] listed_q;

  int               pops;
  logic [PREGS-1:0] set;

  always_comb begin
    int preg;
    pops = $countones(alloc_valid);
    set  = '0;
    for (int i = 0; i < WIDTH; i++) begin
      preg = int'(head[i]);
      if (i < pops && preg < PREGS) set[preg] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < DEPTH; s++) list_q[s] <= s + 1;
      for (int r = 0; r < PREGS; r++) refs_q[r] <= 0;
      list_head_q <= 0;
      list_size_q <= DEPTH;
      listed_q    <= {{(PREGS - 1) {1'b1}}, 1'b0};
    end else begin
      int               next_head;
      int               next_size;
      int               refs      [PREGS];
      logic [PREGS-1:0] listed;
      next_head = list_head_q;
      next_size = list_size_q;
      listed    = listed_q;
      for (int r = 0; r < PREGS; r++) refs[r] = refs_q[r];

      // pops from the head
      for (int i = 0; i < pops && next_size > 0; i++) begin
        listed[list_q[next_head]] = 1'b0;
        refs[list_q[next_head]]   = 1;
        next_head                 = (next_head + 1) % DEPTH;
        next_size--;
      end

      // increments and releases of mapped registers
      for (int i = 0; i < WIDTH; i++) begin
        if (inc_valid[i] && inc_preg[i] != '0) refs[int'(inc_preg[i])]++;
        if (rel_valid[i] && rel_preg[i] != '0) refs[int'(rel_preg[i])]--;
      end

      // pushes of the last cycle's releases at the tail
      for (int i = 0; i < WIDTH; i++) begin
        if (push_valid_q[i] && next_size < DEPTH) begin
          list_q[(next_head+next_size)%DEPTH] <= int'(push_preg_q[i]);
          listed[int'(push_preg_q[i])] = 1'b1;
          next_size++;
        end
      end

      for (int r = 0; r < PREGS; r++) refs_q[r] <= (refs[r] < 0) ? -1 : refs[r];
      list_head_q <= next_head;
      list_size_q <= next_size;
      listed_q    <= listed;
    end
  end

  // ---------------------------------------------------------------------------
  // Register states
  // ---------------------------------------------------------------------------
  // Every register but p0 is in exactly one state at every clock edge: free
  // in the list, mapped with a count above zero, or awaiting release on a
  // registered push lane.
  logic states_ok;
  int   bad_preg;
  int   bad_places;

  always_comb begin
    states_ok  = !listed_q[0];
    bad_preg   = 0;
    bad_places = 0;
    for (int r = PREGS - 1; r > 0; r--) begin
      int places;
      places = int'(listed_q[r]) + int'(refs_q[r] > 0);
      for (int i = 0; i < WIDTH; i++) begin
        if (push_valid_q[i] && int'(push_preg_q[i]) == r) places++;
      end
      if (places != 1) begin
        states_ok  = 1'b0;
        bad_preg   = r;
        bad_places = places;
      end
    end
  end

  // mapped state, for the alias-table checker
  logic [PREGS-1:0] mapped;

  always_comb begin
    for (int r = 0; r < PREGS; r++) mapped[r] = refs_q[r] > 0;
  end

  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) states_ok)
  else $error("register p%0d is in %0d states", bad_preg, bad_places);

  // ---------------------------------------------------------------------------
  // Heads and free count
  // ---------------------------------------------------------------------------
  logic heads_ok;

  always_comb begin
    heads_ok = 1'b1;
    for (int i = 0; i < WIDTH; i++) begin
      if (i < list_size_q && int'(head[i]) != list_q[(list_head_q+i)%DEPTH]) heads_ok = 1'b0;
    end
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_q) == list_size_q);

  a_heads :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ok);

  a_pop_avail :
  assert property (@(posedge clk) disable iff (!rst_n) pops <= int'(avail))
  else $error("%0d pops with %0d registers available", pops, avail);

  // ---------------------------------------------------------------------------
  // Count updates
  // ---------------------------------------------------------------------------
  // The unit keeps the references beyond the first, zero for a free
  // register.
  logic counts_ok;
  int   bad_count;

  always_comb begin
    counts_ok = 1'b1;
    bad_count = 0;
    for (int r = PREGS - 1; r > 0; r--) begin
      int sum;
      int incs;
      int rels;
      incs = 0;
      rels = 0;
      for (int i = 0; i < WIDTH; i++) begin
        if (inc_valid[i] && int'(inc_preg[i]) == r) incs++;
        if (rel_valid[i] && int'(rel_preg[i]) == r) rels++;
      end
      sum = (set[r] ? 1 : refs_q[r]) + incs - rels;
      if (sum < 0 || sum > RC_MAX || (set[r] && rels != 0) ||
          (incs != 0 && !set[r] && refs_q[r] <= 0) ||
          int'(count_q[r]) != ((refs_q[r] > 0) ? refs_q[r] - 1 : 0)) begin
        counts_ok = 1'b0;
        bad_count = r;
      end
    end
  end

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok)
  else $error("count of p%0d leaves its range, changes while free or differs", bad_count);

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
