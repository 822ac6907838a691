// =============================================================================
// sf_iq_free.sv : first free entries of one issue queue
// =============================================================================

module sf_iq_free
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRIES = 32,
    parameter int LANES   = 4
) (
    input  logic    [ENTRIES-1:0]              free,
    output logic    [  LANES-1:0][ENTRIES-1:0] onehot,
    output iq_idx_t [  LANES-1:0]              idx,
    output logic    [  LANES-1:0]              found
);

  localparam int STAGES = $clog2(ENTRIES);
  localparam int COUNT_W = $clog2(LANES + 2);

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t add_sat(count_t a, count_t b);
    logic [COUNT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > (COUNT_W + 1)'(LANES + 1)) ? count_t'(LANES + 1) : sum[COUNT_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Inclusive prefix count of free entries, saturated past the last lane
  // ---------------------------------------------------------------------------
  typedef count_t [ENTRIES-1:0] count_vec_t;

  function automatic count_vec_t prefix_count(logic [ENTRIES-1:0] bits);
    count_vec_t level;
    count_vec_t next;
    for (int e = 0; e < ENTRIES; e++) level[e] = count_t'(bits[e]);
    for (int s = 0; s < STAGES; s++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (e >= (1 << s)) next[e] = add_sat(level[e], level[e-(1<<s)]);
        else next[e] = level[e];
      end
      level = next;
    end
    return level;
  endfunction

  count_vec_t prefix;

  assign prefix = prefix_count(free);

  // ---------------------------------------------------------------------------
  // Lane k takes the free entry whose inclusive count is k + 1
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      idx[k] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        onehot[k][e] = free[e] && (prefix[e] == count_t'(k + 1));
        if (onehot[k][e]) idx[k] |= iq_idx_t'(e);
      end
      found[k] = |onehot[k];
    end
  end

endmodule
