// =============================================================================
// sf_regcnt_if.sv : registered register counts for the allowances
// =============================================================================

interface sf_regcnt_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  cnt_t [NUM_THREADS-1:0] int_occ;
  cnt_t [NUM_THREADS-1:0] fp_occ;
  cnt_t                   int_free;
  cnt_t                   fp_free;

  modport fl   (output int_occ, fp_occ, int_free, fp_free);
  modport disp (input  int_occ, fp_occ, int_free, fp_free);

endinterface
