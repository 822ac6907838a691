// =============================================================================
// sf_iq_issue.sv : issue packet select of one port
// =============================================================================

module sf_iq_issue
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRIES = 32
) (
    input logic [ENTRIES-1:0] grant,
    input logic [ENTRIES-1:0] pick_ok,
    input pkt_t [ENTRIES-1:0] entry_pkt,

    output logic    pick_valid,
    output pkt_t    pick_pkt,
    output iq_idx_t pick_idx
);

  // one-hot selects are built as AND-OR, the grants are one-hot
  always_comb begin
    pick_valid = |(grant & pick_ok);
    pick_pkt   = '0;
    pick_idx   = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      pick_pkt |= entry_pkt[e] & {$bits(pkt_t) {grant[e]}};
      pick_idx |= iq_idx_t'(e) & {IQ_IDX_W{grant[e]}};
    end
  end

endmodule
