// =============================================================================
// sf_rob_read.sv : one read port across all reorder buffer entries
// =============================================================================

module sf_rob_read
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter  int DATA_W  = 1,
    localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES
) (
    input  logic    [ENTRIES-1:0][DATA_W-1:0] data,
    input  rob_id_t                           index,
    output logic    [ DATA_W-1:0]             value
);

  assign value = data[index];

endmodule
