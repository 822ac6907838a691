// =============================================================================
// sf_iq_ds_if.sv : dispatch writes into the issue queues
// =============================================================================

interface sf_iq_ds_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int NSRC = 3;

  logic      [WIDTH-1:0]           valid;
  queue_t    [WIDTH-1:0]           queue;
  port_t     [WIDTH-1:0]           port;
  tid_t      [WIDTH-1:0]           tid;
  seq_t      [WIDTH-1:0]           seq;
  rob_id_t   [WIDTH-1:0]           rob;
  op_class_e [WIDTH-1:0]           cls;
  func_t     [WIDTH-1:0]           func;
  psrc_t     [WIDTH-1:0][NSRC-1:0] src;
  logic      [WIDTH-1:0][NSRC-1:0] src_ready;
  shadow_t   [WIDTH-1:0][NSRC-1:0] src_shadow;
  logic      [WIDTH-1:0][NSRC-1:0] src_prod_valid;
  logic      [WIDTH-1:0][NSRC-1:0] src_prod_b;
  iq_idx_t   [WIDTH-1:0][NSRC-1:0] src_prod_idx;
  psrc_t     [WIDTH-1:0]           dst;
  logic      [WIDTH-1:0]           ckpt_valid;
  ckpt_id_t  [WIDTH-1:0]           ckpt;

  // entry taken by each valid slot, combinational
  iq_idx_t   [WIDTH-1:0]           idx;

  // registered occupancy for the allowances
  cnt_t      [NUM_QUEUES-1:0][NUM_THREADS-1:0] occ;
  cnt_t      [NUM_QUEUES-1:0]                  free_cnt;

  // credits of loads and stores killed before their packet left
  logic      [SLOT_W:0]            ld_credit_ret;
  logic      [SLOT_W:0]            st_credit_ret;

  modport disp (output valid, queue, port, tid, seq, rob, cls, func, src, src_ready, src_shadow,
                       src_prod_valid, src_prod_b, src_prod_idx, dst, ckpt_valid, ckpt,
                input  idx, occ, free_cnt, ld_credit_ret, st_credit_ret);
  modport iq   (input  valid, queue, port, tid, seq, rob, cls, func, src, src_ready, src_shadow,
                       src_prod_valid, src_prod_b, src_prod_idx, dst, ckpt_valid, ckpt,
                output idx, occ, free_cnt, ld_credit_ret, st_credit_ret);

endinterface
