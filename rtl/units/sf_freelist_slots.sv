// =============================================================================
// sf_freelist_slots.sv : push lane select for a bank of list slots
// =============================================================================

module sf_freelist_slots
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int SLOTS = 32
) (
    input  logic  [SLOTS-1:0][WIDTH-1:0] hit,
    input  preg_t [WIDTH-1:0]            push_preg,
    output logic  [SLOTS-1:0]            write,
    output preg_t [SLOTS-1:0]            data
);

  // Push pointers of one cycle are distinct, so at most one lane hits a slot.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      write[s] = hit[s] != '0;
      data[s]  = '0;
      for (int i = 0; i < WIDTH; i++) begin
        data[s] = data[s] | ({PREG_W{hit[s][i]}} & push_preg[i]);
      end
    end
  end

endmodule
