// =============================================================================
// sf_partition.sv : per-thread allowance of one shared resource
// =============================================================================

module sf_partition
  import sf_build_pkg::*, sf_pkg::*;
#(
    // largest take of the resource by one group
    parameter int GUARD = 6
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  cnt_t [NUM_THREADS-1:0] occ_base,
    input  logic [NUM_THREADS-1:0][$clog2(3*WIDTH+1)-1:0] pend,
    input  cnt_t                   free,
    input  cnt_t [NUM_THREADS-1:0] limit,
    input  cnt_t [NUM_THREADS-1:0] reserve,
    input  logic [NUM_THREADS-1:0] counting,
    input  logic [NUM_THREADS-1:0] active,
    output cnt_t [NUM_THREADS-1:0] head,
    output cnt_t [NUM_THREADS-1:0] reach
);

  localparam int SUM_W = CNT_W + $clog2(NUM_THREADS) + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  // ===========================================================================
  // Headroom and unmet reserves, registered
  // ===========================================================================
  // The allowance takes two cycles. The first forms each thread's headroom
  // under its limit and its unmet reserve next to the occupancy sums. The
  // unit count comes off the limit first, and the small count of takes in
  // the rename pipeline last, because it arrives last.
  cnt_t [NUM_THREADS-1:0] head_d;
  cnt_t [NUM_THREADS-1:0] unmet_d;
  cnt_t [NUM_THREADS-1:0] unmet;
  cnt_t                   free_q;
  logic [NUM_THREADS-1:0] counting_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      sum_t limit_left;
      sum_t reserve_left;
      limit_left   = sum_t'(limit[t]) - sum_t'(occ_base[t]);
      reserve_left = sum_t'(reserve[t]) - sum_t'(occ_base[t]);
      head_d[t]    = (active[t] && limit_left > sum_t'(pend[t])) ?
          cnt_t'(limit_left - sum_t'(pend[t])) : '0;
      unmet_d[t]   = (counting[t] && reserve_left > sum_t'(pend[t])) ?
          cnt_t'(reserve_left - sum_t'(pend[t])) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head       <= '0;
      unmet      <= '0;
      free_q     <= '0;
      counting_q <= '0;
    end else begin
      head       <= head_d;
      unmet      <= unmet_d;
      free_q     <= free;
      counting_q <= counting;
    end
  end

  // ===========================================================================
  // Sums over the threads
  // ===========================================================================
  // The free units less the other threads' unmet reserves are summed per
  // thread, so that the reach of a thread is one subtraction from them.
  sum_t                   unmet_all;
  sum_t                   need_all;
  sum_t [NUM_THREADS-1:0] others;

  always_comb begin
    unmet_all = '0;
    need_all  = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      unmet_all = unmet_all + sum_t'(unmet[t]);
      need_all  = need_all + ((head[t] > unmet[t]) ? sum_t'(head[t]) : sum_t'(unmet[t]));
      others[t] = '0;
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (u != t) others[t] = others[t] + sum_t'(unmet[u]);
      end
    end
  end

  // ===========================================================================
  // Shared part
  // ===========================================================================
  // When the free part beyond the reserves covers every active thread's
  // headroom past its reserve, no set of takes can reach a reserve, so the
  // whole part is offered. Otherwise it is offered less the largest take of
  // the group being picked. Thread select takes the lagging takes of every
  // thread off the reach and a thread's own off its headroom, so the groups
  // picked since the counts need no guard band here.
  logic covered;
  logic whole;
  logic guarded;

  assign covered = sum_t'(free_q) >= unmet_all;
  assign whole   = sum_t'(free_q) >= need_all;
  assign guarded = sum_t'(free_q) > unmet_all + sum_t'(GUARD);

  // ===========================================================================
  // Reserves that free entries cover
  // ===========================================================================
  // A thread whose reserve appears or grows while other threads hold more
  // than their reserves charges the others at once, but renames from it only
  // once the free entries cover every unmet reserve. Threads covered before
  // keep their reserves meanwhile.
  logic [NUM_THREADS-1:0] ok_q;
  cnt_t [NUM_THREADS-1:0] reserve_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ok_q      <= '0;
      reserve_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        ok_q[t] <= counting_q[t] && (reserve[t] <= reserve_q[t]) && (ok_q[t] || covered);
      end
      reserve_q <= reserve;
    end
  end

  // ===========================================================================
  // Reach into the shared part
  // ===========================================================================
  // The allowance is the smaller of the headroom and the reach, and thread
  // select takes the minimum itself.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!covered) reach[t] = ok_q[t] ? unmet[t] : '0;
      else if (whole) reach[t] = cnt_t'(sum_t'(free_q) - others[t]);
      else if (guarded) reach[t] = cnt_t'(sum_t'(free_q) - others[t] - sum_t'(GUARD));
      else reach[t] = unmet[t];
    end
  end

endmodule
