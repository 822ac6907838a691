// =============================================================================
// sf_iq_pick.sv : oldest-request picker of one issue port
// =============================================================================

module sf_iq_pick
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRIES = 32
) (
    input  logic [ENTRIES-1:0]              req,
    input  logic [ENTRIES-1:0]              spare_req,
    input  logic [ENTRIES-1:0]              sibling_req,
    input  logic [ENTRIES-1:0][ENTRIES-1:0] elder,
    output logic [ENTRIES-1:0]              grant
);

  // ---------------------------------------------------------------------------
  // Own requests, oldest first
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] own_grant;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      own_grant[i] = req[i] && !(|(req & elder[i]));
    end
  end

  // ---------------------------------------------------------------------------
  // Spare pick from the sibling's ops
  // ---------------------------------------------------------------------------
  // With no request of its own, the port takes the youngest sibling op it can
  // run, and only one behind an older request of the sibling. The sibling
  // grants its oldest request, so the two grants never meet.
  logic [ENTRIES-1:0] spare_grant;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic younger;
      younger = 1'b0;
      for (int j = 0; j < ENTRIES; j++) younger |= spare_req[j] && elder[j][i];
      spare_grant[i] = spare_req[i] && !younger && (|(sibling_req & elder[i]));
    end
  end

  assign grant = (|req) ? own_grant : spare_grant;

endmodule
