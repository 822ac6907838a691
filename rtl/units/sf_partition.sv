// =============================================================================
// sf_partition.sv : per-thread allowance of one shared resource
// =============================================================================

module sf_partition
  import sf_build_pkg::*, sf_pkg::*;
#(
    // largest take of the resource by the groups that the counts miss
    parameter int GUARD = 12
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  cnt_t [NUM_THREADS-1:0] occ,
    input  cnt_t                   free,
    input  cnt_t [NUM_THREADS-1:0] limit,
    input  cnt_t [NUM_THREADS-1:0] reserve,
    input  logic [NUM_THREADS-1:0] counting,
    input  logic [NUM_THREADS-1:0] active,
    output cnt_t [NUM_THREADS-1:0] allow
);

  localparam int SUM_W = CNT_W + $clog2(NUM_THREADS) + 2;
  localparam int CNT_MAX = (1 << CNT_W) - 1;

  typedef logic signed [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Headroom and unmet reserves
  // ---------------------------------------------------------------------------
  cnt_t [NUM_THREADS-1:0] head;
  cnt_t [NUM_THREADS-1:0] unmet;
  sum_t                   unmet_all;
  sum_t                   spare_all;
  sum_t                   shared;
  sum_t                   share;
  logic                   covered;

  always_comb begin
    unmet_all = '0;
    spare_all = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      head[t]   = (active[t] && limit[t] > occ[t]) ? limit[t] - occ[t] : '0;
      unmet[t]  = (counting[t] && reserve[t] > occ[t]) ? reserve[t] - occ[t] : '0;
      unmet_all = unmet_all + sum_t'(unmet[t]);
      if (head[t] > unmet[t]) spare_all = spare_all + sum_t'(head[t]) - sum_t'(unmet[t]);
    end
    shared = sum_t'(free) - unmet_all;
  end

  // ---------------------------------------------------------------------------
  // Shared part
  // ---------------------------------------------------------------------------
  // The counts miss the groups picked since they were taken and the group
  // being picked. When the free part beyond the reserves covers every
  // active thread's headroom past its reserve, no set of takes can reach a
  // reserve, so the whole part is offered. Otherwise it is offered less the
  // largest take of those groups. Each thread's own lagging takes are
  // subtracted exactly by thread select, so no guard band touches a reserve.
  always_comb begin
    if (shared >= spare_all) share = shared;
    else if (shared > sum_t'(GUARD)) share = shared - sum_t'(GUARD);
    else share = '0;
  end

  assign covered = !shared[SUM_W-1];

  // ---------------------------------------------------------------------------
  // Reserves that free entries cover
  // ---------------------------------------------------------------------------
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
        ok_q[t] <= counting[t] && (reserve[t] <= reserve_q[t]) && (ok_q[t] || covered);
      end
      reserve_q <= reserve;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      sum_t reach;
      reach = ((covered || ok_q[t]) ? sum_t'(unmet[t]) : '0) + share;
      if (reach > sum_t'(head[t])) reach = sum_t'(head[t]);
      allow[t] = (reach > sum_t'(CNT_MAX)) ? cnt_t'(CNT_MAX) : cnt_t'(reach);
    end
  end

endmodule
