// =============================================================================
// sf_busy_ds_if.sv : source readiness lookups and destination writes in DS
// =============================================================================

interface sf_busy_ds_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int NSRC = 3;

  // lookups, with the wakeups of this cycle and the hit clears and cancels of
  // the last applied
  ptag_t   [WIDTH-1:0][NSRC-1:0] src_tag;
  logic    [WIDTH-1:0][NSRC-1:0] src_ready;
  shadow_t [WIDTH-1:0][NSRC-1:0] src_shadow;
  logic    [WIDTH-1:0][NSRC-1:0] src_prod_valid;
  logic    [WIDTH-1:0][NSRC-1:0] src_prod_b;
  iq_idx_t [WIDTH-1:0][NSRC-1:0] src_prod_idx;

  // destinations become busy, with the producer entry for one-cycle ops
  logic    [WIDTH-1:0]           dst_valid;
  ptag_t   [WIDTH-1:0]           dst_tag;
  logic    [WIDTH-1:0]           dst_prod_valid;
  logic    [WIDTH-1:0]           dst_prod_b;
  iq_idx_t [WIDTH-1:0]           dst_prod_idx;

  modport disp (output src_tag, dst_valid, dst_tag, dst_prod_valid, dst_prod_b, dst_prod_idx,
                input  src_ready, src_shadow, src_prod_valid, src_prod_b, src_prod_idx);
  modport busy (input  src_tag, dst_valid, dst_tag, dst_prod_valid, dst_prod_b, dst_prod_idx,
                output src_ready, src_shadow, src_prod_valid, src_prod_b, src_prod_idx);

endinterface
