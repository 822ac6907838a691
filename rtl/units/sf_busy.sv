// =============================================================================
// sf_busy.sv : ready table, wakeup bus and divider state
// =============================================================================

module sf_busy
  import sf_build_pkg::*, sf_pkg::*, sf_busy_wake_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
          sf_busy_ds_if.busy                    busy_ds,
          sf_sched_if.busy                      sched,
          sf_kill_if.dst                        kill,
    input logic              [NUM_LD_PORTS-1:0] refill_valid,
    input tid_t              [NUM_LD_PORTS-1:0] refill_tid,
    input ptag_t             [NUM_LD_PORTS-1:0] refill_tag,
    input logic                                 div_acc,
    input lat_t                                 div_acc_lat,
    input logic                                 div_rej,
    input logic                                 fdiv_acc,
    input lat_t                                 fdiv_acc_lat,
    input logic                                 fdiv_rej
);

  localparam int NSRC = 3;

  function automatic int ld_rank(int p);
    for (int k = 0; k < NUM_LD_PORTS; k++) if (LD_PORT[k] == p) return k;
    return 0;
  endfunction

  if (L_USED > NUM_WK) begin : g_lane_check
    $error("sf_busy: %0d wakeup sources exceed %0d lanes", L_USED, NUM_WK);
  end

  // ---------------------------------------------------------------------------
  // Hit clears and cancels of the last cycle
  // ---------------------------------------------------------------------------
  // The ready tables take this cycle's cancels and hit clears only from these
  // registers, a cycle late, so no cancel reaches a table flop or a DS lookup
  // in its own cycle. The queue applies the same cycle's to the entry it
  // writes. A packet may also carry a bit whose hit was confirmed in its own
  // pick cycle.
  shadow_t cancel_prev_q;
  shadow_t clear_prev_q;
  logic [$clog2(SHADOW_SLOTS)-1:0] slot_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_prev_q <= '0;
      clear_prev_q  <= '0;
    end else begin
      cancel_prev_q <= sched.cancel_mask;
      clear_prev_q  <= sched.clear_mask;
    end
  end

  assign slot_prev = sched.slot_now - 1'b1;

  // ---------------------------------------------------------------------------
  // Fixed-latency ports
  // ---------------------------------------------------------------------------
  logic    [NUM_PORTS-1:0] one_valid;
  ptag_t   [NUM_PORTS-1:0] one_tag;
  shadow_t [NUM_PORTS-1:0] one_shadow;
  logic    [NUM_PORTS-1:0] sched_valid;
  ptag_t   [NUM_PORTS-1:0] sched_tag;
  shadow_t [NUM_PORTS-1:0] sched_shadow;
  logic    [NUM_PORTS-1:0] conf_valid;
  ptag_t   [NUM_PORTS-1:0] conf_tag;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [$clog2(SHADOW_W)-1:0] own_bit;

    assign own_bit = ($clog2(
        SHADOW_W
    ))'(ld_rank(
        p
    ) * SHADOW_SLOTS) + ($clog2(
        SHADOW_W
    ))'(slot_prev);

    sf_busy_port #(
        .PORT(p)
    ) u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .iss_valid   (sched.iss_valid[p]),
        .iss_cls     (sched.iss_pkt[p].cls),
        .iss_tid     (sched.iss_pkt[p].tid),
        .iss_seq     (sched.iss_pkt[p].seq),
        .iss_dst     (sched.iss_pkt[p].dst),
        .iss_shadow  (sched.iss_pkt[p].shadow),
        .own_bit     (own_bit),
        .throttle    (sched.throttle),
        .cancel_mask (sched.cancel_mask),
        .clear_mask  (sched.clear_mask),
        .clear_prev  (clear_prev_q),
        .kill_valid  (kill.valid),
        .kill_seq    (kill.seq),
        .one_valid   (one_valid[p]),
        .one_tag     (one_tag[p]),
        .one_shadow  (one_shadow[p]),
        .sched_valid (sched_valid[p]),
        .sched_tag   (sched_tag[p]),
        .sched_shadow(sched_shadow[p]),
        .conf_valid  (conf_valid[p]),
        .conf_tag    (conf_tag[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Dividers
  // ---------------------------------------------------------------------------
  logic  div_busy;
  logic  div_wk_valid;
  ptag_t div_wk_tag;
  logic  div_claim;
  lat_t  div_ahead;
  logic  fdiv_busy;
  logic  fdiv_wk_valid;
  ptag_t fdiv_wk_tag;
  logic  fdiv_claim;
  lat_t  fdiv_ahead;

  sf_busy_div #(
      .CLASS  (OC_DIV),
      .LAT_MIN(DIV_LAT_MIN)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .iss_valid  (sched.iss_valid[P_DIV]),
      .iss_cls    (sched.iss_pkt[P_DIV].cls),
      .iss_tid    (sched.iss_pkt[P_DIV].tid),
      .iss_seq    (sched.iss_pkt[P_DIV].seq),
      .iss_dst    (sched.iss_pkt[P_DIV].dst),
      .iss_shadow (sched.iss_pkt[P_DIV].shadow),
      .cancel_mask(sched.cancel_mask),
      .clear_mask (sched.clear_mask),
      .kill_valid (kill.valid),
      .kill_seq   (kill.seq),
      .acc        (div_acc),
      .acc_lat    (div_acc_lat),
      .rej        (div_rej),
      .busy       (div_busy),
      .iq_acc     (sched.div_acc),
      .iq_rej     (sched.div_rej),
      .wk_valid   (div_wk_valid),
      .wk_tag     (div_wk_tag),
      .claim_valid(div_claim),
      .claim_ahead(div_ahead)
  );

  sf_busy_div #(
      .CLASS  (OC_FDIV),
      .LAT_MIN(FDIV_LAT_MIN)
  ) u_fdiv (
      .clk        (clk),
      .rst_n      (rst_n),
      .iss_valid  (sched.iss_valid[P_FDIV]),
      .iss_cls    (sched.iss_pkt[P_FDIV].cls),
      .iss_tid    (sched.iss_pkt[P_FDIV].tid),
      .iss_seq    (sched.iss_pkt[P_FDIV].seq),
      .iss_dst    (sched.iss_pkt[P_FDIV].dst),
      .iss_shadow (sched.iss_pkt[P_FDIV].shadow),
      .cancel_mask(sched.cancel_mask),
      .clear_mask (sched.clear_mask),
      .kill_valid (kill.valid),
      .kill_seq   (kill.seq),
      .acc        (fdiv_acc),
      .acc_lat    (fdiv_acc_lat),
      .rej        (fdiv_rej),
      .busy       (fdiv_busy),
      .iq_acc     (sched.fdiv_acc),
      .iq_rej     (sched.fdiv_rej),
      .wk_valid   (fdiv_wk_valid),
      .wk_tag     (fdiv_wk_tag),
      .claim_valid(fdiv_claim),
      .claim_ahead(fdiv_ahead)
  );

  // ---------------------------------------------------------------------------
  // Refills, registered and broadcast the next cycle
  // ---------------------------------------------------------------------------
  logic  [NUM_LD_PORTS-1:0] refill_valid_q;
  ptag_t [NUM_LD_PORTS-1:0] refill_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_valid_q <= '0;
      refill_tag_q   <= '0;
    end else begin
      refill_valid_q <= refill_valid;
      refill_tag_q   <= refill_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane assembly
  // ---------------------------------------------------------------------------
  logic    [NUM_WK-1:0] lane_valid;
  ptag_t   [NUM_WK-1:0] lane_tag;
  shadow_t [NUM_WK-1:0] lane_shadow;

  always_comb begin
    lane_valid  = '0;
    lane_tag    = '0;
    lane_shadow = '0;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (|(PORT_CLASSES[p] & ONE_CLASSES)) begin
        lane_valid[L_ONE+rank(ONE_CLASSES, p)]  = one_valid[p];
        lane_tag[L_ONE+rank(ONE_CLASSES, p)]    = one_tag[p];
        lane_shadow[L_ONE+rank(ONE_CLASSES, p)] = one_shadow[p];
      end
      if (|(PORT_CLASSES[p] & SCHED_CLASSES)) begin
        lane_valid[L_SCHED+rank(SCHED_CLASSES, p)]  = sched_valid[p];
        lane_tag[L_SCHED+rank(SCHED_CLASSES, p)]    = sched_tag[p];
        lane_shadow[L_SCHED+rank(SCHED_CLASSES, p)] = sched_shadow[p];
      end
      if (|(PORT_CLASSES[p] & LOAD_CLASSES)) begin
        lane_valid[L_CONF+rank(LOAD_CLASSES, p)] = conf_valid[p];
        lane_tag[L_CONF+rank(LOAD_CLASSES, p)]   = conf_tag[p];
      end
    end

    lane_valid[L_DIV]  = div_wk_valid;
    lane_tag[L_DIV]    = div_wk_tag;
    lane_valid[L_FDIV] = fdiv_wk_valid;
    lane_tag[L_FDIV]   = fdiv_wk_tag;

    for (int k = 0; k < NUM_LD_PORTS; k++) begin
      lane_valid[L_REFILL+k] = refill_valid_q[k];
      lane_tag[L_REFILL+k]   = refill_tag_q[k];
    end
  end

  assign sched.wk_valid  = lane_valid;
  assign sched.wk_tag    = lane_tag;
  assign sched.wk_shadow = lane_shadow;

  // ---------------------------------------------------------------------------
  // Result slots and class blocks
  // ---------------------------------------------------------------------------
  sf_busy_slots u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .iss_valid (sched.iss_valid),
      .iss_pkt   (sched.iss_pkt),
      .div_claim (div_claim),
      .div_ahead (div_ahead),
      .div_busy  (div_busy),
      .fdiv_claim(fdiv_claim),
      .fdiv_ahead(fdiv_ahead),
      .fdiv_busy (fdiv_busy),
      .block     (sched.block)
  );

  // ---------------------------------------------------------------------------
  // Ready tables
  // ---------------------------------------------------------------------------
  // No integer op has a third source, so the integer table serves two lookups
  // a slot and the FP table three. Producer entries are integer only.
  localparam int INT_SRCS = 2;

  logic    [WIDTH-1:0][INT_SRCS-1:0] int_ready;
  shadow_t [WIDTH-1:0][INT_SRCS-1:0] int_shadow;
  logic    [WIDTH-1:0][INT_SRCS-1:0] int_prod_valid;
  logic    [WIDTH-1:0][INT_SRCS-1:0] int_prod_b;
  iq_idx_t [WIDTH-1:0][INT_SRCS-1:0] int_prod_idx;
  ptag_t   [WIDTH-1:0][INT_SRCS-1:0] int_tag;
  logic    [WIDTH-1:0][    NSRC-1:0] fp_ready;
  shadow_t [WIDTH-1:0][    NSRC-1:0] fp_shadow;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      for (int j = 0; j < INT_SRCS; j++) int_tag[i][j] = busy_ds.src_tag[i][j];
    end
  end

  sf_busy_table #(
      .REGS  (INT_PREGS),
      .FP    (1'b0),
      .NUM_WK(NUM_WK),
      .LANES (INT_LANES),
      .NSRC  (INT_SRCS),
      .PROD  (1'b1)
  ) u_int (
      .clk           (clk),
      .rst_n         (rst_n),
      .wk_valid      (lane_valid),
      .wk_tag        (lane_tag),
      .wk_shadow     (lane_shadow),
      .cancel_prev   (cancel_prev_q),
      .clear_prev    (clear_prev_q),
      .dst_valid     (busy_ds.dst_valid),
      .dst_tag       (busy_ds.dst_tag),
      .dst_prod_valid(busy_ds.dst_prod_valid),
      .dst_prod_b    (busy_ds.dst_prod_b),
      .dst_prod_idx  (busy_ds.dst_prod_idx),
      .src_tag       (int_tag),
      .src_ready     (int_ready),
      .src_shadow    (int_shadow),
      .src_prod_valid(int_prod_valid),
      .src_prod_b    (int_prod_b),
      .src_prod_idx  (int_prod_idx)
  );

  sf_busy_table #(
      .REGS  (FP_PREGS),
      .FP    (1'b1),
      .NUM_WK(NUM_WK),
      .LANES (FP_LANES),
      .NSRC  (NSRC),
      .PROD  (1'b0)
  ) u_fp (
      .clk           (clk),
      .rst_n         (rst_n),
      .wk_valid      (lane_valid),
      .wk_tag        (lane_tag),
      .wk_shadow     (lane_shadow),
      .cancel_prev   (cancel_prev_q),
      .clear_prev    (clear_prev_q),
      .dst_valid     (busy_ds.dst_valid),
      .dst_tag       (busy_ds.dst_tag),
      .dst_prod_valid(busy_ds.dst_prod_valid),
      .dst_prod_b    (busy_ds.dst_prod_b),
      .dst_prod_idx  (busy_ds.dst_prod_idx),
      .src_tag       (busy_ds.src_tag),
      .src_ready     (fp_ready),
      .src_shadow    (fp_shadow),
      .src_prod_valid(),
      .src_prod_b    (),
      .src_prod_idx  ()
  );

  // p0 of either file is always ready
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      for (int j = 0; j < INT_SRCS; j++) begin
        automatic ptag_t tag = busy_ds.src_tag[i][j];
        automatic logic  zero = tag.preg == '0;

        busy_ds.src_ready[i][j]      = zero || (tag.fp ? fp_ready[i][j] : int_ready[i][j]);
        busy_ds.src_shadow[i][j]     = zero ? '0 : (tag.fp ? fp_shadow[i][j] : int_shadow[i][j]);
        busy_ds.src_prod_valid[i][j] = !zero && !tag.fp && int_prod_valid[i][j];
        busy_ds.src_prod_b[i][j]     = int_prod_b[i][j];
        busy_ds.src_prod_idx[i][j]   = int_prod_idx[i][j];
      end

      // a third source is FP or p0
      for (int j = INT_SRCS; j < NSRC; j++) begin
        automatic logic zero = busy_ds.src_tag[i][j].preg == '0;

        busy_ds.src_ready[i][j]      = zero || fp_ready[i][j];
        busy_ds.src_shadow[i][j]     = zero ? '0 : fp_shadow[i][j];
        busy_ds.src_prod_valid[i][j] = 1'b0;
        busy_ds.src_prod_b[i][j]     = 1'b0;
        busy_ds.src_prod_idx[i][j]   = '0;
      end
    end
  end

endmodule
