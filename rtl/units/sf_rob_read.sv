// =============================================================================
// sf_rob_read.sv : one read port across reorder buffer rows
// =============================================================================

module sf_rob_read
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter  int DATA_W  = 1,
    parameter  int DEPTH   = ROB_SEGS * SEG_ENTRIES,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input  logic [  DEPTH-1:0][DATA_W-1:0] data,
    input  logic [INDEX_W-1:0]             index,
    output logic [ DATA_W-1:0]             value
);

  assign value = data[index];

endmodule
