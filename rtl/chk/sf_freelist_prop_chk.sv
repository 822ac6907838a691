// =============================================================================
// sf_freelist_prop_chk.sv : free list port properties against a shadow
// =============================================================================

module sf_freelist_prop_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    // Properties asserted: heads, counts, free totals, occupancy
    parameter logic [3:0] CHECKS       = 4'b1111,
    // Heads taken as proven by their own task
    parameter bit         ASSUME_HEADS = 1'b0
) (
    input logic                        clk,
    input logic                        rst_n,
    input preg_t [      WIDTH-1:0]     int_head,
    input preg_t [      WIDTH-1:0]     fp_head,
    input logic  [       SLOT_W:0]     int_avail,
    input logic  [       SLOT_W:0]     fp_avail,
    input logic  [      WIDTH-1:0]     alloc_valid,
    input logic  [      WIDTH-1:0]     alloc_fp,
    input tid_t  [      WIDTH-1:0]     alloc_tid,
    input logic  [      WIDTH-1:0]     inc_valid,
    input ptag_t [      WIDTH-1:0]     inc_tag,
    input ptag_t [      WIDTH-1:0]     rc_tag,
    input logic  [      WIDTH-1:0][2:0] rc_extra,
    input logic  [      WIDTH-1:0]     rel_valid,
    input ptag_t [      WIDTH-1:0]     rel_tag,
    input logic  [      WIDTH-1:0]     occ_valid,
    input tid_t  [      WIDTH-1:0]     occ_tid,
    input logic  [      WIDTH-1:0]     occ_fp,
    input cnt_t  [NUM_THREADS-1:0]     int_occ,
    input cnt_t  [NUM_THREADS-1:0]     fp_occ,
    input cnt_t                        int_free,
    input cnt_t                        fp_free
);

  localparam int FILES    = 2;
  localparam int FILE_INT = 0;
  localparam int FILE_FP  = 1;
  localparam int RC_MAX   = 7;
  localparam int PREGS_UP = (INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS;

  typedef logic [2:0] rc_t;

  function automatic int file_pregs(int f);
    return (f == FILE_INT) ? INT_PREGS : FP_PREGS;
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  // The shadow holds the references of each register. A register is free
  // when it held none at the start of this cycle and of the one before,
  // because a register whose last reference is released is pushed one cycle
  // later. Every other register is mapped (one reference or more) or waiting
  // for its push, so each register is in exactly one state by construction.
  // The free total is kept as a count of pushes less pops, which equals the
  // free set and keeps the proofs off a population count.
  rc_t  [FILES-1:0][PREGS_UP-1:0]    count_q;
  logic [FILES-1:0][PREGS_UP-1:0]    zero_prev_q;
  cnt_t [FILES-1:0][NUM_THREADS-1:0] occ_q;
  cnt_t [FILES-1:0]                  free_q;

  logic [FILES-1:0][PREGS_UP-1:0]    is_free;
  cnt_t [FILES-1:0]                  pushes;

  always_comb begin
    for (int f = 0; f < FILES; f++) begin
      pushes[f] = '0;
      for (int r = 0; r < PREGS_UP; r++) begin
        is_free[f][r] = (r != 0) && (r < file_pregs(f)) && (count_q[f][r] == '0) &&
            zero_prev_q[f][r];
        if ((r != 0) && (r < file_pregs(f)) && (count_q[f][r] == '0) && !zero_prev_q[f][r])
          pushes[f] = pushes[f] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pops, references and releases of this cycle
  // ---------------------------------------------------------------------------
  preg_t [FILES-1:0][WIDTH-1:0]       head;
  int                                 avail       [FILES];
  logic  [FILES-1:0][PREGS_UP-1:0]    popped;
  cnt_t  [FILES-1:0]                  pops;
  rc_t   [FILES-1:0][PREGS_UP-1:0]    count_d;
  cnt_t  [FILES-1:0][NUM_THREADS-1:0] occ_d;
  logic                               pops_ok;
  logic                               refs_ok;
  logic                               occ_ok;

  assign head[FILE_INT] = int_head;
  assign head[FILE_FP]  = fp_head;

  always_comb begin
    avail[FILE_INT] = int'(int_avail);
    avail[FILE_FP]  = int'(fp_avail);
    popped  = '0;
    pops_ok = 1'b1;
    for (int f = 0; f < FILES; f++) begin
      pops[f] = '0;
      for (int i = 0; i < WIDTH; i++) begin
        if (alloc_valid[i] && (alloc_fp[i] == (f == FILE_FP))) begin
          if (int'(pops[f]) >= avail[f]) pops_ok = 1'b0;
          else popped[f][head[f][pops[f]]] = 1'b1;
          pops[f] = pops[f] + 1'b1;
        end
      end
    end
  end

  // Register 0 takes any reference or release and never changes
  always_comb begin
    refs_ok = 1'b1;
    for (int f = 0; f < FILES; f++) begin
      for (int r = 0; r < PREGS_UP; r++) begin
        int incs;
        int rels;
        int sum;
        incs = 0;
        rels = 0;
        for (int i = 0; i < WIDTH; i++) begin
          if (inc_valid[i] && (inc_tag[i].fp == (f == FILE_FP)) && int'(inc_tag[i].preg) == r)
            incs = incs + 1;
          if (rel_valid[i] && (rel_tag[i].fp == (f == FILE_FP)) && int'(rel_tag[i].preg) == r)
            rels = rels + 1;
        end
        sum = (popped[f][r] ? 1 : int'(count_q[f][r])) + incs - rels;
        count_d[f][r] = rc_t'(sum);
        if (r == 0 || r >= file_pregs(f)) begin
          count_d[f][r] = '0;
        end else if (sum < 0 || sum > RC_MAX || (popped[f][r] && rels != 0) ||
                     (incs != 0 && !popped[f][r] && count_q[f][r] == '0)) begin
          refs_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    occ_ok = 1'b1;
    for (int f = 0; f < FILES; f++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        int level;
        level = int'(occ_q[f][t]);
        for (int i = 0; i < WIDTH; i++) begin
          if (alloc_valid[i] && (alloc_fp[i] == (f == FILE_FP)) && alloc_tid[i] == tid_t'(t))
            level = level + 1;
          if (occ_valid[i] && (occ_fp[i] == (f == FILE_FP)) && occ_tid[i] == tid_t'(t))
            level = level - 1;
        end
        if (level < 0 || level >= 2 ** CNT_W) occ_ok = 1'b0;
        occ_d[f][t] = cnt_t'(level);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q     <= '0;
      zero_prev_q <= '1;
      occ_q       <= '0;
      free_q[FILE_INT] <= cnt_t'(INT_PREGS - 1);
      free_q[FILE_FP]  <= cnt_t'(FP_PREGS - 1);
    end else begin
      for (int f = 0; f < FILES; f++) begin
        for (int r = 0; r < PREGS_UP; r++) begin
          zero_prev_q[f][r] <= (count_q[f][r] == '0);
        end
      end
      count_q <= count_d;
      occ_q   <= occ_d;
      for (int f = 0; f < FILES; f++) free_q[f] <= free_q[f] + pushes[f] - pops[f];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties of the free list
  // ---------------------------------------------------------------------------
  logic heads_ok;
  logic counts_ok;
  logic free_ok;
  logic occ_match;

  // Every head offered is free, never register 0, and named once
  always_comb begin
    heads_ok = 1'b1;
    for (int f = 0; f < FILES; f++) begin
      if (avail[f] > WIDTH) heads_ok = 1'b0;
      for (int i = 0; i < WIDTH; i++) begin
        if (i < avail[f]) begin
          if (!is_free[f][head[f][i]]) heads_ok = 1'b0;
          for (int k = 0; k < i; k++) begin
            if (head[f][k] == head[f][i]) heads_ok = 1'b0;
          end
        end
      end
    end
  end

  // Reads give the references beyond the first, and zero for a free register.
  // A lane whose tag names no register of its file reads nothing, because an
  // empty rename slot can hold any tag from before its first op.
  always_comb begin
    counts_ok = 1'b1;
    for (int i = 0; i < WIDTH; i++) begin
      int  f;
      rc_t refs;
      f    = rc_tag[i].fp ? FILE_FP : FILE_INT;
      refs = '0;
      if (int'(rc_tag[i].preg) < file_pregs(f)) begin
        refs = count_q[f][rc_tag[i].preg];
        if (rc_extra[i] != ((refs == '0) ? rc_t'(0) : refs - 1'b1)) counts_ok = 1'b0;
      end
    end
  end

  assign free_ok = (int_free == free_q[FILE_INT]) && (fp_free == free_q[FILE_FP]);
  assign occ_match = (int_occ == occ_q[FILE_INT]) && (fp_occ == occ_q[FILE_FP]);

  // ---------------------------------------------------------------------------
  // Contract of rename and retire
  // ---------------------------------------------------------------------------
  // Rename pops only the heads offered, counts stay within seven references,
  // a reference or release names a mapped register, and the occupancy of a
  // thread never goes below zero.
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (pops_ok);
      assume (refs_ok);
      assume (occ_ok);
      if (ASSUME_HEADS) assume (heads_ok);
      if (CHECKS[0]) assert (heads_ok);
      if (CHECKS[1]) assert (counts_ok);
      if (CHECKS[2]) assert (free_ok);
      if (CHECKS[3]) assert (occ_match);
    end
  end
`else
  a_rename_pops :
  assert property (@(posedge clk) disable iff (!rst_n) pops_ok)
  else $error("rename pops more heads than the free list offers");

  a_rename_refs :
  assert property (@(posedge clk) disable iff (!rst_n) refs_ok)
  else $error("a reference or release names a register that is not mapped");

  a_release_occ :
  assert property (@(posedge clk) disable iff (!rst_n) occ_ok)
  else $error("a release takes the occupancy of a thread below zero");

  a_heads_free :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ok)
  else $error("a head offered is not free or is offered twice");

  a_ref_counts :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok)
  else $error("a reference count read differs from the references of earlier cycles");

  a_free_counts :
  assert property (@(posedge clk) disable iff (!rst_n) free_ok)
  else $error("free count %0d, %0d against %0d, %0d free registers", int_free, fp_free,
               free_q[FILE_INT], free_q[FILE_FP]);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occ_match)
  else $error("occupancy differs from the allocations less the releases");
`endif

endmodule
