// =============================================================================
// sf_freelist_read.sv : one read port of a free-list array
// =============================================================================

module sf_freelist_read #(
    parameter int ENTRIES = 32,
    parameter int DATA_W  = 8,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input  logic [ENTRIES-1:0][DATA_W-1:0] data,
    input  logic [INDEX_W-1:0]             index,
    output logic [ DATA_W-1:0]             value
);

  assign value = data[index];

endmodule
