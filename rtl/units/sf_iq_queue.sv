// =============================================================================
// sf_iq_queue.sv : one issue queue with its pickers
// =============================================================================

module sf_iq_queue
  import sf_build_pkg::*, sf_pkg::*, sf_busy_wake_pkg::*;
#(
    parameter  int                 Q        = 0,
    parameter  int                 NUM_ALU  = 4,
    parameter  logic [NUM_ALU-1:0] ALU_IN_B = '0,
    localparam int                 PORTS    = Q_PORTS[Q],
    localparam int                 NSRC     = 3
) (
    input logic clk,
    input logic rst_n,

    // ---------------------------------------------------------------------------
    // Dispatch writes
    // ---------------------------------------------------------------------------
    input  logic      [WIDTH-1:0]            ds_valid,
    input  tid_t      [WIDTH-1:0]            ds_tid,
    input  logic      [WIDTH-1:0]            ds_killed,
    // read by the bound checker
    // verilator lint_off UNUSEDSIGNAL
    input  port_t     [WIDTH-1:0]            ds_port,
    input  op_class_e [WIDTH-1:0]            ds_cls,
    input  psrc_t     [WIDTH-1:0][ NSRC-1:0] ds_src,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [WIDTH-1:0][WIDTH-1:0] slot_before,
    output iq_idx_t   [WIDTH-1:0]            ds_idx,

    // ---------------------------------------------------------------------------
    // Dispatch group of the previous cycle, written now
    // ---------------------------------------------------------------------------
    input port_t     [WIDTH-1:0]           held_port,
    input tid_t      [WIDTH-1:0]           held_tid,
    input seq_t      [WIDTH-1:0]           held_seq,
    input rob_id_t   [WIDTH-1:0]           held_rob,
    input op_class_e [WIDTH-1:0]           held_cls,
    input func_t     [WIDTH-1:0]           held_func,
    input psrc_t     [WIDTH-1:0][NSRC-1:0] held_src,
    input logic      [WIDTH-1:0][NSRC-1:0] held_ok,
    input shadow_t   [WIDTH-1:0][NSRC-1:0] held_mask,
    input logic      [WIDTH-1:0][NSRC-1:0] held_prod_valid,
    input logic      [WIDTH-1:0][NSRC-1:0] held_prod_b,
    input iq_idx_t   [WIDTH-1:0][NSRC-1:0] held_prod_idx,
    input psrc_t     [WIDTH-1:0]           held_dst,
    input logic      [WIDTH-1:0]           held_ckpt_valid,
    input ckpt_id_t  [WIDTH-1:0]           held_ckpt,

    // ---------------------------------------------------------------------------
    // Wakeup, replay and divider
    // ---------------------------------------------------------------------------
    input logic    [             NUM_ALU-1:0][IQ_MAX-1:0] alu_grant,
    input shadow_t [             NUM_ALU-1:0]             alu_shadow,
    input logic    [             NUM_ALU-1:0]             alu_drop,
    input logic    [              NUM_WK-1:0]             wk_valid,
    input ptag_t   [              NUM_WK-1:0]             wk_tag,
    input shadow_t [              NUM_WK-1:0]             wk_shadow,
    input shadow_t                                        cancel_mask,
    input shadow_t                                        clear_mask,
    input logic    [            SHADOW_W-1:0]             ld_done,
    input logic    [            SHADOW_W-1:0]             ld_replay,
    input logic    [$clog2(SHADOW_SLOTS)-1:0]             slot_now,
    input logic                                           div_acc,
    input logic                                           div_rej,
    input logic                                           fdiv_acc,
    input logic                                           fdiv_rej,

    // ---------------------------------------------------------------------------
    // Port control and kill
    // ---------------------------------------------------------------------------
    input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] block,
    input logic [  NUM_PORTS-1:0]                  fence,
    input logic [NUM_THREADS-1:0]                  kill_valid,
    input seq_t [NUM_THREADS-1:0]                  kill_seq,

    // ---------------------------------------------------------------------------
    // Picks and the packets on the ports
    // ---------------------------------------------------------------------------
    input  logic    [PORTS-1:0]             iss_left,
    input  iq_idx_t [PORTS-1:0]             iss_idx,
    output logic    [PORTS-1:0][IQ_MAX-1:0] grant,
    output logic    [PORTS-1:0]             pick_valid,
    output pkt_t    [PORTS-1:0]             pick_pkt,
    output iq_idx_t [PORTS-1:0]             pick_idx,
    output logic    [PORTS-1:0]             kept,

    // ---------------------------------------------------------------------------
    // Counts
    // ---------------------------------------------------------------------------
    output cnt_t [NUM_THREADS-1:0] occ,
    output cnt_t                   free_cnt,
    output cnt_t                   ld_kill_cnt,
    output cnt_t                   st_kill_cnt
);

  localparam int ENTRIES = Q_ENTRIES[Q];
  localparam int SRCS = Q_SRCS[Q];
  localparam int PORT0 = Q_PORT0[Q];
  localparam int LANES = (WIDTH < 4) ? WIDTH : 4;
  localparam int BIND_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int OWN_W = $clog2(SHADOW_W);
  localparam int CLS_N = NUM_CLASSES + 1;
  localparam int DIV_RESP = 3;

  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  typedef logic [BIND_W-1:0] bind_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [OWN_W-1:0] own_t;
  typedef logic [1:0] div_cnt_t;

  // ---------------------------------------------------------------------------
  // Port constants
  // ---------------------------------------------------------------------------
  function automatic logic queue_has(op_class_e c);
    for (int l = 0; l < PORTS; l++) begin
      if (PORT_CLASSES[PORT0+l][c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int own_base(int p);
    for (int i = 0; i < NUM_LD_PORTS; i++) begin
      if (LD_PORT[i] == p) return i * SHADOW_SLOTS;
    end
    return 0;
  endfunction

  // sibling of each port, the port itself where it has none
  function automatic logic [PORTS-1:0] sibling_mask();
    logic [PORTS-1:0] mask;
    for (int l = 0; l < PORTS; l++) mask[l] = PORT_SIBLING[PORT0+l] >= 0;
    return mask;
  endfunction

  typedef int port_list_t[PORTS];

  function automatic port_list_t sibling_list();
    port_list_t list;
    for (int l = 0; l < PORTS; l++) begin
      list[l] = (PORT_SIBLING[PORT0+l] >= 0) ? PORT_SIBLING[PORT0+l] : PORT0 + l;
    end
    return list;
  endfunction

  localparam logic [PORTS-1:0] HAS_SIBLING = sibling_mask();
  localparam port_list_t SIBLING = sibling_list();

  // An FP op reads an integer register only as its first source, and store
  // data, fused or apart, may come from either file. Every other source is
  // integer.
  function automatic logic [SRCS-1:0] int_sources();
    logic [SRCS-1:0] mask;
    for (int i = 0; i < SRCS; i++) begin
      mask[i] = (i == 0);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (queue_has(op_class_e'(c)) && c != int'(OC_FPU) && c != int'(OC_FDIV)) mask[i] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [SRCS-1:0] fp_sources();
    logic [SRCS-1:0] mask;
    for (int i = 0; i < SRCS; i++) begin
      mask[i] = queue_has(OC_FPU) || queue_has(OC_FDIV) ||
          (queue_has(OC_STD) && i == (HAS_STD ? 0 : 1));
    end
    return mask;
  endfunction

  localparam logic [SRCS-1:0] SRC_INT = int_sources();
  localparam logic [SRCS-1:0] SRC_FP = fp_sources();

  localparam bit HAS_LOAD = queue_has(OC_LOAD) || queue_has(OC_AMO);
  localparam bit HAS_ST = queue_has(OC_STA);
  localparam bit HAS_DIV = queue_has(OC_DIV);
  localparam bit HAS_FDIV = queue_has(OC_FDIV);

  // ---------------------------------------------------------------------------
  // Dispatch lanes
  // ---------------------------------------------------------------------------
  logic [LANES-1:0]              lane_we;
  logic [LANES-1:0][  WIDTH-1:0] lane_slot;
  logic [LANES-1:0][  LANES-1:0] lane_before;
  logic [LANES-1:0][ENTRIES-1:0] free_onehot;
  logic [ENTRIES-1:0]            valid_q;
  logic [ENTRIES-1:0]            valid_r;
  logic [ENTRIES-1:0]            write;
  logic [ENTRIES-1:0]            fresh;

  sf_iq_lane #(
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_lane (
      .ds_valid   (ds_valid),
      .ds_killed  (ds_killed),
      .slot_before(slot_before),
      .free       (~(valid_r | fresh)),
      .ds_idx     (ds_idx),
      .lane_we    (lane_we),
      .lane_slot  (lane_slot),
      .lane_before(lane_before),
      .free_onehot(free_onehot),
      .write      (write)
  );

  // ---------------------------------------------------------------------------
  // Entry writes
  // ---------------------------------------------------------------------------
  // The lanes of a dispatch cycle are registered, and their entries take the
  // held group in the next cycle, where they read as written at the dispatch
  // edge. No path from rename or the kill bus reaches the entry registers.
  // Each entry registers its own write and lane, so that its select and the
  // free-entry search start at a local flop and not at the lane enables.
  logic [LANES-1:0]              lane_we_q;
  logic [LANES-1:0][  WIDTH-1:0] lane_slot_q;
  logic [LANES-1:0][  LANES-1:0] lane_before_q;
  logic [LANES-1:0][ENTRIES-1:0] onehot_q;
  lane_t [ENTRIES-1:0]           write_lane;
  lane_t [ENTRIES-1:0]           fresh_lane;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      write_lane[e] = '0;
      for (int k = 0; k < LANES; k++) begin
        if (free_onehot[k][e]) write_lane[e] |= lane_t'(k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_we_q <= '0;
      fresh     <= '0;
    end else begin
      lane_we_q <= lane_we;
      fresh     <= write;
    end
  end

  always_ff @(posedge clk) begin
    lane_slot_q   <= lane_slot;
    lane_before_q <= lane_before;
    onehot_q      <= free_onehot;
    fresh_lane    <= write_lane;
  end

  typedef struct packed {
    bind_t              port;
    tid_t               tid;
    seq_t               seq;
    rob_id_t            rob;
    op_class_e          cls;
    func_t              func;
    psrc_t              dst;
    logic               ckpt_valid;
    ckpt_id_t           ckpt;
    psrc_t [SRCS-1:0]   src;
    logic [SRCS-1:0]    ok;
    shadow_t [SRCS-1:0] mask;
    logic [SRCS-1:0]    prod_valid;
    logic [SRCS-1:0]    prod_b;
    iq_idx_t [SRCS-1:0] prod_idx;
  } lane_data_t;

  lane_data_t [WIDTH-1:0] slot_data;
  lane_data_t [LANES-1:0] lane;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      slot_data[s].port       = bind_t'(held_port[s] - port_t'(PORT0));
      slot_data[s].tid        = held_tid[s];
      slot_data[s].seq        = held_seq[s];
      slot_data[s].rob        = held_rob[s];
      slot_data[s].cls        = held_cls[s];
      slot_data[s].func       = held_func[s];
      slot_data[s].dst        = held_dst[s];
      slot_data[s].ckpt_valid = held_ckpt_valid[s];
      slot_data[s].ckpt       = held_ckpt[s];
      for (int i = 0; i < SRCS; i++) begin
        slot_data[s].src[i]        = held_src[s][i];
        slot_data[s].ok[i]         = held_ok[s][i];
        slot_data[s].mask[i]       = held_mask[s][i];
        slot_data[s].prod_valid[i] = held_prod_valid[s][i];
        slot_data[s].prod_b[i]     = held_prod_b[s][i];
        slot_data[s].prod_idx[i]   = held_prod_idx[s][i];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane[k] = '0;
      for (int s = 0; s < WIDTH; s++) begin
        lane[k] |= slot_data[s] & {$bits(lane_data_t) {lane_slot_q[k][s]}};
      end
    end
  end

  psrc_t   [LANES-1:0][SRCS-1:0] lane_src;
  logic    [LANES-1:0][SRCS-1:0] lane_ok;
  shadow_t [LANES-1:0][SRCS-1:0] lane_mask;
  logic    [LANES-1:0][SRCS-1:0] lane_prod_valid;
  logic    [LANES-1:0][SRCS-1:0] lane_prod_b;
  iq_idx_t [LANES-1:0][SRCS-1:0] lane_prod_idx;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_src[k]        = lane[k].src;
      lane_ok[k]         = lane[k].ok;
      lane_mask[k]       = lane[k].mask;
      lane_prod_valid[k] = lane[k].prod_valid;
      lane_prod_b[k]     = lane[k].prod_b;
      lane_prod_idx[k]   = lane[k].prod_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  // The registers end in _r. The names ending in _q are the state of this
  // cycle, with the entries written from the held group in place.
  logic      [ENTRIES-1:0] issued_r;
  logic      [ENTRIES-1:0] sent_r;
  logic      [ENTRIES-1:0] resp_r;
  logic      [ENTRIES-1:0] acc_r;
  div_cnt_t  [ENTRIES-1:0] div_cnt_r;
  logic      [ENTRIES-1:0] own_new_r;
  bind_t     [ENTRIES-1:0] bind_r;
  tid_t      [ENTRIES-1:0] tid_r;
  seq_t      [ENTRIES-1:0] seq_r;
  rob_id_t   [ENTRIES-1:0] rob_r;
  op_class_e [ENTRIES-1:0] cls_r;
  func_t     [ENTRIES-1:0] func_r;
  psrc_t     [ENTRIES-1:0] dst_r;
  logic      [ENTRIES-1:0] ckpt_valid_r;
  ckpt_id_t  [ENTRIES-1:0] ckpt_r;

  logic      [ENTRIES-1:0] issued_q;
  logic      [ENTRIES-1:0] sent_q;
  logic      [ENTRIES-1:0] resp_q;
  logic      [ENTRIES-1:0] acc_q;
  div_cnt_t  [ENTRIES-1:0] div_cnt_q;
  own_t      [ENTRIES-1:0] own_q;
  logic      [ENTRIES-1:0] own_new_q;
  bind_t     [ENTRIES-1:0] port_q;
  bind_t     [ENTRIES-1:0] bind_q;
  tid_t      [ENTRIES-1:0] tid_q;
  seq_t      [ENTRIES-1:0] seq_q;
  rob_id_t   [ENTRIES-1:0] rob_q;
  op_class_e [ENTRIES-1:0] cls_q;
  func_t     [ENTRIES-1:0] func_q;
  psrc_t     [ENTRIES-1:0] dst_q;
  logic      [ENTRIES-1:0] ckpt_valid_q;
  ckpt_id_t  [ENTRIES-1:0] ckpt_q;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (fresh[e]) begin
        valid_q[e]      = 1'b1;
        issued_q[e]     = 1'b0;
        sent_q[e]       = 1'b0;
        resp_q[e]       = 1'b0;
        acc_q[e]        = 1'b0;
        div_cnt_q[e]    = '0;
        own_new_q[e]    = 1'b0;
        bind_q[e]       = lane[fresh_lane[e]].port;
        tid_q[e]        = lane[fresh_lane[e]].tid;
        seq_q[e]        = lane[fresh_lane[e]].seq;
        rob_q[e]        = lane[fresh_lane[e]].rob;
        cls_q[e]        = lane[fresh_lane[e]].cls;
        func_q[e]       = lane[fresh_lane[e]].func;
        dst_q[e]        = lane[fresh_lane[e]].dst;
        ckpt_valid_q[e] = lane[fresh_lane[e]].ckpt_valid;
        ckpt_q[e]       = lane[fresh_lane[e]].ckpt;
      end else begin
        valid_q[e]      = valid_r[e];
        issued_q[e]     = issued_r[e];
        sent_q[e]       = sent_r[e];
        resp_q[e]       = resp_r[e];
        acc_q[e]        = acc_r[e];
        div_cnt_q[e]    = div_cnt_r[e];
        own_new_q[e]    = own_new_r[e];
        bind_q[e]       = bind_r[e];
        tid_q[e]        = tid_r[e];
        seq_q[e]        = seq_r[e];
        rob_q[e]        = rob_r[e];
        cls_q[e]        = cls_r[e];
        func_q[e]       = func_r[e];
        dst_q[e]        = dst_r[e];
        ckpt_valid_q[e] = ckpt_valid_r[e];
        ckpt_q[e]       = ckpt_r[e];
      end
    end
  end

  psrc_t     [ENTRIES-1:0][   SRCS-1:0] src_tag;
  logic      [ENTRIES-1:0][   SRCS-1:0] src_ready;
  shadow_t   [ENTRIES-1:0][   SRCS-1:0] src_shadow;
  logic      [ENTRIES-1:0][   SRCS-1:0] src_cancel;

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  // Sources sit in banks of eight entries, so that each bank maps on its own.
  localparam int SRC_BANK = 8;

  if (ENTRIES % SRC_BANK != 0) begin : g_bank_check
    $error("sf_iq_queue: %0d entries are not a whole number of source banks", ENTRIES);
  end

  for (genvar b = 0; b < ENTRIES / SRC_BANK; b++) begin : g_src
    localparam int BASE = b * SRC_BANK;

    sf_iq_src #(
        .ENTRIES (SRC_BANK),
        .SRCS    (SRCS),
        .LANES   (LANES),
        .NUM_ALU (NUM_ALU),
        .ALU_IN_B(ALU_IN_B),
        .NUM_WK  (NUM_WK),
        .SRC_INT (SRC_INT),
        .SRC_FP  (SRC_FP),
        .WK_INT  (INT_LANES),
        .WK_FP   (FP_LANES),
        .WK_MASK (SHADOW_LANES)
    ) u_src (
        .clk            (clk),
        .rst_n          (rst_n),
        .fresh          (fresh[BASE+:SRC_BANK]),
        .fresh_lane     (fresh_lane[BASE+:SRC_BANK]),
        .lane_src       (lane_src),
        .lane_ok        (lane_ok),
        .lane_mask      (lane_mask),
        .lane_prod_valid(lane_prod_valid),
        .lane_prod_b    (lane_prod_b),
        .lane_prod_idx  (lane_prod_idx),
        .alu_grant      (alu_grant),
        .alu_shadow     (alu_shadow),
        .alu_drop       (alu_drop),
        .wk_valid       (wk_valid),
        .wk_tag         (wk_tag),
        .wk_shadow      (wk_shadow),
        .cancel_mask    (cancel_mask),
        .clear_mask     (clear_mask),
        .src            (src_tag[BASE+:SRC_BANK]),
        .ready          (src_ready[BASE+:SRC_BANK]),
        .shadow         (src_shadow[BASE+:SRC_BANK]),
        .cancel_hit     (src_cancel[BASE+:SRC_BANK])
    );
  end

  // ---------------------------------------------------------------------------
  // Entry status
  // ---------------------------------------------------------------------------
  logic    [ENTRIES-1:0][CLS_N-1:0] cls_onehot;
  logic    [ENTRIES-1:0]            is_load;
  logic    [ENTRIES-1:0]            is_st;
  logic    [ENTRIES-1:0]            is_div;
  logic    [ENTRIES-1:0]            is_fdiv;
  logic    [ENTRIES-1:0]            kill_hit;
  logic    [ENTRIES-1:0]            cancel_any;
  logic    [ENTRIES-1:0]            all_ready;
  shadow_t [ENTRIES-1:0]            entry_shadow;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      cls_onehot[e] = '0;
      if (int'(cls_q[e]) < CLS_N) cls_onehot[e][cls_q[e]] = 1'b1;
      is_load[e] = HAS_LOAD && (cls_q[e] == OC_LOAD || cls_q[e] == OC_AMO);
      is_st[e] = HAS_ST && (cls_q[e] == OC_STA || cls_q[e] == OC_STORE);
      is_div[e] = HAS_DIV && (cls_q[e] == OC_DIV);
      is_fdiv[e] = HAS_FDIV && (cls_q[e] == OC_FDIV);
      kill_hit[e] = valid_q[e] && kill_valid[tid_q[e]] &&
          seq_at_or_after(seq_q[e], kill_seq[tid_q[e]]);
      cancel_any[e] = |src_cancel[e];
      all_ready[e] = &src_ready[e];
      entry_shadow[e] = '0;
      for (int i = 0; i < SRCS; i++) entry_shadow[e] |= src_shadow[e][i];
    end
  end

  // ---------------------------------------------------------------------------
  // Requests and pickers
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0][ENTRIES-1:0] elder;
  logic [  PORTS-1:0][  CLS_N-1:0] stop;
  logic [  PORTS-1:0][ENTRIES-1:0] req;
  logic [  PORTS-1:0][ENTRIES-1:0] spare_req;
  logic [  PORTS-1:0][ENTRIES-1:0] sibling_req;
  logic [  PORTS-1:0][ENTRIES-1:0] port_grant;

  // A class the port cannot execute, or one blocked this cycle, stops it.
  // A fused store needs both the address and the data class.
  always_comb begin
    for (int l = 0; l < PORTS; l++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        stop[l][c] = block[PORT0+l][c] || !PORT_CLASSES[PORT0+l][c];
      end
      stop[l][OC_STORE] = stop[l][OC_STA] || stop[l][OC_STD];
    end
  end

  always_comb begin
    for (int l = 0; l < PORTS; l++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        logic route;
        route = (bind_q[e] == bind_t'(l)) && !fence[PORT0+l];
        if (HAS_SIBLING[l] && bind_q[e] == bind_t'(SIBLING[l] - PORT0) && fence[SIBLING[l]] &&
            !fence[PORT0+l]) begin
          route = 1'b1;
        end
        req[l][e] = valid_q[e] && !issued_q[e] && all_ready[e] && route && !(|(cls_onehot[e] & stop[l]));
      end
    end
  end

  // ops bound to the sibling that this port can run
  always_comb begin
    for (int l = 0; l < PORTS; l++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        spare_req[l][e] = HAS_SIBLING[l] && valid_q[e] && !issued_q[e] && all_ready[e] &&
            bind_q[e] == bind_t'(SIBLING[l] - PORT0) && !fence[PORT0+l] &&
            !(|(cls_onehot[e] & stop[l]));
      end
      sibling_req[l] = HAS_SIBLING[l] ? req[SIBLING[l]-PORT0] : '0;
    end
  end

  // The matrix takes the held lanes, and the pickers see it with their
  // writes applied.
  // verilator lint_off UNUSEDSIGNAL
  logic [ENTRIES-1:0][ENTRIES-1:0] elder_held;
  // verilator lint_on UNUSEDSIGNAL

  sf_iq_age #(
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_we    (lane_we_q),
      .lane_onehot(onehot_q),
      .lane_before(lane_before_q),
      .elder      (elder_held),
      .elder_new  (elder)
  );

  for (genvar l = 0; l < PORTS; l++) begin : g_port
    sf_iq_pick #(
        .ENTRIES(ENTRIES)
    ) u_pick (
        .req        (req[l]),
        .spare_req  (spare_req[l]),
        .sibling_req(sibling_req[l]),
        .elder      (elder),
        .grant      (port_grant[l])
    );

    always_comb begin
      grant[l] = '0;
      grant[l][ENTRIES-1:0] = port_grant[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Issue packets
  // ---------------------------------------------------------------------------
  // A killed entry, or one carrying a bit cancelled this cycle, may still win
  // its picker. Its packet is dropped here, which keeps the kill compare and
  // the cancel out of the wakeup loop.
  logic [ENTRIES-1:0] pick_ok;
  pkt_t [ENTRIES-1:0] entry_pkt;

  assign pick_ok = ~kill_hit & ~cancel_any;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_pkt[e]            = '0;
      entry_pkt[e].tid        = tid_q[e];
      entry_pkt[e].seq        = seq_q[e];
      entry_pkt[e].rob        = rob_q[e];
      entry_pkt[e].cls        = cls_q[e];
      entry_pkt[e].func       = func_q[e];
      entry_pkt[e].src1       = src_tag[e][0];
      entry_pkt[e].dst        = dst_q[e];
      entry_pkt[e].shadow     = entry_shadow[e];
      entry_pkt[e].ckpt_valid = ckpt_valid_q[e];
      entry_pkt[e].ckpt       = ckpt_q[e];
      for (int i = 1; i < SRCS; i++) begin
        if (i == 1) entry_pkt[e].src2 = src_tag[e][i];
        else entry_pkt[e].src3 = src_tag[e][i];
      end

      // a data half keeps the store's own data field
      if (cls_q[e] == OC_STD) begin
        entry_pkt[e].src1 = '0;
        entry_pkt[e].src2 = src_tag[e][0];
      end
    end
  end

  for (genvar l = 0; l < PORTS; l++) begin : g_issue
    sf_iq_issue #(
        .ENTRIES(ENTRIES)
    ) u_issue (
        .grant     (port_grant[l]),
        .pick_ok   (pick_ok),
        .entry_pkt (entry_pkt),
        .pick_valid(pick_valid[l]),
        .pick_pkt  (pick_pkt[l]),
        .pick_idx  (pick_idx[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------
  logic     [ENTRIES-1:0] picked;
  bind_t    [ENTRIES-1:0] pick_port;
  own_t     [ENTRIES-1:0] pick_own;
  logic     [ENTRIES-1:0] left;
  logic     [ENTRIES-1:0] valid_d;
  logic     [ENTRIES-1:0] issued_d;
  logic     [ENTRIES-1:0] sent_d;
  logic     [ENTRIES-1:0] resp_d;
  logic     [ENTRIES-1:0] acc_d;
  div_cnt_t [ENTRIES-1:0] div_cnt_d;
  own_t     [ENTRIES-1:0] own_d;
  logic     [ENTRIES-1:0] own_new_d;
  bind_t    [ENTRIES-1:0] port_d;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      picked[e]    = 1'b0;
      pick_port[e] = '0;
      pick_own[e]  = '0;
      left[e]      = 1'b0;
      for (int l = 0; l < PORTS; l++) begin
        if (port_grant[l][e]) begin
          picked[e]    = pick_ok[e];
          pick_port[e] = bind_t'(l);
          pick_own[e]  = own_t'(own_base(PORT0 + l)) + own_t'(slot_now);
        end
        if (iss_left[l] && iss_idx[l] == iq_idx_t'(e)) left[e] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic rearm;
      logic acc_now;
      logic rej_now;
      logic resp_now;
      logic sent_now;
      logic shadow_clear;

      valid_d[e] = valid_q[e];
      issued_d[e] = issued_q[e];
      sent_d[e] = sent_q[e];
      resp_d[e] = resp_q[e];
      acc_d[e] = acc_q[e];
      div_cnt_d[e] = div_cnt_q[e];
      own_d[e] = own_q[e];
      own_new_d[e] = 1'b0;
      port_d[e] = port_q[e];

      acc_now  = (div_cnt_q[e] == div_cnt_t'(DIV_RESP)) &&
                 ((is_div[e] && div_acc) || (is_fdiv[e] && fdiv_acc));
      rej_now  = (div_cnt_q[e] == div_cnt_t'(DIV_RESP)) &&
                 ((is_div[e] && div_rej) || (is_fdiv[e] && fdiv_rej));
      // A shadow bit returns to a new load one cycle before the outcome of its
      // previous owner, so outcomes are ignored in the cycle after a pick.
      resp_now = is_load[e] && !own_new_q[e] && ld_done[own_q[e]];
      sent_now = sent_q[e] || (issued_q[e] && left[e]);
      rearm = cancel_any[e] || (is_load[e] && !own_new_q[e] && ld_replay[own_q[e]]) || rej_now;
      shadow_clear = (entry_shadow[e] == '0);

      if (kill_hit[e]) begin
        valid_d[e]  = 1'b0;
        issued_d[e] = 1'b0;
      end else if (valid_q[e] && !issued_q[e]) begin
        if (picked[e]) begin
          // Confirmed at pick, unless the op waits for its own outcome
          if (shadow_clear && !is_load[e] && !is_div[e] && !is_fdiv[e] && (!is_st[e] || sent_q[e])) begin
            valid_d[e] = 1'b0;
          end else begin
            issued_d[e]  = 1'b1;
            resp_d[e]    = 1'b0;
            acc_d[e]     = 1'b0;
            div_cnt_d[e] = (is_div[e] || is_fdiv[e]) ? div_cnt_t'(1) : '0;
            own_d[e]     = pick_own[e];
            own_new_d[e] = 1'b1;
            port_d[e]    = pick_port[e];
          end
        end
      end else if (valid_q[e]) begin
        sent_d[e] = sent_now;
        if (rearm) begin
          issued_d[e]  = 1'b0;
          div_cnt_d[e] = '0;
        end else begin
          resp_d[e] = resp_q[e] || resp_now;
          acc_d[e]  = acc_q[e] || acc_now;
          // the count wraps to idle after the answer cycle
          if (div_cnt_q[e] != '0) div_cnt_d[e] = div_cnt_q[e] + 1'b1;
          if (shadow_clear && (!is_load[e] || resp_d[e]) && (!(is_div[e] || is_fdiv[e]) || acc_d[e]) &&
              (!is_st[e] || sent_now)) begin
            valid_d[e]  = 1'b0;
            issued_d[e] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r   <= '0;
      issued_r  <= '0;
      sent_r    <= '0;
      resp_r    <= '0;
      acc_r     <= '0;
      div_cnt_r <= '0;
      own_q     <= '0;
      own_new_r <= '0;
      port_q    <= '0;
    end else begin
      valid_r   <= valid_d;
      issued_r  <= issued_d;
      sent_r    <= sent_d;
      resp_r    <= resp_d;
      acc_r     <= acc_d;
      div_cnt_r <= div_cnt_d;
      own_q     <= own_d;
      own_new_r <= own_new_d;
      port_q    <= port_d;
    end
  end

  // Payload needs no reset, an entry is written before it is valid
  always_ff @(posedge clk) begin
    bind_r       <= bind_q;
    tid_r        <= tid_q;
    seq_r        <= seq_q;
    rob_r        <= rob_q;
    cls_r        <= cls_q;
    func_r       <= func_q;
    dst_r        <= dst_q;
    ckpt_valid_r <= ckpt_valid_q;
    ckpt_r       <= ckpt_q;
  end

  // ---------------------------------------------------------------------------
  // Ports holding kept ops
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < PORTS; l++) begin
      kept[l] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (valid_q[e] && issued_q[e] && port_q[e] == bind_t'(l)) kept[l] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  // Occupancy counts this cycle's writes but drops this cycle's frees only a
  // cycle later, which keeps the allowances on the safe side. Writes are
  // counted by the slots sent to the queue, before the kill compare and the
  // free-entry search, so that the dispatch thread number stays off the path
  // into the counts. A killed slot is counted for that one cycle.
  logic [    ENTRIES-1:0] kill_ld_q;
  logic [    ENTRIES-1:0] kill_st_q;
  cnt_t [NUM_THREADS-1:0] occ_d;
  cnt_t                   used_d;

  always_comb begin
    used_d = cnt_t'($countones(valid_q)) + cnt_t'($countones(ds_valid));
    for (int t = 0; t < NUM_THREADS; t++) begin
      occ_d[t] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (valid_q[e] && tid_q[e] == tid_t'(t)) occ_d[t] += 1'b1;
      end
      for (int s = 0; s < WIDTH; s++) begin
        if (ds_valid[s] && ds_tid[s] == tid_t'(t)) occ_d[t] += 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ       <= '0;
      free_cnt  <= cnt_t'(ENTRIES);
      kill_ld_q <= '0;
      kill_st_q <= '0;
    end else begin
      occ       <= occ_d;
      free_cnt  <= cnt_t'(ENTRIES) - used_d;
      kill_ld_q <= kill_hit & is_load & ~sent_q;
      kill_st_q <= kill_hit & is_st & ~sent_q;
    end
  end

  always_comb begin
    ld_kill_cnt = '0;
    st_kill_cnt = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      ld_kill_cnt += cnt_t'(kill_ld_q[e]);
      st_kill_cnt += cnt_t'(kill_st_q[e]);
    end
  end

endmodule
