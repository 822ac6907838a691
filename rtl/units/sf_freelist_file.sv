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
    input  logic  [WIDTH-1:0]      rc_valid,
    input  preg_t [WIDTH-1:0]      rc_preg,
    output logic  [WIDTH-1:0][2:0] rc_extra,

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
  localparam int BANKS = WIDTH;
  localparam int ROWS = (DEPTH + BANKS - 1) / BANKS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int BANK_W = $clog2(BANKS);
  localparam int RC_W = 3;
  localparam int COUNT_REGS = 32;
  localparam int COUNT_BANKS = (PREGS + COUNT_REGS - 1) / COUNT_REGS;
  localparam int PADDED = COUNT_BANKS * COUNT_REGS;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [SLOT_W:0] lanes_t;
  typedef logic [RC_W-1:0] rc_t;

  function automatic row_t row_inc(row_t row);
    return (row == row_t'(ROWS - 1)) ? '0 : row + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // The list is a ring of ROWS * BANKS slots, interleaved over one bank per
  // lane, so the WIDTH slots at the head or the tail always lie in distinct
  // banks. Each pointer is kept as a row and a bank, with the next row
  // beside it.
  row_t                    head_row_q;
  row_t                    head_next_q;
  bank_t                   head_bank_q;
  row_t                    tail_row_q;
  row_t                    tail_next_q;
  bank_t                   tail_bank_q;
  cnt_t                    free_q;
  rc_t   [      PREGS-1:0] count_q;
  logic  [      WIDTH-1:0] push_valid_q;
  preg_t [      WIDTH-1:0] push_preg_q;
  cnt_t  [NUM_THREADS-1:0] occ_q;

  // ---------------------------------------------------------------------------
  // Heads
  // ---------------------------------------------------------------------------
  // A bank below the head bank holds its head slot in the next row.
  row_t  [      BANKS-1:0] read_row;
  preg_t [      BANKS-1:0] read_preg;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      read_row[b] = (bank_t'(b) >= head_bank_q) ? head_row_q : head_next_q;
    end
    for (int i = 0; i < WIDTH; i++) begin
      head[i] = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (int'(head_bank_q) + i == b || int'(head_bank_q) + i == b + BANKS)
          head[i] = read_preg[b];
      end
    end
  end

  assign avail = (free_q >= cnt_t'(WIDTH)) ? lanes_t'(WIDTH) : lanes_t'(free_q);

  // ---------------------------------------------------------------------------
  // Pushes
  // ---------------------------------------------------------------------------
  // Push lanes are packed in lane order from the tail slot, one per bank.
  lanes_t             pushes;
  logic   [BANKS-1:0] write_valid;
  row_t   [BANKS-1:0] write_row;
  preg_t  [BANKS-1:0] write_preg;

  always_comb begin
    lanes_t rank;
    rank        = '0;
    write_valid = '0;
    write_preg  = '0;
    for (int i = 0; i < WIDTH; i++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (push_valid_q[i] &&
            (int'(tail_bank_q) + int'(rank) == b || int'(tail_bank_q) + int'(rank) == b + BANKS)) begin
          write_valid[b] = 1'b1;
          write_preg[b]  = push_preg_q[i];
        end
      end
      rank = rank + lanes_t'(push_valid_q[i]);
    end
    pushes = rank;
    for (int b = 0; b < BANKS; b++) begin
      write_row[b] = (bank_t'(b) >= tail_bank_q) ? tail_row_q : tail_next_q;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    sf_freelist_bank #(
        .BANK (b),
        .BANKS(BANKS),
        .ROWS (ROWS),
        .DEPTH(DEPTH)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .write_valid(write_valid[b]),
        .write_row  (write_row[b]),
        .write_preg (write_preg[b]),
        .read_row   (read_row[b]),
        .read_preg  (read_preg[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Pointer moves
  // ---------------------------------------------------------------------------
  lanes_t                pops;
  logic   [BANK_W+1-1:0] head_sum;
  logic   [BANK_W+1-1:0] tail_sum;
  logic                  head_wrap;
  logic                  tail_wrap;

  always_comb begin
    pops      = lanes_t'($countones(alloc_valid));
    head_sum  = (BANK_W + 1)'(head_bank_q) + (BANK_W + 1)'(pops);
    tail_sum  = (BANK_W + 1)'(tail_bank_q) + (BANK_W + 1)'(pushes);
    head_wrap = head_sum >= (BANK_W + 1)'(BANKS);
    tail_wrap = tail_sum >= (BANK_W + 1)'(BANKS);
  end

  // ---------------------------------------------------------------------------
  // Lane merge
  // ---------------------------------------------------------------------------
  // Lanes 0 to WIDTH-1 are increments and the rest are releases. Each lane
  // carries the net change of every lane that names its register in this
  // cycle, so all lanes on one register agree and the banks need no sum.
  localparam int LANES = 2 * WIDTH;

  typedef logic [PADDED-1:0] hits_t;

  logic  [LANES-1:0] lane_valid;
  preg_t [LANES-1:0] lane_preg;
  rc_t   [LANES-1:0] lane_delta;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      lane_valid[i]       = inc_valid[i] && inc_preg[i] != '0;
      lane_preg[i]        = inc_preg[i];
      lane_valid[WIDTH+i] = rel_valid[i] && rel_preg[i] != '0;
      lane_preg[WIDTH+i]  = rel_preg[i];
    end
    for (int l = 0; l < LANES; l++) begin
      logic [WIDTH-1:0] ups;
      logic [WIDTH-1:0] downs;
      for (int k = 0; k < WIDTH; k++) begin
        ups[k]   = lane_valid[k] && lane_preg[k] == lane_preg[l];
        downs[k] = lane_valid[WIDTH+k] && lane_preg[WIDTH+k] == lane_preg[l];
      end
      lane_delta[l] = rc_t'($countones(ups)) - rc_t'($countones(downs));
    end
  end

  // ---------------------------------------------------------------------------
  // Lane decode
  // ---------------------------------------------------------------------------
  // Each lane is decoded once for the whole file, so the count banks hold no
  // compares. p0 is never counted or pushed.
  hits_t [LANES-1:0] lane_hit;
  hits_t [WIDTH-1:0] rc_hit;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_hit
    always_comb begin
      lane_hit[l] = '0;
      for (int r = 1; r < PREGS; r++) begin
        lane_hit[l][r] = lane_valid[l] && lane_preg[l] == preg_t'(r);
      end
    end
  end

  for (genvar i = 0; i < WIDTH; i++) begin : g_rc_hit
    always_comb begin
      rc_hit[i] = '0;
      for (int r = 1; r < PREGS; r++) begin
        rc_hit[i][r] = rc_valid[i] && rc_preg[i] == preg_t'(r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  // The banks are alike, so synthesis maps one of them for both files.
  rc_t [     PADDED-1:0]            count_pad;
  rc_t [     PADDED-1:0]            count_sum;
  rc_t [COUNT_BANKS-1:0][WIDTH-1:0] bank_rel;
  rc_t [COUNT_BANKS-1:0][WIDTH-1:0] bank_rc;
  rc_t [      PREGS-1:0]            count_d;
  rc_t [      WIDTH-1:0]            rel_count;

  always_comb begin
    count_pad            = '0;
    count_pad[PREGS-1:0] = count_q;
  end

  for (genvar c = 0; c < COUNT_BANKS; c++) begin : g_count
    logic [LANES-1:0][COUNT_REGS-1:0] bank_hit;
    logic [WIDTH-1:0][COUNT_REGS-1:0] bank_read;

    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        bank_hit[l] = lane_hit[l][c*COUNT_REGS+:COUNT_REGS];
      end
      for (int i = 0; i < WIDTH; i++) begin
        bank_read[i] = rc_hit[i][c*COUNT_REGS+:COUNT_REGS];
      end
    end

    sf_freelist_count #(
        .REGS (COUNT_REGS),
        .RC_W (RC_W),
        .LANES(LANES)
    ) u_count (
        .lane_hit  (bank_hit),
        .lane_delta(lane_delta),
        .rc_hit    (bank_read),
        .count_q   (count_pad[c*COUNT_REGS+:COUNT_REGS]),
        .count_d   (count_sum[c*COUNT_REGS+:COUNT_REGS]),
        .rel_value (bank_rel[c]),
        .rc_value  (bank_rc[c])
    );
  end

  always_comb begin
    count_d    = count_sum[PREGS-1:0];
    count_d[0] = '0;
    rel_count  = '0;
    rc_extra   = '0;
    for (int c = 0; c < COUNT_BANKS; c++) begin
      for (int i = 0; i < WIDTH; i++) begin
        rel_count[i] = rel_count[i] | bank_rel[c][i];
        rc_extra[i]  = rc_extra[i] | bank_rc[c][i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers reaching zero
  // ---------------------------------------------------------------------------
  // A release frees its register when the count and the merged change sum
  // to all ones. The lowest lane that releases the register carries its
  // push.
  logic [WIDTH-1:0] push_valid_d;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      push_valid_d[i] = lane_valid[WIDTH+i] && (&(rel_count[i] + lane_delta[WIDTH+i]));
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
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_row_q   <= '0;
      head_next_q  <= row_t'(1);
      head_bank_q  <= '0;
      tail_row_q   <= row_t'(DEPTH / BANKS);
      tail_next_q  <= row_inc(row_t'(DEPTH / BANKS));
      tail_bank_q  <= bank_t'(DEPTH % BANKS);
      free_q       <= cnt_t'(DEPTH);
      count_q      <= '0;
      push_valid_q <= '0;
      push_preg_q  <= '0;
      occ_q        <= '0;
    end else begin
      if (head_wrap) begin
        head_row_q  <= head_next_q;
        head_next_q <= row_inc(head_next_q);
        head_bank_q <= bank_t'(head_sum - (BANK_W + 1)'(BANKS));
      end else begin
        head_bank_q <= bank_t'(head_sum);
      end
      if (tail_wrap) begin
        tail_row_q  <= tail_next_q;
        tail_next_q <= row_inc(tail_next_q);
        tail_bank_q <= bank_t'(tail_sum - (BANK_W + 1)'(BANKS));
      end else begin
        tail_bank_q <= bank_t'(tail_sum);
      end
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
