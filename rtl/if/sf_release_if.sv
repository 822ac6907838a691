// =============================================================================
// sf_release_if.sv : retire and walker releases to the free lists
// =============================================================================

interface sf_release_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  // reference count decrements
  logic  [WIDTH-1:0] rel_valid;
  ptag_t [WIDTH-1:0] rel_tag;

  // in-flight register count decrements, per thread and file
  logic  [WIDTH-1:0] occ_valid;
  tid_t  [WIDTH-1:0] occ_tid;
  logic  [WIDTH-1:0] occ_fp;

  modport rob (output rel_valid, rel_tag, occ_valid, occ_tid, occ_fp);
  modport fl  (input  rel_valid, rel_tag, occ_valid, occ_tid, occ_fp);

endinterface
