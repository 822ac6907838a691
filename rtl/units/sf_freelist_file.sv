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
  localparam int RC_W = 3;
  localparam int INDEX_W = $clog2(PREGS);
  localparam int BANK = 32;
  localparam int BANKS = (PREGS + BANK - 1) / BANK;
  localparam int PADDED = BANKS * BANK;
  localparam int SLOT_BANKS = (DEPTH + BANK - 1) / BANK;
  localparam int SLOT_PADDED = SLOT_BANKS * BANK;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [SLOT_W:0] lanes_t;
  typedef logic [RC_W-1:0] rc_t;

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
  for (genvar i = 0; i < WIDTH; i++) begin : g_head
    sf_freelist_read #(
        .ENTRIES(DEPTH),
        .DATA_W (PREG_W),
        .INDEX_W(PTR_W)
    ) u_head (
        .data (fifo_q),
        .index(head_ptr_q[i]),
        .value(head[i])
    );
  end

  assign avail = (free_q >= cnt_t'(WIDTH)) ? lanes_t'(WIDTH) : lanes_t'(free_q);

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
  // increments and several releases never overwrite each other. The lane
  // compares and sums are formed in banks of registers, which keeps each
  // bank a separate module in synthesis.
  logic [ PREGS-1:0] count_zeroed;
  rc_t  [ PREGS-1:0] count_d;
  rc_t  [PADDED-1:0] count_pad;
  rc_t  [PADDED-1:0] count_sum;
  logic [PADDED-1:0] zeroed_pad;

  always_comb begin
    count_pad            = '0;
    count_pad[PREGS-1:0] = count_q;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_count
    sf_freelist_count #(
        .BASE(b * BANK),
        .REGS(BANK),
        .RC_W(RC_W)
    ) u_count (
        .set_valid(popped),
        .set_preg (head),
        .inc_valid(inc_valid),
        .inc_preg (inc_preg),
        .rel_valid(rel_valid),
        .rel_preg (rel_preg),
        .count_q  (count_pad[b*BANK+:BANK]),
        .count_d  (count_sum[b*BANK+:BANK]),
        .zeroed   (zeroed_pad[b*BANK+:BANK])
    );
  end

  // p0 is never counted
  always_comb begin
    count_d         = count_sum[PREGS-1:0];
    count_zeroed    = zeroed_pad[PREGS-1:0];
    count_d[0]      = '0;
    count_zeroed[0] = 1'b0;
  end

  for (genvar i = 0; i < WIDTH; i++) begin : g_rc
    sf_freelist_read #(
        .ENTRIES(PREGS),
        .DATA_W (RC_W),
        .INDEX_W(INDEX_W)
    ) u_rc (
        .data (count_q),
        .index(rc_preg[i][INDEX_W-1:0]),
        .value(rc_count[i])
    );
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

  // Lanes are counted first, so the count takes one add and one subtract
  // rather than a chain of twelve steps behind the late allocation lanes.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [WIDTH-1:0] up;
      logic [WIDTH-1:0] down;
      for (int i = 0; i < WIDTH; i++) begin
        up[i]   = alloc_valid[i] && alloc_tid[i] == tid_t'(t);
        down[i] = occ_valid[i] && occ_tid[i] == tid_t'(t);
      end
      occ_d[t] = occ_q[t] - cnt_t'($countones(down)) + cnt_t'($countones(up));
    end
  end

  // ---------------------------------------------------------------------------
  // Slot writes
  // ---------------------------------------------------------------------------
  logic  [SLOT_PADDED-1:0] slot_write;
  preg_t [SLOT_PADDED-1:0] slot_data;

  for (genvar b = 0; b < SLOT_BANKS; b++) begin : g_slots
    sf_freelist_slots #(
        .BASE (b * BANK),
        .SLOTS(BANK),
        .PTR_W(PTR_W)
    ) u_slots (
        .push_valid(push_valid_q),
        .push_ptr  (push_ptr),
        .push_preg (push_preg_q),
        .write     (slot_write[b*BANK+:BANK]),
        .data      (slot_data[b*BANK+:BANK])
    );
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
        if (slot_write[s]) fifo_q[s] <= slot_data[s];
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
