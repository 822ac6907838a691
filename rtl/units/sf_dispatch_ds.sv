// =============================================================================
// sf_dispatch_ds.sv : dispatch writes into the ROB, queues and busy table
// =============================================================================

module sf_dispatch_ds
  import sf_build_pkg::*, sf_pkg::*, sf_thread_sel_pkg::*;
(
          sf_rn_if.ds                          rn,
          sf_rob_ds_if.disp                    rob_ds,
          sf_iq_ds_if.disp                     iq_ds,
          sf_busy_ds_if.disp                   busy_ds,
    input logic              [NUM_THREADS-1:0] kill_valid,
    input seq_t              [NUM_THREADS-1:0] kill_seq,

    // ---------------------------------------------------------------------------
    // Steering and checkpoints carried from thread select
    // ---------------------------------------------------------------------------
    input queue_t   [WIDTH-1:0] queue,
    input port_t    [WIDTH-1:0] port,
    input logic     [WIDTH-1:0] ckpt_valid,
    input ckpt_id_t [WIDTH-1:0] ckpt,

    // ---------------------------------------------------------------------------
    // What was written, for the counts
    // ---------------------------------------------------------------------------
    output logic [WIDTH-1:0] live
);

  localparam int NSRC = 3;

  op_dec_t [WIDTH-1:0]           dec;
  logic    [WIDTH-1:0]           killed;
  logic    [WIDTH-1:0]           prim;
  logic    [WIDTH-1:0]           sent;
  logic    [WIDTH-1:0]           one_cycle;
  psrc_t   [WIDTH-1:0][NSRC-1:0] src;

  // The queue lanes are placed and sent before the kill compare. A killed
  // slot is dropped by the queues' own compare, which keeps the kill off the
  // lane placement and the queue writes.
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      dec[i] = op_decode(rn.uop[i]);
      killed[i] = rn.valid[i] && kill_valid[rn.tid[i]] &&
          seq_at_or_after(rn.seq[i], kill_seq[rn.tid[i]]);
      live[i] = rn.valid[i] && !killed[i];
      prim[i] = live[i] && !rn.elim[i] && !rn.zero[i];
      sent[i] = rn.valid[i] && !rn.elim[i] && !rn.zero[i];
      src[i][0] = rn.src1[i];
      src[i][1] = rn.src2[i];
      src[i][2] = rn.src3[i];

      one_cycle[i] = prim[i] &&
                     (rn.uop[i].cls == OC_ALU || rn.uop[i].cls == OC_BRANCH ||
                      rn.uop[i].cls == OC_SYS) &&
                     (queue[i] == queue_t'(Q_INT_A) || queue[i] == queue_t'(Q_INT_B));
    end
  end

  // ===========================================================================
  // Reorder buffer
  // ===========================================================================
  // Killed slots are written too, and the ROB marks them killed.
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      rob_ds.valid[i]      = rn.valid[i];
      rob_ds.tid[i]        = rn.tid[i];
      rob_ds.seq[i]        = rn.seq[i];
      rob_ds.cls[i]        = rn.uop[i].cls;
      rob_ds.adst[i]       = rn.uop[i].dst;
      rob_ds.pdst[i]       = rn.dst[i].tag;
      rob_ds.pold[i]       = rn.old[i];
      rob_ds.alloc[i]      = rn.alloc[i];
      rob_ds.done[i]       = rn.elim[i] || rn.zero[i];
      rob_ds.two_halves[i] = dec[i].split;
      rob_ds.ckpt_valid[i] = ckpt_valid[i];
      rob_ds.ckpt[i]       = ckpt[i];
      rob_ds.br_tag[i]     = rn.uop[i].br_tag;
      rob_ds.serial[i]     = dec[i].serial;
    end
  end

  // ===========================================================================
  // Sources
  // ===========================================================================
  // A source written by an older slot of the group is not ready, and wakes
  // through the producer's entry when that is a one-cycle op in INT_A or INT_B.
  // A new register is mapped only in its own thread's table, so the tag match
  // needs no thread compare, which keeps rn.tid off the lane outputs.
  logic    [WIDTH-1:0][NSRC-1:0] s_ready;
  shadow_t [WIDTH-1:0][NSRC-1:0] s_shadow;
  logic    [WIDTH-1:0][NSRC-1:0] s_prod_valid;
  logic    [WIDTH-1:0][NSRC-1:0] s_prod_b;
  iq_idx_t [WIDTH-1:0][NSRC-1:0] s_prod_idx;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      for (int j = 0; j < NSRC; j++) begin
        busy_ds.src_tag[i][j] = src[i][j].tag;
        s_ready[i][j]         = busy_ds.src_ready[i][j];
        s_shadow[i][j]        = busy_ds.src_shadow[i][j];
        s_prod_valid[i][j]    = busy_ds.src_prod_valid[i][j];
        s_prod_b[i][j]        = busy_ds.src_prod_b[i][j];
        s_prod_idx[i][j]      = busy_ds.src_prod_idx[i][j];
        for (int k = 0; k < i; k++) begin
          if (rn.valid[k] && rn.alloc[k] && rn.dst[k].valid && rn.dst[k].tag == src[i][j].tag) begin
            s_ready[i][j]      = 1'b0;
            s_shadow[i][j]     = '0;
            s_prod_valid[i][j] = one_cycle[k];
            s_prod_b[i][j]     = (queue[k] == queue_t'(Q_INT_B));
            s_prod_idx[i][j]   = iq_ds.idx[k];
          end
        end
        if (!src[i][j].valid) begin
          s_ready[i][j]      = 1'b1;
          s_shadow[i][j]     = '0;
          s_prod_valid[i][j] = 1'b0;
          s_prod_b[i][j]     = 1'b0;
          s_prod_idx[i][j]   = '0;
        end
      end
    end
  end

  // ===========================================================================
  // Queue lanes
  // ===========================================================================
  // Lane i carries slot i's entry, the address half of a store of the main
  // build. An eliminated move keeps the lane that thread select counted for
  // it, so that the lane does not wait for the elimination.
  always_comb begin
    for (int l = 0; l < WIDTH; l++) begin
      op_class_e cls;
      cls = rn.uop[l].cls;
      if (cls_is_store(cls)) cls = HAS_STD ? OC_STA : OC_STORE;

      iq_ds.valid[l]      = sent[l];
      iq_ds.queue[l]      = queue[l];
      iq_ds.port[l]       = port[l];
      iq_ds.tid[l]        = rn.tid[l];
      iq_ds.seq[l]        = rn.seq[l];
      iq_ds.rob[l]        = rob_ds.rob_id[l];
      iq_ds.cls[l]        = cls;
      iq_ds.func[l]       = rn.uop[l].func;
      iq_ds.dst[l]        = rn.dst[l];
      iq_ds.ckpt_valid[l] = ckpt_valid[l];
      iq_ds.ckpt[l]       = ckpt[l];
      for (int j = 0; j < NSRC; j++) begin
        iq_ds.src[l][j]            = src[l][j];
        iq_ds.src_ready[l][j]      = s_ready[l][j];
        iq_ds.src_shadow[l][j]     = s_shadow[l][j];
        iq_ds.src_prod_valid[l][j] = s_prod_valid[l][j];
        iq_ds.src_prod_b[l][j]     = s_prod_b[l][j];
        iq_ds.src_prod_idx[l][j]   = s_prod_idx[l][j];
      end

      // the main build's store data goes to STD, not with the address
      if (dec[l].split) begin
        iq_ds.src[l][1]            = '0;
        iq_ds.src_ready[l][1]      = 1'b1;
        iq_ds.src_shadow[l][1]     = '0;
        iq_ds.src_prod_valid[l][1] = 1'b0;
        iq_ds.src_prod_b[l][1]     = 1'b0;
        iq_ds.src_prod_idx[l][1]   = '0;
      end
    end
  end

  // ===========================================================================
  // Store data lanes
  // ===========================================================================
  // STD lane i takes the second source of slot i. Like the first lanes it is
  // sent before the kill compare, and the STD queue drops a killed slot.
  if (HAS_STD) begin : g_std
    if (STD_LANES != WIDTH) begin : g_lanes_check
      $error("sf_dispatch_ds: %0d store data lanes for %0d slots", STD_LANES, WIDTH);
    end

    always_comb begin
      for (int i = 0; i < WIDTH; i++) begin
        iq_ds.std_valid[i]          = rn.valid[i] && dec[i].split;
        iq_ds.std_src[i]            = src[i][1];
        iq_ds.std_src_ready[i]      = s_ready[i][1];
        iq_ds.std_src_shadow[i]     = s_shadow[i][1];
        iq_ds.std_src_prod_valid[i] = s_prod_valid[i][1];
        iq_ds.std_src_prod_b[i]     = s_prod_b[i][1];
        iq_ds.std_src_prod_idx[i]   = s_prod_idx[i][1];
      end
    end
  end else begin : g_no_std
    assign iq_ds.std_valid          = '0;
    assign iq_ds.std_src            = '0;
    assign iq_ds.std_src_ready      = '0;
    assign iq_ds.std_src_shadow     = '0;
    assign iq_ds.std_src_prod_valid = '0;
    assign iq_ds.std_src_prod_b     = '0;
    assign iq_ds.std_src_prod_idx   = '0;
  end

  // ===========================================================================
  // Busy table
  // ===========================================================================
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      busy_ds.dst_valid[i]      = live[i] && rn.alloc[i];
      busy_ds.dst_tag[i]        = rn.dst[i].tag;
      busy_ds.dst_prod_valid[i] = one_cycle[i];
      busy_ds.dst_prod_b[i]     = (queue[i] == queue_t'(Q_INT_B));
      busy_ds.dst_prod_idx[i]   = iq_ds.idx[i];
    end
  end

endmodule
