// =============================================================================
// sf_rename_if.sv : rename stage to free lists
// =============================================================================

interface sf_rename_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  // free list heads, valid for the group in RN2
  preg_t [WIDTH-1:0]       int_head;
  preg_t [WIDTH-1:0]       fp_head;
  logic  [SLOT_W:0]        int_avail;
  logic  [SLOT_W:0]        fp_avail;

  // allocations in RN2: slot i takes the head numbered by the allocations
  // of its file in slots below i
  logic  [WIDTH-1:0]       alloc_valid;
  logic  [WIDTH-1:0]       alloc_fp;
  tid_t  [WIDTH-1:0]       alloc_tid;

  // eliminated moves add a reference to their source register
  logic  [WIDTH-1:0]       inc_valid;
  ptag_t [WIDTH-1:0]       inc_tag;

  // reference count reads for the elimination check, in references beyond
  // the first of a mapped register
  ptag_t [WIDTH-1:0]       rc_tag;
  logic  [WIDTH-1:0][2:0]  rc_extra;

  modport rat (input  int_head, fp_head, int_avail, fp_avail, rc_extra,
               output alloc_valid, alloc_fp, alloc_tid, inc_valid, inc_tag, rc_tag);
  modport fl  (output int_head, fp_head, int_avail, fp_avail, rc_extra,
               input  alloc_valid, alloc_fp, alloc_tid, inc_valid, inc_tag, rc_tag);

endinterface
