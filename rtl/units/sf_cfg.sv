// =============================================================================
// sf_cfg.sv : configuration registers, thread control and status
// =============================================================================

module sf_cfg
  import sf_build_pkg::*, sf_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           sf_ctl_if.cfg                    ctl,
           sf_stat_if.cfg                   stat,
           sf_thr_if.cfg                    thr,
    input  logic          [NUM_THREADS-1:0] park_req,
    output logic          [NUM_THREADS-1:0] park_ack,
    input  logic          [NUM_THREADS-1:0] offline_req,
    output logic          [NUM_THREADS-1:0] offline_ack,
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic          [           11:0] paddr,
    input  logic          [           31:0] pwdata,
    input  logic          [            3:0] pstrb,
    input  logic          [            2:0] pprot,
    output logic          [           31:0] prdata,
    output logic                            pready,
    output logic                            pslverr,
    output logic                            cfg_irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [31:0] BLOCK_ID        = 32'h5346_534D;

  localparam logic [2:0]  REGION_GLOBAL   = 3'd0;
  localparam logic [2:0]  REGION_SHADOW   = 3'd1;
  localparam logic [2:0]  REGION_LIVE     = 3'd2;
  localparam logic [2:0]  REGION_OCC      = 3'd3;
  localparam logic [2:0]  REGION_COUNTER  = 3'd4;

  localparam logic [5:0]  W_ID            = 6'h00;
  localparam logic [5:0]  W_VERSION       = 6'h01;
  localparam logic [5:0]  W_MODE          = 6'h02;
  localparam logic [5:0]  W_CTRL          = 6'h03;
  localparam logic [5:0]  W_DRAIN_BOUND   = 6'h04;
  localparam logic [5:0]  W_STATUS        = 6'h05;
  localparam logic [5:0]  W_ERROR         = 6'h06;
  localparam logic [5:0]  W_IRQ_STATUS    = 6'h07;
  localparam logic [5:0]  W_IRQ_ENABLE    = 6'h08;
  localparam logic [5:0]  W_THREAD_STATE  = 6'h09;
  localparam logic [5:0]  W_APPLY         = 6'h0A;
  localparam logic [5:0]  W_FENCE         = 6'h0B;
  localparam logic [5:0]  W_FENCE_STATE   = 6'h0C;
  localparam logic [5:0]  W_REPLAY_THRESH = 6'h0D;
  localparam logic [5:0]  W_WEIGHT        = 6'h0E;
  localparam logic [5:0]  W_STARVE_BOUND  = 6'h0F;
  localparam logic [5:0]  W_WEIGHT_LIVE   = 6'h10;
  localparam logic [5:0]  W_STARVE_LIVE   = 6'h11;
  localparam logic [5:0]  W_THREAD_REQ    = 6'h12;
  localparam logic [5:0]  W_FREE_IREG     = 6'h13;
  localparam logic [5:0]  W_FREE_FREG     = 6'h14;
  // verilog_format: on

  // verilog_format: off
  // error bits
  localparam int ERR_W             = 10;
  localparam int ERR_ADDR          = 0;
  localparam int ERR_READ_ONLY     = 1;
  localparam int ERR_MODE          = 2;
  localparam int ERR_BUSY          = 3;
  localparam int ERR_FENCE         = 4;
  localparam int ERR_RESERVE_LIMIT = 5;
  localparam int ERR_RESERVE_POOL  = 6;
  localparam int ERR_LIMIT_POOL    = 8;

  localparam int         BOUND_W             = 16;
  localparam int         FENCE_SETTLE        = 3;
  localparam logic [7:0] REPLAY_THRESH_RESET = 8'd64;
  // verilog_format: on

  typedef struct packed {
    logic       mapped;
    logic       writable;
    logic [2:0] region;
    logic [5:0] word;
    logic [1:0] thread;
    logic       upper;
    logic [3:0] res;
    logic [4:0] index;
  } target_t;

  // A port can be fenced only when its sibling runs every class it runs.
  function automatic logic [NUM_PORTS-1:0] fenceable_ports();
    logic [NUM_PORTS-1:0] ports;
    ports = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (PORT_SIBLING[p] >= 0) begin
        ports[p] = (PORT_CLASSES[p] & ~PORT_CLASSES[PORT_SIBLING[p]]) == '0;
      end
    end
    return ports;
  endfunction

  localparam logic [NUM_PORTS-1:0] FENCEABLE = fenceable_ports();

  function automatic logic fence_allowed(logic [NUM_PORTS-1:0] fence);
    logic allowed;
    allowed = (fence & ~FENCEABLE) == '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (PORT_SIBLING[p] >= 0 && fence[p] && fence[PORT_SIBLING[p]]) allowed = 1'b0;
    end
    return allowed;
  endfunction

  function automatic logic mode_supported(logic [31:0] value);
    return (value == 32'd1) || (value == 32'd2 && NUM_THREADS >= 2) ||
           (value == 32'd4 && NUM_THREADS >= 4);
  endfunction

  // Decodes everything but the counter index, which the counter block owns.
  function automatic target_t decode(logic [11:0] addr);
    target_t target;
    target        = '0;
    target.region = addr[11:9];
    target.word   = addr[7:2];
    target.thread = addr[8:7];
    target.upper  = addr[6];
    target.res    = addr[5:2];
    target.index  = addr[6:2];
    unique case (target.region)
      REGION_GLOBAL: begin
        target.mapped = !addr[8] && target.word <= W_FREE_FREG;
        target.writable = target.word inside {W_MODE, W_CTRL, W_DRAIN_BOUND, W_ERROR,
                                              W_IRQ_STATUS, W_IRQ_ENABLE, W_APPLY, W_FENCE,
                                              W_REPLAY_THRESH, W_WEIGHT, W_STARVE_BOUND};
      end
      REGION_SHADOW: begin
        target.mapped   = int'(target.thread) < NUM_THREADS && int'(target.res) < NUM_RES;
        target.writable = 1'b1;
      end
      REGION_LIVE: begin
        target.mapped = int'(target.thread) < NUM_THREADS && int'(target.res) < NUM_RES;
      end
      REGION_OCC: begin
        target.mapped = int'(target.thread) < NUM_THREADS && int'(target.res) < NUM_RES &&
                        !target.upper;
      end
      REGION_COUNTER: begin
        target.mapped = int'(target.thread) < NUM_THREADS;
      end
      default: target.mapped = 1'b0;
    endcase
    if (addr[1:0] != 2'b00) target.mapped = 1'b0;
    return target;
  endfunction

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] park_req_q;
  logic [NUM_THREADS-1:0] offline_req_q;
  logic [  NUM_PORTS-1:0] port_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_req_q    <= '0;
      offline_req_q <= '0;
      port_busy_q   <= '0;
    end else begin
      park_req_q    <= park_req;
      offline_req_q <= offline_req;
      port_busy_q   <= stat.port_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  logic [            2:0] mode_q;
  logic                   flush_mode_q;
  logic [    BOUND_W-1:0] drain_bound_q;
  logic [      ERR_W-1:0] error_q;
  logic                   done_q;
  logic [            1:0] irq_enable_q;
  logic [  NUM_PORTS-1:0] fence_q;
  logic [            7:0] replay_thresh_q;
  logic                   mode_pending_q;
  logic                   fence_pending_q;
  logic [            1:0] fence_settle_q;
  logic                   irq_q;
  logic [NUM_THREADS-1:0] offline_ack_q;
  logic                   busy;

  assign busy = mode_pending_q || fence_pending_q;

  // ---------------------------------------------------------------------------
  // Room for a thread to come online
  // ---------------------------------------------------------------------------
  // A thread comes online only while every thread holds no more than its
  // limits in force. The limits of the active threads fit the pools, so the
  // new thread then finds its reserves free, and its change waits until the
  // others have drained their excess after a lowered limit.
  logic room_q;
  logic room;

  always_comb begin
    room = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        if (stat.occ[t][r] > ctl.limit[t][r]) room = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) room_q <= 1'b0;
    else room_q <= room;
  end

  // ---------------------------------------------------------------------------
  // Thread machines
  // ---------------------------------------------------------------------------
  thread_state_e [NUM_THREADS-1:0] thread_state;
  logic          [NUM_THREADS-1:0] thread_init;
  logic          [NUM_THREADS-1:0] thread_stable;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    // Reset itself clears thread 0, so it starts ACTIVE with no init pulse.
    sf_cfg_thread #(
        .BOUND_W     (BOUND_W),
        .RESET_ACTIVE(t == 0)
    ) u_thread (
        .clk         (clk),
        .rst_n       (rst_n),
        .mode_allows (3'(t) < mode_q),
        .room        (room_q),
        .park_req    (park_req_q[t]),
        .offline_req (offline_req_q[t]),
        .flush_mode  (flush_mode_q),
        .drain_bound (drain_bound_q),
        .idle        (thr.idle[t]),
        .flush_ack   (thr.flush_ack[t]),
        .release_done(thr.release_done[t]),
        .flush_req   (thr.flush_req[t]),
        .flush_report(thr.flush_report[t]),
        .release_req (thr.release_req[t]),
        .state       (thread_state[t]),
        .init        (thread_init[t]),
        .stable      (thread_stable[t])
    );
  end

  // The park acknowledge follows the thread state without a register stage,
  // so it falls in the cycle the thread turns active and in_ready can rise.
  logic [NUM_THREADS-1:0] parked;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_parked
    assign parked[t] = thread_state[t] == TS_PARKED;
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  target_t                        bus_target;
  logic                           write_fire;
  logic    [           11:2]      write_addr;
  logic    [           15:0]      write_data;
  logic    [      ERR_W-1:0]      write_ones;
  logic    [      ERR_W-1:0]      done_errors;
  logic    [            2:0]      write_region;
  logic    [            5:0]      write_word;
  logic                           global_write;
  logic    [           31:0]      view;
  logic    [           31:0]      merged;
  logic    [      ERR_W-1:0]      refuse;
  logic    [            4:0]      apply_fail;
  logic    [  NUM_THREADS:0]      mode_reserve_fail;
  logic    [  NUM_THREADS:0]      mode_limit_fail;
  cnt_t                           limit_view;
  logic    [NUM_THREADS-1:0][3:0] shadow_weight;
  logic    [            5:0]      shadow_starve;
  logic                           counter_mapped;
  logic    [           31:0]      counter_view;
  logic                           apply;
  logic                           apb_ready;
  logic                           apb_error;

  assign bus_target   = decode(paddr);
  assign write_region = write_addr[11:9];
  assign write_word   = write_addr[7:2];
  assign global_write = write_fire && write_region == REGION_GLOBAL;
  assign apply        = global_write && write_word == W_APPLY && write_data[0];

  sf_cfg_limits u_limits (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_valid         (write_fire && write_region == REGION_SHADOW),
      .wr_thread        (write_addr[8:7]),
      .wr_reserve       (write_addr[6]),
      .wr_res           (write_addr[5:2]),
      .wr_value         (write_data[CNT_W-1:0]),
      .wr_weight_valid  (global_write && write_word == W_WEIGHT),
      .wr_weight        (write_data[4*NUM_THREADS-1:0]),
      .wr_starve_valid  (global_write && write_word == W_STARVE_BOUND),
      .wr_starve        (write_data[5:0]),
      .apply            (apply),
      .mode             (mode_q),
      .apply_fail       (apply_fail),
      .mode_reserve_fail(mode_reserve_fail),
      .mode_limit_fail  (mode_limit_fail),
      .rd_live          (bus_target.region == REGION_LIVE),
      .rd_thread        (bus_target.thread),
      .rd_reserve       (bus_target.upper),
      .rd_res           (bus_target.res),
      .rd_value         (limit_view),
      .shadow_weight    (shadow_weight),
      .shadow_starve    (shadow_starve),
      .limit            (ctl.limit),
      .reserve          (ctl.reserve),
      .weight           (ctl.weight),
      .starve_bound     (ctl.starve_bound)
  );

  sf_cfg_counters u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .renamed      (stat.renamed),
      .retired      (stat.retired),
      .replayed     (stat.replayed),
      .stall        (stat.stall),
      .ckpt_fallback(stat.ckpt_fallback),
      .rd_thread    (bus_target.thread),
      .rd_index     (bus_target.index),
      .rd_mapped    (counter_mapped),
      .rd_value     (counter_view)
  );

  // ---------------------------------------------------------------------------
  // Read view of the addressed register
  // ---------------------------------------------------------------------------
  always_comb begin
    view = '0;
    unique case (bus_target.region)
      REGION_GLOBAL: begin
        unique case (bus_target.word)
          W_ID:            view = BLOCK_ID;
          W_VERSION: begin
            view[3:0]   = 4'(NUM_THREADS);
            view[7:4]   = 4'(WIDTH);
            view[15:8]  = 8'(CKPTS);
            view[23:16] = 8'(NUM_PORTS);
            view[24]    = EDGE_BUILD;
          end
          W_MODE:          view[2:0] = mode_q;
          W_CTRL:          view[0] = flush_mode_q;
          W_DRAIN_BOUND:   view[BOUND_W-1:0] = drain_bound_q;
          W_STATUS:        view[2:0] = {fence_pending_q, mode_pending_q, busy};
          W_ERROR:         view[ERR_W-1:0] = error_q;
          W_IRQ_STATUS:    view[1:0] = {|error_q, done_q};
          W_IRQ_ENABLE:    view[1:0] = irq_enable_q;
          W_THREAD_STATE: begin
            for (int t = 0; t < NUM_THREADS; t++) view[4*t+:3] = thread_state[t];
          end
          W_FENCE:         view[NUM_PORTS-1:0] = fence_q;
          W_FENCE_STATE: begin
            view[NUM_PORTS-1:0] = fence_q & ~port_busy_q;
            view[16+:NUM_PORTS] = port_busy_q;
          end
          W_REPLAY_THRESH: view[7:0] = replay_thresh_q;
          W_WEIGHT:        view[4*NUM_THREADS-1:0] = shadow_weight;
          W_STARVE_BOUND:  view[5:0] = shadow_starve;
          W_WEIGHT_LIVE:   view[4*NUM_THREADS-1:0] = ctl.weight;
          W_STARVE_LIVE:   view[5:0] = ctl.starve_bound;
          W_THREAD_REQ: begin
            view[0+:NUM_THREADS]  = park_req_q;
            view[8+:NUM_THREADS]  = parked;
            view[16+:NUM_THREADS] = offline_req_q;
            view[24+:NUM_THREADS] = offline_ack_q;
          end
          W_FREE_IREG:     view[CNT_W-1:0] = stat.int_free;
          W_FREE_FREG:     view[CNT_W-1:0] = stat.fp_free;
          default:         view = '0;
        endcase
      end
      REGION_SHADOW, REGION_LIVE: begin
        view[CNT_W-1:0] = limit_view;
      end
      REGION_OCC: begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          for (int r = 0; r < NUM_RES; r++) begin
            if (bus_target.thread == 2'(t) && bus_target.res == 4'(r)) begin
              view[CNT_W-1:0] = stat.occ[t][r];
            end
          end
        end
      end
      REGION_COUNTER: view = counter_view;
      default:        view = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Refusals
  // ---------------------------------------------------------------------------
  always_comb begin
    logic mapped;
    mapped = bus_target.mapped && (bus_target.region != REGION_COUNTER || counter_mapped);
    refuse = '0;
    if (!mapped) begin
      refuse[ERR_ADDR] = 1'b1;
    end else if (pwrite && !bus_target.writable) begin
      refuse[ERR_READ_ONLY] = 1'b1;
    end else if (pwrite && bus_target.region == REGION_GLOBAL) begin
      unique case (bus_target.word)
        W_MODE: begin
          refuse[ERR_BUSY] = busy;
          if (!mode_supported(merged)) refuse[ERR_MODE] = 1'b1;
          for (int m = 1; m <= NUM_THREADS; m++) begin
            if (mode_supported(merged) && merged == 32'(m)) begin
              refuse[ERR_RESERVE_POOL] = mode_reserve_fail[m];
              refuse[ERR_LIMIT_POOL]   = mode_limit_fail[m];
            end
          end
        end
        W_FENCE: begin
          refuse[ERR_BUSY]  = busy;
          refuse[ERR_FENCE] = !fence_allowed(merged[NUM_PORTS-1:0]);
        end
        W_APPLY: begin
          if (merged[0]) begin
            refuse[ERR_BUSY]                             = busy;
            refuse[ERR_RESERVE_LIMIT+:$bits(apply_fail)] = apply_fail;
          end
        end
        default: refuse = '0;
      endcase
    end
  end

  sf_cfg_apb #(
      .ERR_W(ERR_W)
  ) u_apb (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr[11:2]),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .prdata     (prdata),
      .pready     (apb_ready),
      .pslverr    (apb_error),
      .view       (view),
      .refuse     (refuse),
      .merged     (merged),
      .write_fire (write_fire),
      .write_addr (write_addr),
      .write_data (write_data),
      .write_ones (write_ones),
      .done_errors(done_errors)
  );

  // ---------------------------------------------------------------------------
  // Register writes and change tracking
  // ---------------------------------------------------------------------------
  logic mode_done;
  logic fence_done;

  assign mode_done = mode_pending_q && (&thread_stable);
  assign fence_done   = fence_pending_q && fence_settle_q == 2'(FENCE_SETTLE) &&
                        (fence_q & port_busy_q) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q          <= 3'd1;
      flush_mode_q    <= 1'b0;
      drain_bound_q   <= BOUND_W'(DRAIN_BOUND_RESET);
      error_q         <= '0;
      done_q          <= 1'b0;
      irq_enable_q    <= '0;
      fence_q         <= '0;
      replay_thresh_q <= REPLAY_THRESH_RESET;
      mode_pending_q  <= 1'b0;
      fence_pending_q <= 1'b0;
      fence_settle_q  <= '0;
      irq_q           <= 1'b0;
      offline_ack_q   <= '0;
    end else begin
      // writes
      if (global_write) begin
        unique case (write_word)
          W_MODE: begin
            mode_q         <= write_data[2:0];
            mode_pending_q <= 1'b1;
          end
          W_CTRL:          flush_mode_q <= write_data[0];
          W_DRAIN_BOUND:   drain_bound_q <= write_data[BOUND_W-1:0];
          W_IRQ_ENABLE:    irq_enable_q <= write_data[1:0];
          W_FENCE: begin
            fence_q         <= write_data[NUM_PORTS-1:0];
            fence_pending_q <= 1'b1;
            fence_settle_q  <= '0;
          end
          W_REPLAY_THRESH: replay_thresh_q <= write_data[7:0];
          default:         ;
        endcase
      end

      // change completion
      if (mode_done) mode_pending_q <= 1'b0;
      if (fence_pending_q && fence_settle_q != 2'(FENCE_SETTLE)) begin
        fence_settle_q <= fence_settle_q + 1'b1;
      end
      if (fence_done) fence_pending_q <= 1'b0;

      // sticky status, a new event wins over a clear in the same cycle
      if (global_write && write_word == W_ERROR) begin
        error_q <= (error_q & ~write_ones) | done_errors;
      end else begin
        error_q <= error_q | done_errors;
      end
      if (mode_done || fence_done || apply) begin
        done_q <= 1'b1;
      end else if (global_write && write_word == W_IRQ_STATUS && write_ones[0]) begin
        done_q <= 1'b0;
      end

      irq_q <= (done_q && irq_enable_q[0]) || ((|error_q) && irq_enable_q[1]);

      // offline acknowledge
      for (int t = 0; t < NUM_THREADS; t++) begin
        offline_ack_q[t] <= thread_state[t] == TS_OFFLINE && !thread_init[t] && offline_req_q[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ctl.state         = thread_state;
  assign ctl.init          = thread_init;
  assign ctl.fence         = fence_q;
  assign ctl.replay_thresh = replay_thresh_q;

  // Gated by rst_n, because the flops still hold their old values in the
  // first reset cycle. A write whose access phase falls there is not done,
  // because the reset of the registers takes priority.
  assign pready            = apb_ready && rst_n;
  assign pslverr           = apb_error && rst_n;
  assign park_ack          = parked & {NUM_THREADS{rst_n}};
  assign offline_ack       = offline_ack_q & {NUM_THREADS{rst_n}};
  assign cfg_irq           = irq_q && rst_n;

endmodule
