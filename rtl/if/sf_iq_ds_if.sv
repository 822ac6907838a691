// =============================================================================
// sf_iq_ds_if.sv : dispatch writes into the issue queues
// =============================================================================

interface sf_iq_ds_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int NSRC = 3;
  localparam int STD_N = (STD_LANES > 0) ? STD_LANES : 1;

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

  // Store data halves. Lane i carries the data of slot i and takes its
  // thread, sequence number, ROB entry and function from lane i.
  logic      [STD_N-1:0]           std_valid;
  psrc_t     [STD_N-1:0]           std_src;
  logic      [STD_N-1:0]           std_src_ready;
  shadow_t   [STD_N-1:0]           std_src_shadow;
  logic      [STD_N-1:0]           std_src_prod_valid;
  logic      [STD_N-1:0]           std_src_prod_b;
  iq_idx_t   [STD_N-1:0]           std_src_prod_idx;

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
                       std_valid, std_src, std_src_ready, std_src_shadow, std_src_prod_valid,
                       std_src_prod_b, std_src_prod_idx,
                input  idx, occ, free_cnt, ld_credit_ret, st_credit_ret);
  modport iq   (input  valid, queue, port, tid, seq, rob, cls, func, src, src_ready, src_shadow,
                       src_prod_valid, src_prod_b, src_prod_idx, dst, ckpt_valid, ckpt,
                       std_valid, std_src, std_src_ready, std_src_shadow, std_src_prod_valid,
                       std_src_prod_b, std_src_prod_idx,
                output idx, occ, free_cnt, ld_credit_ret, st_credit_ret);

endinterface
