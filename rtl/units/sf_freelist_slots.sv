// =============================================================================
// sf_freelist_slots.sv : push lane select for a bank of list slots
// =============================================================================

module sf_freelist_slots
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int BASE  = 0,
    parameter int SLOTS = 32,
    parameter int PTR_W = 8
) (
    input  logic  [WIDTH-1:0]            push_valid,
    input  logic  [WIDTH-1:0][PTR_W-1:0] push_ptr,
    input  preg_t [WIDTH-1:0]            push_preg,
    output logic  [SLOTS-1:0]            write,
    output preg_t [SLOTS-1:0]            data
);

  // Push pointers of one cycle are distinct, so at most one lane hits a slot.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      write[s] = 1'b0;
      data[s]  = '0;
      for (int i = 0; i < WIDTH; i++) begin
        logic hit;
        hit      = push_valid[i] && push_ptr[i] == PTR_W'(BASE + s);
        write[s] = write[s] | hit;
        data[s]  = data[s] | ({PREG_W{hit}} & push_preg[i]);
      end
    end
  end

endmodule
