// =============================================================================
// sf_iq_pick.sv : oldest-request picker of one issue port
// =============================================================================

module sf_iq_pick
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRIES = 32
) (
    input  logic [ENTRIES-1:0]              req,
    input  logic [ENTRIES-1:0][ENTRIES-1:0] elder,
    output logic [ENTRIES-1:0]              grant
);

  // An entry wins when no older entry requests the same port
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      grant[i] = req[i] && !(|(req & elder[i]));
    end
  end

endmodule
