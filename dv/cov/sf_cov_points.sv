// =============================================================================
// sf_cov_points.sv : test plan cover points at the engine ports
// =============================================================================

module sf_cov_points
  import sf_build_pkg::*, sf_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,

  input logic [NUM_PORTS-1:0]                 is_valid,
  input pkt_t [NUM_PORTS-1:0]                 is_pkt,
  input logic [NUM_THREADS-1:0]               kill_valid,
  input seq_t [NUM_THREADS-1:0]               kill_seq,
  input shadow_t                              skill_mask,

  input logic     [NUM_LD_PORTS-1:0]          ld_resp_valid,
  input ld_resp_e [NUM_LD_PORTS-1:0]          ld_resp_kind,
  input logic                                 div_acc,
  input lat_t                                 div_acc_lat,
  input logic                                 div_rej,
  input logic                                 fdiv_acc,
  input lat_t                                 fdiv_acc_lat,
  input logic                                 fdiv_rej,

  input logic     [NUM_BR_PORTS-1:0]          br_valid,
  input tid_t     [NUM_BR_PORTS-1:0]          br_tid,
  input seq_t     [NUM_BR_PORTS-1:0]          br_seq,
  input logic     [NUM_BR_PORTS-1:0]          br_ckpt_valid,
  input logic     [NUM_BR_PORTS-1:0]          br_mispredict,

  input logic    [WIDTH-1:0]                  rt_valid,
  input retire_t [WIDTH-1:0]                  rt,
  input logic       [NUM_THREADS-1:0]         trap_valid,
  input trap_kind_e [NUM_THREADS-1:0]         trap_kind,

  input logic [NUM_THREADS-1:0]               park_req,
  input logic [NUM_THREADS-1:0]               park_ack,
  input logic [NUM_THREADS-1:0]               offline_req,
  input logic [NUM_THREADS-1:0]               offline_ack,
  input logic [NUM_THREADS-1:0]               irq_ack,
  input cnt_t                                 int_free,

  input logic                                 psel,
  input logic                                 penable,
  input logic                                 pwrite,
  input logic [11:0]                          paddr,
  input logic [31:0]                          pwdata,
  input logic [3:0]                           pstrb,
  input logic [31:0]                          prdata,
  input logic                                 pready,
  input logic                                 pslverr
);

  // Reference model query
  import "DPI-C" function int sfm_moves_across_mispredict(int tid);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] MODE_ADDR        = 12'h008;
  localparam logic [11:0] CTRL_ADDR        = 12'h00C;
  localparam logic [11:0] DRAIN_BOUND_ADDR = 12'h010;
  localparam logic [11:0] ERROR_ADDR       = 12'h018;
  localparam logic [11:0] APPLY_ADDR       = 12'h028;
  localparam logic [11:0] FENCE_ADDR       = 12'h02C;
  localparam logic [2:0]  SHADOW_BLOCK     = 3'b001;
  localparam logic [2:0]  COUNTER_BLOCK    = 3'b100;

  localparam int ERR_ADDR          = 0;
  localparam int ERR_READ_ONLY     = 1;
  localparam int ERR_MODE          = 2;
  localparam int ERR_BUSY          = 3;
  localparam int ERR_FENCE         = 4;
  localparam int ERR_RESERVE_LIMIT = 5;
  localparam int ERR_RESERVE_POOL  = 6;
  localparam int ERR_FLOOR         = 7;
  localparam int ERR_LIMIT_POOL    = 8;
  localparam int ERR_RANGE         = 9;
  localparam int ERR_BITS          = 10;

  localparam int STALL_REASONS     = 12;
  localparam int COUNTER_STALL     = 16;
  localparam int COUNTER_NO_CKPT   = 3;
  localparam int COUNTER_REPLAYED  = 2;

  localparam logic [NUM_PORTS-1:0] FENCE_PORTS = EDGE_BUILD ? NUM_PORTS'('h016) :
                                                              NUM_PORTS'('h12C);
  localparam int MODE_W = 3;

  // ---------------------------------------------------------------------------
  // APB transfers
  // ---------------------------------------------------------------------------
  logic        access;
  logic        write_ok;
  logic        write_refused;
  logic        read_ok;
  logic [31:0] byte_mask;
  logic [2:0]  block;
  logic [1:0]  block_thread;
  logic [4:0]  block_index;

  assign access        = psel && penable && pready;
  assign write_ok      = access && pwrite && !pslverr;
  assign write_refused = access && pwrite && pslverr;
  assign read_ok       = access && !pwrite && !pslverr;
  assign byte_mask     = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign block         = paddr[11:9];
  assign block_thread  = paddr[8:7];
  assign block_index   = paddr[6:2];

  // ---------------------------------------------------------------------------
  // Register mirrors
  // ---------------------------------------------------------------------------
  logic [MODE_W-1:0]       mode_q;
  logic [MODE_W-1:0]       mode_next;
  logic                    flush_policy_q;
  logic [15:0]             drain_bound_q;
  logic [NUM_PORTS-1:0]    fence_q;
  logic [NUM_PORTS-1:0]    fence_next;
  cnt_t [NUM_THREADS-1:0]  ckpt_shadow_q;
  cnt_t [NUM_THREADS-1:0]  ckpt_live_q;
  logic                    apply_ok;

  assign mode_next  = MODE_W'((pwdata & byte_mask) | (32'(mode_q) & ~byte_mask));
  assign fence_next = NUM_PORTS'((pwdata & byte_mask) | (32'(fence_q) & ~byte_mask));
  assign apply_ok   = write_ok && paddr == APPLY_ADDR && pstrb[0] && pwdata[0];

  function automatic logic fence_rise(int port);
    if (port < 0 || port >= NUM_PORTS || !FENCE_PORTS[port]) return 1'b0;
    return write_ok && paddr == FENCE_ADDR && fence_next[port] && !fence_q[port];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q         <= MODE_W'(1);
      flush_policy_q <= 1'b0;
      drain_bound_q  <= 16'(DRAIN_BOUND_RESET);
      fence_q        <= '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        ckpt_shadow_q[t] <= cnt_t'(CKPTS);
        ckpt_live_q[t]   <= cnt_t'(CKPTS);
      end
    end else if (write_ok) begin
      if (paddr == MODE_ADDR) mode_q <= mode_next;
      if (paddr == CTRL_ADDR && pstrb[0]) flush_policy_q <= pwdata[0];
      if (paddr == DRAIN_BOUND_ADDR)
        drain_bound_q <= 16'((pwdata & byte_mask) | (32'(drain_bound_q) & ~byte_mask));
      if (paddr == FENCE_ADDR) fence_q <= fence_next;
      if (block == SHADOW_BLOCK && 32'(block_thread) < NUM_THREADS &&
          block_index == 5'(RES_CKPT))
        ckpt_shadow_q[block_thread] <=
            cnt_t'((pwdata & byte_mask) | (32'(ckpt_shadow_q[block_thread]) & ~byte_mask));
      if (apply_ok) ckpt_live_q <= ckpt_shadow_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Refused writes by ERROR bit
  // ---------------------------------------------------------------------------
  // A bit counts once a read of ERROR shows it newly set, and is charged to
  // the kinds of write refused since the previous read.
  logic [ERR_BITS-1:0] error_seen_q;
  logic [ERR_BITS-1:0] error_new;
  logic                refused_mode_q;
  logic                refused_fence_q;
  logic                refused_apply_q;
  logic                error_read;

  assign error_read = read_ok && paddr == ERROR_ADDR;
  assign error_new  = error_read ? prdata[ERR_BITS-1:0] & ~error_seen_q : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_seen_q    <= '0;
      refused_mode_q  <= 1'b0;
      refused_fence_q <= 1'b0;
      refused_apply_q <= 1'b0;
    end else begin
      if (error_read) begin
        error_seen_q    <= prdata[ERR_BITS-1:0];
        refused_mode_q  <= 1'b0;
        refused_fence_q <= 1'b0;
        refused_apply_q <= 1'b0;
      end else if (write_ok && paddr == ERROR_ADDR) begin
        error_seen_q <= error_seen_q & ~ERR_BITS'(pwdata & byte_mask);
      end
      if (write_refused && paddr == MODE_ADDR) refused_mode_q <= 1'b1;
      if (write_refused && paddr == FENCE_ADDR) refused_fence_q <= 1'b1;
      if (write_refused && paddr == APPLY_ADDR) refused_apply_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters read through APB
  // ---------------------------------------------------------------------------
  logic [STALL_REASONS:1] stall_read;
  logic                   no_ckpt_read;
  logic                   replayed_read;
  logic                   all_threads_held;

  always_comb begin
    stall_read    = '0;
    no_ckpt_read  = 1'b0;
    replayed_read = 1'b0;
    if (read_ok && block == COUNTER_BLOCK && 32'(block_thread) < NUM_THREADS && prdata != '0) begin
      for (int s = 1; s <= STALL_REASONS; s++)
        if (block_index == 5'(COUNTER_STALL + s)) stall_read[s] = 1'b1;
      no_ckpt_read  = block_index == 5'(COUNTER_NO_CKPT);
      replayed_read = block_index == 5'(COUNTER_REPLAYED);
    end
  end

  // Every thread online or parked, so each holds its committed registers
  assign all_threads_held = 32'(mode_q) == NUM_THREADS && offline_req == '0 &&
                            offline_ack == '0;

  // ---------------------------------------------------------------------------
  // Load responses matched to their packets
  // ---------------------------------------------------------------------------
  // A load is on its port in S+1 and answered in S+4, three cycles later.
  localparam int LD_DELAY = 3;

  logic [LD_DELAY-1:0][NUM_LD_PORTS-1:0] ld_on_port_q;
  pkt_t [LD_DELAY-1:0][NUM_LD_PORTS-1:0] ld_pkt_q;
  logic [NUM_LD_PORTS-1:0]               miss_q;
  logic [NUM_LD_PORTS-1:0]               bank_q;
  pkt_t [NUM_LD_PORTS-1:0]               answered_q;
  logic                                  miss_in_flush;
  logic                                  miss_cancel_in_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ld_on_port_q <= '0;
      ld_pkt_q     <= '0;
      miss_q       <= '0;
      bank_q       <= '0;
      answered_q   <= '0;
    end else begin
      for (int i = 0; i < NUM_LD_PORTS; i++) begin
        ld_on_port_q[0][i] <= is_valid[LD_PORT[i]];
        ld_pkt_q[0][i]     <= is_pkt[LD_PORT[i]];
        miss_q[i]          <= ld_resp_valid[i] && ld_resp_kind[i] == LR_MISS;
        bank_q[i]          <= ld_resp_valid[i] && ld_resp_kind[i] == LR_BANK;
        answered_q[i]      <= ld_pkt_q[LD_DELAY-1][i];
      end
      for (int d = 1; d < LD_DELAY; d++) begin
        ld_on_port_q[d] <= ld_on_port_q[d-1];
        ld_pkt_q[d]     <= ld_pkt_q[d-1];
      end
    end
  end

  always_comb begin
    miss_in_flush        = 1'b0;
    miss_cancel_in_flush = 1'b0;
    for (int i = 0; i < NUM_LD_PORTS; i++) begin
      if (ld_resp_valid[i] && ld_resp_kind[i] == LR_MISS && ld_on_port_q[LD_DELAY-1][i] &&
          kill_valid[ld_pkt_q[LD_DELAY-1][i].tid] &&
          seq_at_or_after(ld_pkt_q[LD_DELAY-1][i].seq, kill_seq[ld_pkt_q[LD_DELAY-1][i].tid]))
        miss_in_flush = 1'b1;
      if (miss_q[i] && skill_mask != '0 && kill_valid[answered_q[i].tid] &&
          seq_at_or_after(answered_q[i].seq, kill_seq[answered_q[i].tid]))
        miss_cancel_in_flush = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow drops
  // ---------------------------------------------------------------------------
  logic shadow_drop;

  always_comb begin
    shadow_drop = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++)
      if (is_valid[p] && (is_pkt[p].shadow & skill_mask) != '0) shadow_drop = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Divides outstanding
  // ---------------------------------------------------------------------------
  // A divide is on its port in S+1 and accepted in S+2, and holds its divider
  // until its latency runs out.
  pkt_t [1:0] div_port_q;
  logic [1:0] div_on_port_q;
  logic [1:0] div_busy_q;
  pkt_t [1:0] div_held_q;
  lat_t [1:0] div_left_q;
  logic [1:0] div_accept;
  lat_t [1:0] div_lat;
  logic [1:0] offline_with_divide;

  assign div_accept = {fdiv_acc, div_acc};
  assign div_lat    = {fdiv_acc_lat, div_acc_lat};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      div_port_q    <= '0;
      div_on_port_q <= '0;
      div_busy_q    <= '0;
      div_held_q    <= '0;
      div_left_q    <= '0;
    end else begin
      div_on_port_q[0] <= is_valid[P_DIV] && is_pkt[P_DIV].cls == OC_DIV;
      div_port_q[0]    <= is_pkt[P_DIV];
      div_on_port_q[1] <= is_valid[P_FDIV] && is_pkt[P_FDIV].cls == OC_FDIV;
      div_port_q[1]    <= is_pkt[P_FDIV];
      for (int k = 0; k < 2; k++) begin
        if (div_accept[k] && div_on_port_q[k]) begin
          div_busy_q[k] <= 1'b1;
          div_held_q[k] <= div_port_q[k];
          div_left_q[k] <= div_lat[k];
        end else if (div_busy_q[k]) begin
          div_left_q[k] <= div_left_q[k] - lat_t'(1);
          if (div_left_q[k] <= lat_t'(1)) div_busy_q[k] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      offline_with_divide[k] = div_busy_q[k] && kill_valid[div_held_q[k].tid] &&
                               offline_req[div_held_q[k].tid] &&
                               seq_at_or_after(div_held_q[k].seq, kill_seq[div_held_q[k].tid]);
    end
  end

  // ---------------------------------------------------------------------------
  // Mispredict, exception and mode change in one cycle
  // ---------------------------------------------------------------------------
  // A mispredict kills two cycles after its resolution, and a MODE write acts
  // in the second cycle after its access phase.
  logic [1:0][NUM_BR_PORTS-1:0] mis_q;
  tid_t [1:0][NUM_BR_PORTS-1:0] mis_tid_q;
  seq_t [1:0][NUM_BR_PORTS-1:0] mis_seq_q;
  logic [1:0]                   mode_write_q;
  logic [NUM_THREADS-1:0]       mispredict_kill;
  logic [NUM_THREADS-1:0]       exception_kill;
  logic                         mix_in_one_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mis_q        <= '0;
      mis_tid_q    <= '0;
      mis_seq_q    <= '0;
      mode_write_q <= '0;
    end else begin
      mis_q[0]     <= br_valid & br_mispredict;
      mis_tid_q[0] <= br_tid;
      mis_seq_q[0] <= br_seq;
      mis_q[1]     <= mis_q[0];
      mis_tid_q[1] <= mis_tid_q[0];
      mis_seq_q[1] <= mis_seq_q[0];
      mode_write_q <= {mode_write_q[0], write_ok && paddr == MODE_ADDR};
    end
  end

  always_comb begin
    mispredict_kill  = '0;
    exception_kill   = '0;
    mix_in_one_cycle = 1'b0;
    for (int j = 0; j < NUM_BR_PORTS; j++)
      if (mis_q[1][j] && kill_valid[mis_tid_q[1][j]] &&
          kill_seq[mis_tid_q[1][j]] == mis_seq_q[1][j] + seq_t'(1))
        mispredict_kill[mis_tid_q[1][j]] = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++)
      exception_kill[t] = kill_valid[t] && trap_valid[t] && trap_kind[t] == TRAP_EXC;
    for (int a = 0; a < NUM_THREADS; a++)
      for (int b = 0; b < NUM_THREADS; b++)
        if (a != b && mispredict_kill[a] && exception_kill[b] && mode_write_q[1])
          mix_in_one_cycle = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Thread stops
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] park_ack_q;
  logic [NUM_THREADS-1:0] offline_ack_q;
  logic [NUM_THREADS-1:0] irq_ack_q;
  logic [NUM_THREADS-1:0] offline_req_q;
  logic [NUM_THREADS-1:0] park_report_q;
  logic [15:0]            stop_age_q [NUM_THREADS];
  logic [NUM_THREADS-1:0] bound_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_ack_q    <= '0;
      offline_ack_q <= '0;
      irq_ack_q     <= '0;
      offline_req_q <= '0;
      park_report_q <= '0;
      for (int t = 0; t < NUM_THREADS; t++) stop_age_q[t] <= '0;
    end else begin
      park_ack_q    <= park_ack;
      offline_ack_q <= offline_ack;
      irq_ack_q     <= irq_ack;
      offline_req_q <= offline_req;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (kill_valid[t]) park_report_q[t] <= trap_valid[t] && trap_kind[t] == TRAP_PARK;
        if (!offline_req[t] || offline_ack[t]) stop_age_q[t] <= '0;
        else if (stop_age_q[t] != '1) stop_age_q[t] <= stop_age_q[t] + 16'd1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++)
      bound_flush[t] = kill_valid[t] && offline_req[t] && offline_req_q[t] && !offline_ack[t] &&
                       !flush_policy_q && stop_age_q[t] > drain_bound_q;
  end

  // ---------------------------------------------------------------------------
  // Retire width
  // ---------------------------------------------------------------------------
  logic retire_full;
  logic retire_one_thread;

  always_comb begin
    retire_full       = &rt_valid;
    retire_one_thread = 1'b1;
    for (int l = 1; l < WIDTH; l++)
      if (rt[l].tid != rt[0].tid) retire_one_thread = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Moves kept across a checkpoint restore, from the reference model
  // ---------------------------------------------------------------------------
  logic moves_across_mispredict;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moves_across_mispredict <= 1'b0;
    end else begin
      moves_across_mispredict <= 1'b0;
      for (int t = 0; t < NUM_THREADS; t++)
        if (sfm_moves_across_mispredict(t) > 0) moves_across_mispredict <= 1'b1;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------
  corner_move_ckpt_mispredict: cover property (@(posedge clk) disable iff (!rst_n)
    moves_across_mispredict);
  corner_mispredict_exception_mode: cover property (@(posedge clk) disable iff (!rst_n)
    mix_in_one_cycle);
  corner_miss_response_in_flush: cover property (@(posedge clk) disable iff (!rst_n)
    miss_in_flush);
  corner_miss_cancel_in_flush: cover property (@(posedge clk) disable iff (!rst_n)
    miss_cancel_in_flush);
  corner_int_pool_empty_parked: cover property (@(posedge clk) disable iff (!rst_n)
    park_ack != '0 && all_threads_held && int_free == '0);
  corner_offline_int_divide: cover property (@(posedge clk) disable iff (!rst_n)
    offline_with_divide[0]);
  corner_offline_fp_divide: cover property (@(posedge clk) disable iff (!rst_n)
    offline_with_divide[1]);

  // ---------------------------------------------------------------------------
  // Reconfiguration
  // ---------------------------------------------------------------------------
  reconf_mode_raise: cover property (@(posedge clk) disable iff (!rst_n)
    write_ok && paddr == MODE_ADDR && mode_next > mode_q);
  reconf_mode_lower: cover property (@(posedge clk) disable iff (!rst_n)
    write_ok && paddr == MODE_ADDR && mode_next < mode_q);
  reconf_apply: cover property (@(posedge clk) disable iff (!rst_n)
    apply_ok);
  reconf_park_drain: cover property (@(posedge clk) disable iff (!rst_n)
    (park_ack & ~park_ack_q) != '0 && !flush_policy_q);
  reconf_park_flush: cover property (@(posedge clk) disable iff (!rst_n)
    (park_ack & ~park_ack_q) != '0 && flush_policy_q);
  reconf_park_after_offline_flush: cover property (@(posedge clk) disable iff (!rst_n)
    (park_ack & ~park_ack_q & ~park_report_q) != '0);
  reconf_unpark: cover property (@(posedge clk) disable iff (!rst_n)
    (~park_ack & park_ack_q) != '0);
  reconf_offline_drain: cover property (@(posedge clk) disable iff (!rst_n)
    (offline_ack & ~offline_ack_q) != '0 && !flush_policy_q);
  reconf_offline_flush: cover property (@(posedge clk) disable iff (!rst_n)
    (offline_ack & ~offline_ack_q) != '0 && flush_policy_q);
  reconf_offline_drain_bound: cover property (@(posedge clk) disable iff (!rst_n)
    bound_flush != '0);
  reconf_online: cover property (@(posedge clk) disable iff (!rst_n)
    (~offline_ack & offline_ack_q & ~offline_req) != '0);
  reconf_interrupt: cover property (@(posedge clk) disable iff (!rst_n)
    (irq_ack & ~irq_ack_q) != '0);

  // Fences by port name, ports that the build cannot fence never count
  reconf_fence_alu1: cover property (@(posedge clk) disable iff (!rst_n)
    fence_rise(P_ALU1));
  reconf_fence_alu2: cover property (@(posedge clk) disable iff (!rst_n)
    fence_rise(P_ALU2));
  reconf_fence_alu3: cover property (@(posedge clk) disable iff (!rst_n)
    fence_rise(P_ALU3));
  reconf_fence_ld1: cover property (@(posedge clk) disable iff (!rst_n)
    fence_rise(P_LD1));
  reconf_fence_fp0: cover property (@(posedge clk) disable iff (!rst_n)
    fence_rise(P_FP0));
  reconf_unfence: cover property (@(posedge clk) disable iff (!rst_n)
    write_ok && paddr == FENCE_ADDR && (~fence_next & fence_q) != '0);

  // ---------------------------------------------------------------------------
  // Refused changes and accesses
  // ---------------------------------------------------------------------------
  refused_address: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_ADDR]);
  refused_read_only: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_READ_ONLY]);
  refused_mode_value: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_MODE]);
  refused_mode_busy: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_BUSY] && refused_mode_q);
  refused_fence_busy: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_BUSY] && refused_fence_q);
  refused_apply_busy: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_BUSY] && refused_apply_q);
  refused_fence_value: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_FENCE]);
  refused_apply_reserve_limit: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_RESERVE_LIMIT]);
  refused_apply_reserve_pool: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_RESERVE_POOL] && refused_apply_q);
  refused_mode_reserve_pool: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_RESERVE_POOL] && refused_mode_q);
  refused_apply_floor: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_FLOOR]);
  refused_apply_limit_pool: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_LIMIT_POOL] && refused_apply_q);
  refused_mode_limit_pool: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_LIMIT_POOL] && refused_mode_q);
  refused_apply_range: cover property (@(posedge clk) disable iff (!rst_n)
    error_new[ERR_RANGE]);

  // ---------------------------------------------------------------------------
  // Stall reasons, counted by the engine and read through APB
  // ---------------------------------------------------------------------------
  stall_empty: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[1]);
  stall_rob: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[2]);
  stall_int_regs: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[3]);
  stall_fp_regs: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[4]);
  stall_queue: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[5]);
  stall_load_credits: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[6]);
  stall_store_credits: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[7]);
  stall_serial: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[8]);
  stall_recovery: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[9]);
  stall_slots: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[11]);
  stall_thread_state: cover property (@(posedge clk) disable iff (!rst_n)
    stall_read[12]);

  // ---------------------------------------------------------------------------
  // Replay causes
  // ---------------------------------------------------------------------------
  replay_load_miss: cover property (@(posedge clk) disable iff (!rst_n)
    miss_q != '0 && skill_mask != '0);
  replay_bank_conflict: cover property (@(posedge clk) disable iff (!rst_n)
    bank_q != '0 && skill_mask != '0);
  replay_int_divider_busy: cover property (@(posedge clk) disable iff (!rst_n)
    div_rej);
  replay_fp_divider_busy: cover property (@(posedge clk) disable iff (!rst_n)
    fdiv_rej);
  replay_shadow_drop: cover property (@(posedge clk) disable iff (!rst_n)
    shadow_drop);
  replay_counted: cover property (@(posedge clk) disable iff (!rst_n)
    replayed_read);

  // ---------------------------------------------------------------------------
  // Recovery and retire
  // ---------------------------------------------------------------------------
  recovery_walk: cover property (@(posedge clk) disable iff (!rst_n)
    (br_valid & br_mispredict & ~br_ckpt_valid) != '0);
  recovery_ckpt_exhausted_walk: cover property (@(posedge clk) disable iff (!rst_n)
    br_valid[0] && br_mispredict[0] && !br_ckpt_valid[0] && ckpt_live_q[br_tid[0]] != '0 ||
    br_valid[1] && br_mispredict[1] && !br_ckpt_valid[1] && ckpt_live_q[br_tid[1]] != '0);
  recovery_no_ckpt_counted: cover property (@(posedge clk) disable iff (!rst_n)
    no_ckpt_read);
  retire_full_one_thread: cover property (@(posedge clk) disable iff (!rst_n)
    retire_full && retire_one_thread);
  retire_full_several_threads: cover property (@(posedge clk) disable iff (!rst_n)
    retire_full && !retire_one_thread);

endmodule
