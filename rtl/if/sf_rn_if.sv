// =============================================================================
// sf_rn_if.sv : renamed group from RN2 into DS
// =============================================================================

interface sf_rn_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  logic  [WIDTH-1:0] valid;
  tid_t  [WIDTH-1:0] tid;
  seq_t  [WIDTH-1:0] seq;
  uop_t  [WIDTH-1:0] uop;
  psrc_t [WIDTH-1:0] src1;
  psrc_t [WIDTH-1:0] src2;
  psrc_t [WIDTH-1:0] src3;
  // destination mapping written by the op, and the mapping it replaced
  psrc_t [WIDTH-1:0] dst;
  preg_t [WIDTH-1:0] old;
  // dst is a new register from the free list
  logic  [WIDTH-1:0] alloc;
  logic  [WIDTH-1:0] elim;
  logic  [WIDTH-1:0] zero;

  modport rat  (output valid, tid, seq, uop, src1, src2, src3, dst, old, alloc, elim, zero);
  modport ds  (input  valid, tid, seq, uop, src1, src2, src3, dst, old, alloc, elim, zero);

endinterface
