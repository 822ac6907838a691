// =============================================================================
// sf_iq_loop_syn_top.sv : one integer queue with its grant loop closed
// =============================================================================

module sf_iq_loop_syn_top
  import sf_build_pkg::*, sf_pkg::*;
#(
  parameter int Q        = Q_INT_A,
  parameter int PORTS    = Q_PORTS[Q_INT_A],
  parameter int NSRC     = 3,
  parameter int NUM_ALU  = 4,
  parameter int NUM_WK   = 16
) (
  input  logic                                         clk,
  input  logic                                         rst_n,
  input  logic      [WIDTH-1:0]                        ds_valid,
  input  port_t     [WIDTH-1:0]                        ds_port,
  input  tid_t      [WIDTH-1:0]                        ds_tid,
  input  seq_t      [WIDTH-1:0]                        ds_seq,
  input  rob_id_t   [WIDTH-1:0]                        ds_rob,
  input  op_class_e [WIDTH-1:0]                        ds_cls,
  input  func_t     [WIDTH-1:0]                        ds_func,
  input  psrc_t     [WIDTH-1:0][NSRC-1:0]              ds_src,
  input  logic      [WIDTH-1:0][NSRC-1:0]              ds_src_ready,
  input  shadow_t   [WIDTH-1:0][NSRC-1:0]              ds_src_shadow,
  input  logic      [WIDTH-1:0][NSRC-1:0]              ds_src_prod_valid,
  input  logic      [WIDTH-1:0][NSRC-1:0]              ds_src_prod_b,
  input  iq_idx_t   [WIDTH-1:0][NSRC-1:0]              ds_src_prod_idx,
  input  psrc_t     [WIDTH-1:0]                        ds_dst,
  input  logic      [WIDTH-1:0]                        ds_ckpt_valid,
  input  ckpt_id_t  [WIDTH-1:0]                        ds_ckpt,
  input  logic      [WIDTH-1:0]                        ds_killed,
  input  logic      [WIDTH-1:0][WIDTH-1:0]             slot_before,
  output iq_idx_t   [WIDTH-1:0]                        ds_idx,
  input  logic      [NUM_ALU-PORTS-1:0][IQ_MAX-1:0]    other_grant,
  input  shadow_t   [NUM_ALU-1:0]                      alu_shadow,
  input  logic      [NUM_ALU-1:0]                      alu_drop,
  input  logic      [NUM_WK-1:0]                       wk_valid,
  input  ptag_t     [NUM_WK-1:0]                       wk_tag,
  input  shadow_t   [NUM_WK-1:0]                       wk_shadow,
  input  shadow_t                                      cancel_mask,
  input  shadow_t                                      clear_mask,
  input  logic      [SHADOW_W-1:0]                     ld_done,
  input  logic      [SHADOW_W-1:0]                     ld_replay,
  input  logic      [$clog2(SHADOW_SLOTS)-1:0]         slot_now,
  input  logic                                         div_acc,
  input  logic                                         div_rej,
  input  logic                                         fdiv_acc,
  input  logic                                         fdiv_rej,
  input  logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0]   block,
  input  logic      [NUM_PORTS-1:0]                    fence,
  input  logic      [NUM_THREADS-1:0]                  kill_valid,
  input  seq_t      [NUM_THREADS-1:0]                  kill_seq,
  input  logic      [PORTS-1:0]                        iss_left,
  input  iq_idx_t   [PORTS-1:0]                        iss_idx,
  output logic      [PORTS-1:0]                        pick_valid,
  output pkt_t      [PORTS-1:0]                        pick_pkt,
  output iq_idx_t   [PORTS-1:0]                        pick_idx,
  output logic      [PORTS-1:0]                        kept,
  output cnt_t      [NUM_THREADS-1:0]                  occ,
  output cnt_t                                         free_cnt,
  output cnt_t                                         ld_kill_cnt,
  output cnt_t                                         st_kill_cnt
);

  logic [PORTS-1:0][IQ_MAX-1:0]   grant;
  logic [NUM_ALU-1:0][IQ_MAX-1:0] alu_grant;

  // own grants feed back, as in the unit
  assign alu_grant = {other_grant, grant};

  // dispatch group held for the entry writes, as in the unit
  logic      [WIDTH-1:0][NSRC-1:0] slot_ok;
  shadow_t   [WIDTH-1:0][NSRC-1:0] slot_mask;
  port_t     [WIDTH-1:0]           held_port_q;
  tid_t      [WIDTH-1:0]           held_tid_q;
  seq_t      [WIDTH-1:0]           held_seq_q;
  rob_id_t   [WIDTH-1:0]           held_rob_q;
  op_class_e [WIDTH-1:0]           held_cls_q;
  func_t     [WIDTH-1:0]           held_func_q;
  psrc_t     [WIDTH-1:0][NSRC-1:0] held_src_q;
  logic      [WIDTH-1:0][NSRC-1:0] held_ok_q;
  shadow_t   [WIDTH-1:0][NSRC-1:0] held_mask_q;
  logic      [WIDTH-1:0][NSRC-1:0] held_prod_valid_q;
  logic      [WIDTH-1:0][NSRC-1:0] held_prod_b_q;
  iq_idx_t   [WIDTH-1:0][NSRC-1:0] held_prod_idx_q;
  psrc_t     [WIDTH-1:0]           held_dst_q;
  logic      [WIDTH-1:0]           held_ckpt_valid_q;
  ckpt_id_t  [WIDTH-1:0]           held_ckpt_q;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      for (int i = 0; i < NSRC; i++) begin
        slot_ok[s][i]   = !ds_src[s][i].valid ||
                          (ds_src_ready[s][i] && !(|(ds_src_shadow[s][i] & cancel_mask)));
        slot_mask[s][i] = (ds_src[s][i].valid && slot_ok[s][i]) ?
                          (ds_src_shadow[s][i] & ~clear_mask) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    held_port_q       <= ds_port;
    held_tid_q        <= ds_tid;
    held_seq_q        <= ds_seq;
    held_rob_q        <= ds_rob;
    held_cls_q        <= ds_cls;
    held_func_q       <= ds_func;
    held_src_q        <= ds_src;
    held_ok_q         <= slot_ok;
    held_mask_q       <= slot_mask;
    held_prod_valid_q <= ds_src_prod_valid;
    held_prod_b_q     <= ds_src_prod_b;
    held_prod_idx_q   <= ds_src_prod_idx;
    held_dst_q        <= ds_dst;
    held_ckpt_valid_q <= ds_ckpt_valid;
    held_ckpt_q       <= ds_ckpt;
  end

  sf_iq_queue #(
    .Q        (Q),
    .NUM_ALU  (NUM_ALU),
    .ALU_IN_B (4'b1100)
  ) u_queue (
    .clk               (clk),
    .rst_n             (rst_n),
    .ds_valid          (ds_valid),
    .ds_tid            (ds_tid),
    .ds_killed         (ds_killed),
    .ds_port           (ds_port),
    .ds_cls            (ds_cls),
    .ds_src            (ds_src),
    .slot_before       (slot_before),
    .ds_idx            (ds_idx),
    .held_port         (held_port_q),
    .held_tid          (held_tid_q),
    .held_seq          (held_seq_q),
    .held_rob          (held_rob_q),
    .held_cls          (held_cls_q),
    .held_func         (held_func_q),
    .held_src          (held_src_q),
    .held_ok           (held_ok_q),
    .held_mask         (held_mask_q),
    .held_prod_valid   (held_prod_valid_q),
    .held_prod_b       (held_prod_b_q),
    .held_prod_idx     (held_prod_idx_q),
    .held_dst          (held_dst_q),
    .held_ckpt_valid   (held_ckpt_valid_q),
    .held_ckpt         (held_ckpt_q),
    .alu_grant         (alu_grant),
    .alu_shadow        (alu_shadow),
    .alu_drop          (alu_drop),
    .wk_valid          (wk_valid),
    .wk_tag            (wk_tag),
    .wk_shadow         (wk_shadow),
    .cancel_mask       (cancel_mask),
    .clear_mask        (clear_mask),
    .ld_done           (ld_done),
    .ld_replay         (ld_replay),
    .slot_now          (slot_now),
    .div_acc           (div_acc),
    .div_rej           (div_rej),
    .fdiv_acc          (fdiv_acc),
    .fdiv_rej          (fdiv_rej),
    .block             (block),
    .fence             (fence),
    .kill_valid        (kill_valid),
    .kill_seq          (kill_seq),
    .iss_left          (iss_left),
    .iss_idx           (iss_idx),
    .grant             (grant),
    .pick_valid        (pick_valid),
    .pick_pkt          (pick_pkt),
    .pick_idx          (pick_idx),
    .kept              (kept),
    .occ               (occ),
    .free_cnt          (free_cnt),
    .ld_kill_cnt       (ld_kill_cnt),
    .st_kill_cnt       (st_kill_cnt)
  );

endmodule
