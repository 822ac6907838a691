// =============================================================================
// sf_freelist_bank.sv : one bank of free-list slots, one write one read
// =============================================================================

module sf_freelist_bank
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int BANK  = 0,
    parameter int BANKS = 6,
    parameter int ROWS  = 48,
    parameter int DEPTH = 287,
    parameter int ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    input logic              write_valid,
    input logic  [ROW_W-1:0] write_row,
    input preg_t             write_preg,

    input  logic  [ROW_W-1:0] read_row,
    output preg_t             read_preg
);

  preg_t [ROWS-1:0] slot_q;

  // Slot s of the list is row s / BANKS of bank s % BANKS. The list comes
  // out of reset full, holding p1 upwards in order, and the slots past the
  // depth start empty.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        slot_q[r] <= (r * BANKS + BANK < DEPTH) ? preg_t'(r * BANKS + BANK + 1) : '0;
      end
    end else if (write_valid) begin
      slot_q[write_row] <= write_preg;
    end
  end

  sf_freelist_read #(
      .ENTRIES(ROWS),
      .DATA_W (PREG_W),
      .INDEX_W(ROW_W)
  ) u_read (
      .data (slot_q),
      .index(read_row),
      .value(read_preg)
  );

endmodule
