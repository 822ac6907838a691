// =============================================================================
// sf_freelist_file.sv : free list and reference counts of one file
// =============================================================================

module sf_freelist_file
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int PREGS = INT_PREGS
) (
    input logic clk,
    input logic rst_n,

    // RN2 allocations and eliminated moves of this file
    input  logic  [WIDTH-1:0]      alloc_valid,
    input  tid_t  [WIDTH-1:0]      alloc_tid,
    input  logic  [WIDTH-1:0]      inc_valid,
    input  preg_t [WIDTH-1:0]      inc_preg,
    input  preg_t [WIDTH-1:0]      rc_preg,
    output logic  [WIDTH-1:0][2:0] rc_count,

    // releases of this file
    input logic  [WIDTH-1:0] rel_valid,
    input preg_t [WIDTH-1:0] rel_preg,
    input logic  [WIDTH-1:0] occ_valid,
    input tid_t  [WIDTH-1:0] occ_tid,

    // heads and counts
    output preg_t [      WIDTH-1:0] head,
    output logic  [       SLOT_W:0] avail,
    output cnt_t  [NUM_THREADS-1:0] occ,
    output cnt_t                    free
);

  localparam int DEPTH = PREGS - 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int SUM_W = 5;
  localparam int RC_W = 3;
  localparam int INDEX_W = $clog2(PREGS);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [SLOT_W:0] lanes_t;
  typedef logic [RC_W-1:0] rc_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic ptr_t ptr_add(ptr_t ptr, lanes_t step);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(step);
    if (sum >= (PTR_W + 1)'(DEPTH)) begin
      sum = sum - (PTR_W + 1)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  preg_t [      DEPTH-1:0] fifo_q;
  ptr_t  [      WIDTH-1:0] head_ptr_q;
  ptr_t                    tail_q;
  cnt_t                    free_q;
  rc_t   [      PREGS-1:0] count_q;
  logic  [      WIDTH-1:0] push_valid_q;
  preg_t [      WIDTH-1:0] push_preg_q;
  cnt_t  [NUM_THREADS-1:0] occ_q;

  // ---------------------------------------------------------------------------
  // Heads
  // ---------------------------------------------------------------------------
  // Each head lane keeps its own pointer, so the read is a plain mux.
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      head[i] = fifo_q[head_ptr_q[i]];
    end
    avail = (free_q >= cnt_t'(WIDTH)) ? lanes_t'(WIDTH) : lanes_t'(free_q);
  end

  // ---------------------------------------------------------------------------
  // Pops and pushes
  // ---------------------------------------------------------------------------
  lanes_t             pops;
  lanes_t             pushes;
  logic   [WIDTH-1:0] popped;
  ptr_t   [WIDTH-1:0] push_ptr;

  always_comb begin
    pops   = '0;
    pushes = '0;
    for (int i = 0; i < WIDTH; i++) begin
      pops = pops + lanes_t'(alloc_valid[i]);
    end
    for (int i = 0; i < WIDTH; i++) begin
      popped[i]   = lanes_t'(i) < pops;
      push_ptr[i] = ptr_add(tail_q, pushes);
      pushes      = pushes + lanes_t'(push_valid_q[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  // Every change to one register in a cycle lands in one sum, so a set, its
  // increments and several releases never overwrite each other.
  logic [PREGS-1:0] count_zeroed;
  rc_t  [PREGS-1:0] count_d;

  always_comb begin
    count_zeroed = '0;
    count_d      = count_q;
    for (int r = 1; r < PREGS; r++) begin
      logic set;
      logic released;
      sum_t sum;
      set      = 1'b0;
      released = 1'b0;
      sum      = sum_t'(count_q[r]);
      for (int i = 0; i < WIDTH; i++) begin
        if (popped[i] && head[i] == preg_t'(r)) begin
          set = 1'b1;
        end
      end
      if (set) begin
        sum = sum_t'(1);
      end
      for (int i = 0; i < WIDTH; i++) begin
        if (inc_valid[i] && inc_preg[i] == preg_t'(r)) begin
          sum = sum + sum_t'(1);
        end
        if (rel_valid[i] && rel_preg[i] == preg_t'(r)) begin
          sum      = sum - sum_t'(1);
          released = 1'b1;
        end
      end
      count_zeroed[r] = released && sum == '0;
      count_d[r]      = sum[RC_W-1:0];
    end
    count_d[0] = '0;
  end

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      rc_count[i] = count_q[rc_preg[i][INDEX_W-1:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers reaching zero
  // ---------------------------------------------------------------------------
  // The lowest lane that releases a register carries its push.
  logic [WIDTH-1:0] push_valid_d;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      push_valid_d[i] = rel_valid[i] && rel_preg[i] != '0 && count_zeroed[rel_preg[i][INDEX_W-1:0]];
      for (int k = 0; k < i; k++) begin
        if (rel_valid[k] && rel_preg[k] == rel_preg[i]) begin
          push_valid_d[i] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  cnt_t [NUM_THREADS-1:0] occ_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      occ_d[t] = occ_q[t];
      for (int i = 0; i < WIDTH; i++) begin
        if (alloc_valid[i] && alloc_tid[i] == tid_t'(t)) begin
          occ_d[t] = occ_d[t] + cnt_t'(1);
        end
        if (occ_valid[i] && occ_tid[i] == tid_t'(t)) begin
          occ_d[t] = occ_d[t] - cnt_t'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The list comes out of reset full, holding p1 upwards in order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < DEPTH; s++) begin
        fifo_q[s] <= preg_t'(s + 1);
      end
    end else begin
      for (int s = 0; s < DEPTH; s++) begin
        for (int i = 0; i < WIDTH; i++) begin
          if (push_valid_q[i] && push_ptr[i] == ptr_t'(s)) begin
            fifo_q[s] <= push_preg_q[i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WIDTH; i++) begin
        head_ptr_q[i] <= ptr_t'(i);
      end
      tail_q       <= '0;
      free_q       <= cnt_t'(DEPTH);
      count_q      <= '0;
      push_valid_q <= '0;
      push_preg_q  <= '0;
      occ_q        <= '0;
    end else begin
      for (int i = 0; i < WIDTH; i++) begin
        head_ptr_q[i] <= ptr_add(head_ptr_q[i], pops);
      end
      tail_q       <= ptr_add(tail_q, pushes);
      free_q       <= free_q + cnt_t'(pushes) - cnt_t'(pops);
      count_q      <= count_d;
      push_valid_q <= push_valid_d;
      push_preg_q  <= rel_preg;
      occ_q        <= occ_d;
    end
  end

  assign occ  = occ_q;
  assign free = free_q;

endmodule
