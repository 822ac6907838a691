// =============================================================================
// sf_iq_pick_prop_chk.sv : oldest and spare pick of one issue port
// =============================================================================

module sf_iq_pick_prop_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRIES = 32
) (
    input logic                              rst_n,
    input logic [ENTRIES-1:0]                req,
    input logic [ENTRIES-1:0]                spare_req,
    input logic [ENTRIES-1:0]                sibling_req,
    input logic [ENTRIES-1:0][ENTRIES-1:0]   elder,
    input logic [ENTRIES-1:0]                grant
);

  // ---------------------------------------------------------------------------
  // Picks by the matrix
  // ---------------------------------------------------------------------------
  // The oldest entry of a set has no elder in it. The spare pick is the
  // youngest sibling op that has an older request of the sibling.
  logic [ENTRIES-1:0] oldest;
  logic [ENTRIES-1:0] sibling_oldest;
  logic [ENTRIES-1:0] spare_ok;
  logic [ENTRIES-1:0] youngest_spare;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      oldest[i]         = req[i] && ((elder[i] & req) == '0);
      sibling_oldest[i] = sibling_req[i] && ((elder[i] & sibling_req) == '0);
      spare_ok[i]       = spare_req[i] && ((elder[i] & sibling_req) != '0);
    end
    for (int i = 0; i < ENTRIES; i++) begin
      youngest_spare[i] = spare_ok[i];
      for (int j = 0; j < ENTRIES; j++) begin
        if (j != i && spare_ok[j] && elder[j][i]) youngest_spare[i] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Contract of the queue
  // ---------------------------------------------------------------------------
  // The matrix is a strict order over the requests, and an entry requests on
  // one port of the pair only.
  logic inputs_ok;

  always_comb begin
    inputs_ok = (req & sibling_req) == '0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (i != j && (req[i] || sibling_req[i] || spare_req[i]) &&
            (req[j] || sibling_req[j] || spare_req[j]) && (elder[i][j] == elder[j][i]))
          inputs_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  logic own_ok;
  logic spare_pick_ok;
  logic apart_ok;

  assign own_ok        = (req == '0) || (grant == oldest);
  assign spare_pick_ok = (req != '0) || (grant == youngest_spare);
  assign apart_ok      = (grant & sibling_oldest) == '0;

  // The picker has no clock, so its properties are immediate, and deferred in
  // simulation to see settled inputs. They are judged out of reset only,
  // because the valid flops that form the requests hold power-up values
  // until the first clock edge of the reset.
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (inputs_ok);
      assert (own_ok);
      assert (spare_pick_ok);
      assert (apart_ok);
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      a_pick_inputs :
      assert final (inputs_ok)
      else $error("requests of both ports name one entry, or the matrix is no order");

      a_pick_oldest :
      assert final (own_ok)
      else $error("grant %h is not the oldest request of %h", grant, req);

      a_pick_spare :
      assert final (spare_pick_ok)
      else $error("spare grant %h is not the youngest op behind an older sibling request", grant);

      a_pick_apart :
      assert final (apart_ok)
      else $error("grant %h names the oldest request of the sibling", grant);
    end
  end
`endif

endmodule
