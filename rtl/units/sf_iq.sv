// =============================================================================
// sf_iq.sv : issue queues, pickers and issue registers
// =============================================================================

module sf_iq
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sf_iq_ds_if.iq iq_ds,
    sf_sched_if.iq sched,
    sf_kill_if.dst kill,
    sf_ctl_if.unit ctl,
    sf_stat_if.iq stat
);

  localparam int PORTS_A = Q_PORTS[Q_INT_A];
  localparam int PORTS_B = Q_PORTS[Q_INT_B];
  localparam int NUM_ALU = PORTS_A + PORTS_B;
  localparam int RET_MAX = (1 << (SLOT_W + 1)) - 1;

  typedef logic [SLOT_W:0] ret_t;

  // ---------------------------------------------------------------------------
  // Port constants
  // ---------------------------------------------------------------------------
  typedef int alu_list_t[NUM_ALU];
  typedef int port_lat_t[NUM_PORTS];

  function automatic alu_list_t alu_ports();
    alu_list_t list;
    for (int k = 0; k < NUM_ALU; k++) begin
      list[k] = (k < PORTS_A) ? Q_PORT0[Q_INT_A] + k : Q_PORT0[Q_INT_B] + k - PORTS_A;
    end
    return list;
  endfunction

  function automatic logic [NUM_ALU-1:0] alu_in_b();
    logic [NUM_ALU-1:0] mask;
    for (int k = 0; k < NUM_ALU; k++) mask[k] = (k >= PORTS_A);
    return mask;
  endfunction

  // longest fixed latency of the classes a port executes
  function automatic port_lat_t port_flight();
    port_lat_t lat;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lat[p] = LAT_ALU;
      if (PORT_CLASSES[p][OC_MUL]) lat[p] = (lat[p] > LAT_MUL) ? lat[p] : LAT_MUL;
      if (PORT_CLASSES[p][OC_LOAD] || PORT_CLASSES[p][OC_AMO]) begin
        lat[p] = (lat[p] > LAT_LOAD) ? lat[p] : LAT_LOAD;
      end
      if (PORT_CLASSES[p][OC_FPU]) lat[p] = (lat[p] > LAT_FMA) ? lat[p] : LAT_FMA;
      if (PORT_CLASSES[p][OC_DIV] || PORT_CLASSES[p][OC_FDIV]) lat[p] = DIV_LAT_MAX;
    end
    return lat;
  endfunction

  localparam alu_list_t ALU_PORT = alu_ports();
  localparam logic [NUM_ALU-1:0] ALU_IN_B = alu_in_b();
  localparam port_lat_t FLIGHT = port_flight();

  // ---------------------------------------------------------------------------
  // Thread priority for same-cycle writes
  // ---------------------------------------------------------------------------
  tid_t                        prio_q;
  logic [WIDTH-1:0][WIDTH-1:0] slot_before;
  logic [WIDTH-1:0]            slot_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) prio_q <= '0;
    else if (int'(prio_q) == NUM_THREADS - 1) prio_q <= '0;
    else prio_q <= prio_q + 1'b1;
  end

  function automatic int thread_rank(tid_t t, tid_t first);
    return (int'(t) >= int'(first)) ? int'(t) - int'(first) : int'(t) - int'(first) + NUM_THREADS;
  endfunction

  always_comb begin
    for (int a = 0; a < WIDTH; a++) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (iq_ds.tid[a] == iq_ds.tid[b]) slot_before[a][b] = (a < b);
        else
          slot_before[a][b] = thread_rank(iq_ds.tid[a], prio_q) < thread_rank(iq_ds.tid[b], prio_q);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      slot_killed[s] = kill.valid[iq_ds.tid[s]] &&
          seq_at_or_after(iq_ds.seq[s], kill.seq[iq_ds.tid[s]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch group held for the entry writes
  // ---------------------------------------------------------------------------
  // The queues write their new entries from this copy in the next cycle. The
  // sources take the cancel and hit clear of the dispatch cycle here, because
  // the ready tables leave them out.
  localparam int NSRC = 3;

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
        slot_ok[s][i]   = !iq_ds.src[s][i].valid ||
                          (iq_ds.src_ready[s][i] && !(|(iq_ds.src_shadow[s][i] & sched.cancel_mask)));
        slot_mask[s][i] = (iq_ds.src[s][i].valid && slot_ok[s][i]) ?
                          (iq_ds.src_shadow[s][i] & ~sched.clear_mask) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    held_port_q       <= iq_ds.port;
    held_tid_q        <= iq_ds.tid;
    held_seq_q        <= iq_ds.seq;
    held_rob_q        <= iq_ds.rob;
    held_cls_q        <= iq_ds.cls;
    held_func_q       <= iq_ds.func;
    held_src_q        <= iq_ds.src;
    held_ok_q         <= slot_ok;
    held_mask_q       <= slot_mask;
    held_prod_valid_q <= iq_ds.src_prod_valid;
    held_prod_b_q     <= iq_ds.src_prod_b;
    held_prod_idx_q   <= iq_ds.src_prod_idx;
    held_dst_q        <= iq_ds.dst;
    held_ckpt_valid_q <= iq_ds.ckpt_valid;
    held_ckpt_q       <= iq_ds.ckpt;
  end

  // ---------------------------------------------------------------------------
  // Issue registers
  // ---------------------------------------------------------------------------
  logic    [NUM_PORTS-1:0]             iss_valid_q;
  pkt_t    [NUM_PORTS-1:0]             iss_pkt_q;
  iq_idx_t [NUM_PORTS-1:0]             iss_idx_q;
  logic    [NUM_PORTS-1:0]             iss_left;
  logic    [NUM_PORTS-1:0]             pick_valid;
  pkt_t    [NUM_PORTS-1:0]             pick_pkt;
  iq_idx_t [NUM_PORTS-1:0]             pick_idx;
  logic    [NUM_PORTS-1:0]             kept;
  logic    [  NUM_ALU-1:0][IQ_MAX-1:0] alu_grant;
  shadow_t [  NUM_ALU-1:0]             alu_shadow;
  logic    [  NUM_ALU-1:0]             alu_drop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iss_valid_q <= '0;
      iss_pkt_q   <= '0;
      iss_idx_q   <= '0;
    end else begin
      iss_valid_q <= pick_valid;
      iss_pkt_q   <= pick_pkt;
      iss_idx_q   <= pick_idx;
    end
  end

  assign sched.iss_valid = iss_valid_q;
  assign sched.iss_pkt   = iss_pkt_q;

  // A packet leaves when neither the kill bus nor the shadow kill drops it
  logic [NUM_PORTS-1:0] iss_killed;
  logic [NUM_PORTS-1:0] iss_cancelled;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      iss_killed[p] = kill.valid[iss_pkt_q[p].tid] &&
          seq_at_or_after(iss_pkt_q[p].seq, kill.seq[iss_pkt_q[p].tid]);
      iss_cancelled[p] = |(iss_pkt_q[p].shadow & sched.cancel_mask);
      iss_left[p] = iss_valid_q[p] && !iss_killed[p] && !iss_cancelled[p];
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_ALU; k++) alu_shadow[k] = iss_pkt_q[ALU_PORT[k]].shadow;
  end

  // ALU grants whose packet was dropped, their wakeups are taken back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alu_drop_q <= '0;
    end else begin
      for (int k = 0; k < NUM_ALU; k++) alu_drop_q[k] <= |alu_grant[k] && !pick_valid[ALU_PORT[k]];
    end
  end

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  iq_idx_t [NUM_QUEUES-1:0][WIDTH-1:0] queue_idx;
  cnt_t    [NUM_QUEUES-1:0]            ld_kill_cnt;
  cnt_t    [NUM_QUEUES-1:0]            st_kill_cnt;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    localparam int PORTS = Q_PORTS[q];
    localparam int PORT0 = Q_PORT0[q];

    logic    [PORTS-1:0][IQ_MAX-1:0] grant;
    logic    [PORTS-1:0]             q_pick_valid;
    pkt_t    [PORTS-1:0]             q_pick_pkt;
    iq_idx_t [PORTS-1:0]             q_pick_idx;
    logic    [PORTS-1:0]             q_kept;

    logic      [WIDTH-1:0]           ds_valid;
    port_t     [WIDTH-1:0]           ds_port;
    op_class_e [WIDTH-1:0]           ds_cls;
    psrc_t     [WIDTH-1:0][NSRC-1:0] ds_src;
    port_t     [WIDTH-1:0]           h_port;
    op_class_e [WIDTH-1:0]           h_cls;
    psrc_t     [WIDTH-1:0][NSRC-1:0] h_src;
    logic      [WIDTH-1:0][NSRC-1:0] h_ok;
    shadow_t   [WIDTH-1:0][NSRC-1:0] h_mask;
    logic      [WIDTH-1:0][NSRC-1:0] h_prod_valid;
    logic      [WIDTH-1:0][NSRC-1:0] h_prod_b;
    iq_idx_t   [WIDTH-1:0][NSRC-1:0] h_prod_idx;
    psrc_t     [WIDTH-1:0]           h_dst;
    logic      [WIDTH-1:0]           h_ckpt_valid;
    ckpt_id_t  [WIDTH-1:0]           h_ckpt;

    if (HAS_STD && q == Q_STD) begin : g_data
      // -----------------------------------------------------------------------
      // Store data lanes, held like the group
      // -----------------------------------------------------------------------
      // Slot s of this queue is the data half of slot s, so the thread,
      // sequence number, kill compare and slot order are those of the group.
      logic    [WIDTH-1:0] std_ok;
      shadow_t [WIDTH-1:0] std_mask;
      psrc_t   [WIDTH-1:0] std_src_q;
      logic    [WIDTH-1:0] std_ok_q;
      shadow_t [WIDTH-1:0] std_mask_q;
      logic    [WIDTH-1:0] std_prod_valid_q;
      logic    [WIDTH-1:0] std_prod_b_q;
      iq_idx_t [WIDTH-1:0] std_prod_idx_q;

      if (STD_LANES != WIDTH) begin : g_lanes_check
        $error("sf_iq: %0d store data lanes for %0d slots", STD_LANES, WIDTH);
      end

      always_comb begin
        for (int s = 0; s < WIDTH; s++) begin
          std_ok[s]   = !iq_ds.std_src[s].valid ||
                        (iq_ds.std_src_ready[s] && !(|(iq_ds.std_src_shadow[s] & sched.cancel_mask)));
          std_mask[s] = (iq_ds.std_src[s].valid && std_ok[s]) ?
                        (iq_ds.std_src_shadow[s] & ~sched.clear_mask) : '0;
        end
      end

      always_ff @(posedge clk) begin
        std_src_q        <= iq_ds.std_src;
        std_ok_q         <= std_ok;
        std_mask_q       <= std_mask;
        std_prod_valid_q <= iq_ds.std_src_prod_valid;
        std_prod_b_q     <= iq_ds.std_src_prod_b;
        std_prod_idx_q   <= iq_ds.std_src_prod_idx;
      end

      always_comb begin
        for (int s = 0; s < WIDTH; s++) begin
          ds_valid[s]        = iq_ds.std_valid[s];
          ds_port[s]         = port_t'(P_STD);
          ds_cls[s]          = OC_STD;
          ds_src[s]          = '0;
          ds_src[s][0]       = iq_ds.std_src[s];
          h_port[s]          = port_t'(P_STD);
          h_cls[s]           = OC_STD;
          h_src[s]           = '0;
          h_ok[s]            = '1;
          h_mask[s]          = '0;
          h_prod_valid[s]    = '0;
          h_prod_b[s]        = '0;
          h_prod_idx[s]      = '0;
          h_src[s][0]        = std_src_q[s];
          h_ok[s][0]         = std_ok_q[s];
          h_mask[s][0]       = std_mask_q[s];
          h_prod_valid[s][0] = std_prod_valid_q[s];
          h_prod_b[s][0]     = std_prod_b_q[s];
          h_prod_idx[s][0]   = std_prod_idx_q[s];
          h_dst[s]           = '0;
          h_ckpt_valid[s]    = 1'b0;
          h_ckpt[s]          = '0;
        end
      end
    end else begin : g_first
      always_comb begin
        for (int s = 0; s < WIDTH; s++) begin
          ds_valid[s] = iq_ds.valid[s] && (iq_ds.queue[s] == queue_t'(q));
        end
      end

      assign ds_port      = iq_ds.port;
      assign ds_cls       = iq_ds.cls;
      assign ds_src       = iq_ds.src;
      assign h_port       = held_port_q;
      assign h_cls        = held_cls_q;
      assign h_src        = held_src_q;
      assign h_ok         = held_ok_q;
      assign h_mask       = held_mask_q;
      assign h_prod_valid = held_prod_valid_q;
      assign h_prod_b     = held_prod_b_q;
      assign h_prod_idx   = held_prod_idx_q;
      assign h_dst        = held_dst_q;
      assign h_ckpt_valid = held_ckpt_valid_q;
      assign h_ckpt       = held_ckpt_q;
    end

    sf_iq_queue #(
        .Q       (q),
        .NUM_ALU (NUM_ALU),
        .ALU_IN_B(ALU_IN_B)
    ) u_queue (
        .clk              (clk),
        .rst_n            (rst_n),
        .ds_valid         (ds_valid),
        .ds_port          (ds_port),
        .ds_tid           (iq_ds.tid),
        .ds_cls           (ds_cls),
        .ds_src           (ds_src),
        .ds_killed        (slot_killed),
        .slot_before      (slot_before),
        .ds_idx           (queue_idx[q]),
        .held_port        (h_port),
        .held_tid         (held_tid_q),
        .held_seq         (held_seq_q),
        .held_rob         (held_rob_q),
        .held_cls         (h_cls),
        .held_func        (held_func_q),
        .held_src         (h_src),
        .held_ok          (h_ok),
        .held_mask        (h_mask),
        .held_prod_valid  (h_prod_valid),
        .held_prod_b      (h_prod_b),
        .held_prod_idx    (h_prod_idx),
        .held_dst         (h_dst),
        .held_ckpt_valid  (h_ckpt_valid),
        .held_ckpt        (h_ckpt),
        .alu_grant        (alu_grant),
        .alu_shadow       (alu_shadow),
        .alu_drop         (alu_drop_q),
        .wk_valid         (sched.wk_valid),
        .wk_tag           (sched.wk_tag),
        .wk_shadow        (sched.wk_shadow),
        .cancel_mask      (sched.cancel_mask),
        .clear_mask       (sched.clear_mask),
        .ld_done          (sched.ld_done),
        .ld_replay        (sched.ld_replay),
        .slot_now         (sched.slot_now),
        .div_acc          (sched.div_acc),
        .div_rej          (sched.div_rej),
        .fdiv_acc         (sched.fdiv_acc),
        .fdiv_rej         (sched.fdiv_rej),
        .block            (sched.block),
        .fence            (ctl.fence),
        .kill_valid       (kill.valid),
        .kill_seq         (kill.seq),
        .iss_left         (iss_left[PORT0+:PORTS]),
        .iss_idx          (iss_idx_q[PORT0+:PORTS]),
        .grant            (grant),
        .pick_valid       (q_pick_valid),
        .pick_pkt         (q_pick_pkt),
        .pick_idx         (q_pick_idx),
        .kept             (q_kept),
        .occ              (iq_ds.occ[q]),
        .free_cnt         (iq_ds.free_cnt[q]),
        .ld_kill_cnt      (ld_kill_cnt[q]),
        .st_kill_cnt      (st_kill_cnt[q])
    );

    assign pick_valid[PORT0+:PORTS] = q_pick_valid;
    assign pick_pkt[PORT0+:PORTS]   = q_pick_pkt;
    assign pick_idx[PORT0+:PORTS]   = q_pick_idx;
    assign kept[PORT0+:PORTS]       = q_kept;

    if (q == Q_INT_A) begin : g_alu_a
      assign alu_grant[PORTS-1:0] = grant;
    end else if (q == Q_INT_B) begin : g_alu_b
      assign alu_grant[PORTS_A+:PORTS] = grant;
    end
  end

  always_comb begin
    for (int s = 0; s < WIDTH; s++) iq_ds.idx[s] = queue_idx[iq_ds.queue[s]][s];
  end

  // ---------------------------------------------------------------------------
  // Credits of killed loads and stores
  // ---------------------------------------------------------------------------
  // A kill can free a whole queue of loads, more than the return lanes carry
  // in one cycle, so the returns drain from a pending count.
  cnt_t ld_pend_q;
  cnt_t st_pend_q;
  ret_t ld_ret_q;
  ret_t st_ret_q;
  cnt_t ld_total;
  cnt_t st_total;
  ret_t ld_ret_d;
  ret_t st_ret_d;

  always_comb begin
    ld_total = ld_pend_q;
    st_total = st_pend_q;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      ld_total += ld_kill_cnt[q];
      st_total += st_kill_cnt[q];
    end
    ld_ret_d = (ld_total > cnt_t'(RET_MAX)) ? ret_t'(RET_MAX) : ret_t'(ld_total);
    st_ret_d = (st_total > cnt_t'(RET_MAX)) ? ret_t'(RET_MAX) : ret_t'(st_total);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ld_pend_q <= '0;
      st_pend_q <= '0;
      ld_ret_q  <= '0;
      st_ret_q  <= '0;
    end else begin
      ld_pend_q <= ld_total - cnt_t'(ld_ret_d);
      st_pend_q <= st_total - cnt_t'(st_ret_d);
      ld_ret_q  <= ld_ret_d;
      st_ret_q  <= st_ret_d;
    end
  end

  assign iq_ds.ld_credit_ret = ld_ret_q;
  assign iq_ds.st_credit_ret = st_ret_q;

  // ---------------------------------------------------------------------------
  // Port status
  // ---------------------------------------------------------------------------
  lat_t [NUM_PORTS-1:0] flight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pick_valid[p]) flight_q[p] <= lat_t'(FLIGHT[p]);
        else if (flight_q[p] != '0) flight_q[p] <= flight_q[p] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      stat.port_busy[p] = iss_valid_q[p] || kept[p] || (flight_q[p] != '0);
    end
  end

endmodule
