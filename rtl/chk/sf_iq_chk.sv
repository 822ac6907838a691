// =============================================================================
// sf_iq_chk.sv : assertions on one issue queue
// =============================================================================

module sf_iq_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter  int Q       = 0,
    parameter  int SRC_INT = 7,
    parameter  int SRC_FP  = 7,
    localparam int PORTS   = Q_PORTS                [Q],
    localparam int ENTRIES = Q_ENTRIES              [Q],
    localparam int SRCS    = Q_SRCS                 [Q],
    localparam int PORT0   = Q_PORT0                [Q],
    localparam int LANES   = (WIDTH < 4) ? WIDTH : 4,
    localparam int OWN_W   = $clog2(SHADOW_W),
    localparam int NSRC    = 3
) (
    input logic clk,
    input logic rst_n,

    // dispatch
    input logic      [WIDTH-1:0]           ds_valid,
    input logic      [WIDTH-1:0]           ds_killed,
    input port_t     [WIDTH-1:0]           ds_port,
    input op_class_e [WIDTH-1:0]           ds_cls,
    input psrc_t     [WIDTH-1:0][NSRC-1:0] ds_src,

    // entries
    input logic      [ENTRIES-1:0]            valid_q,
    input logic      [ENTRIES-1:0]            issued_q,
    input logic      [ENTRIES-1:0]            write,
    input tid_t      [ENTRIES-1:0]            tid_q,
    input seq_t      [ENTRIES-1:0]            seq_q,
    input op_class_e [ENTRIES-1:0]            cls_q,
    input logic      [ENTRIES-1:0][OWN_W-1:0] own_q,
    input logic      [ENTRIES-1:0][      1:0] div_cnt_q,
    input logic      [ENTRIES-1:0]            cancel_any,

    // picks
    input logic [PORTS-1:0][ENTRIES-1:0] port_grant,
    input logic [PORTS-1:0]              pick_valid,
    input pkt_t [PORTS-1:0]              pick_pkt,

    // control
    input logic    [  NUM_PORTS-1:0][NUM_CLASSES-1:0] block,
    input logic    [NUM_THREADS-1:0]                  kill_valid,
    input seq_t    [NUM_THREADS-1:0]                  kill_seq,
    input shadow_t                                    cancel_mask,
    input logic    [   SHADOW_W-1:0]                  ld_replay,
    input logic                                       div_acc,
    input logic                                       div_rej,
    input logic                                       fdiv_acc,
    input logic                                       fdiv_rej
);

  localparam logic [1:0] DIV_RESP = 2'd3;

  function automatic logic killed(tid_t t, seq_t s);
    return kill_valid[t] && seq_at_or_after(s, kill_seq[t]);
  endfunction

  function automatic logic can_run(port_t p, op_class_e c);
    if (c == OC_STORE) return PORT_CLASSES[p][OC_STA] && PORT_CLASSES[p][OC_STD];
    if (int'(c) >= NUM_CLASSES) return 1'b0;
    return PORT_CLASSES[p][c];
  endfunction

  function automatic logic blocked(port_t p, op_class_e c);
    if (c == OC_STORE) return block[p][OC_STA] || block[p][OC_STD];
    if (int'(c) >= NUM_CLASSES) return 1'b1;
    return block[p][c];
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  a_group_writes :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ds_valid) <= LANES)
  else $error("queue %0d: more than %0d writes in one group", Q, LANES);

  a_group_fits :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ds_valid) <= $countones(~valid_q))
  else $error("queue %0d: more writes than free entries", Q);

  for (genvar s = 0; s < WIDTH; s++) begin : g_slot
    a_bind_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      ds_valid[s] && !ds_killed[s] |->
        int'(ds_port[s]) >= PORT0 && int'(ds_port[s]) < PORT0 + PORTS && can_run(
        ds_port[s], ds_cls[s]
    ))
    else $error("queue %0d: slot %0d bound to a port that cannot run it", Q, s);

    // the queue wakes each source only from the files it may name
    for (genvar i = 0; i < SRCS; i++) begin : g_file
      a_src_file :
      assert property (@(posedge clk) disable iff (!rst_n)
        ds_valid[s] && !ds_killed[s] && ds_src[s][i].valid && ds_src[s][i].tag.preg != '0 |->
          (ds_src[s][i].tag.fp ? SRC_FP[i] : SRC_INT[i]))
      else $error("queue %0d: slot %0d source %0d names a file the queue does not wake", Q, s, i);
    end

    for (genvar i = SRCS; i < NSRC; i++) begin : g_extra
      a_src_count :
      assert property (@(posedge clk) disable iff (!rst_n)
        ds_valid[s] && !ds_killed[s] |-> !ds_src[s][i].valid)
      else $error("queue %0d: slot %0d carries source %0d the queue does not hold", Q, s, i);
    end
  end

  // ---------------------------------------------------------------------------
  // Picks
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < PORTS; l++) begin : g_port
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_grant[l]))
    else $error("port %0d: grant is not one-hot", PORT0 + l);

    a_class_free :
    assert property (@(posedge clk) disable iff (!rst_n) pick_valid[l] |-> can_run(
        port_t'(PORT0 + l), pick_pkt[l].cls
    ) && !blocked(
        port_t'(PORT0 + l), pick_pkt[l].cls
    ))
    else $error("port %0d: picked a class blocked on the port", PORT0 + l);

    a_no_cancelled :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid[l] |-> (pick_pkt[l].shadow & cancel_mask) == '0)
    else $error("port %0d: picked an op carrying a cancelled bit", PORT0 + l);

    a_no_killed :
    assert property (@(posedge clk) disable iff (!rst_n) pick_valid[l] |-> !killed(
        pick_pkt[l].tid, pick_pkt[l].seq
    ))
    else $error("port %0d: picked a killed op", PORT0 + l);
  end

  // a spare pick never takes the entry its sibling grants
  for (genvar l = 0; l < PORTS; l++) begin : g_pair
    for (genvar m = l + 1; m < PORTS; m++) begin : g_other
      a_grants_apart :
      assert property (@(posedge clk) disable iff (!rst_n) (port_grant[l] & port_grant[m]) == '0)
      else $error("ports %0d and %0d: both granted one entry", PORT0 + l, PORT0 + m);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // An entry is armed when written and when a cancel, a load replay or a
  // divider reject sends it back. Every pick must find it armed. A replay in
  // the cycle after a pick belongs to the previous owner of the load's bit.
  logic [ENTRIES-1:0] armed_q;
  logic [ENTRIES-1:0] picked;
  logic [ENTRIES-1:0] picked_q;
  logic [ENTRIES-1:0] rearm;
  logic [ENTRIES-1:0] kill_now;
  logic [ENTRIES-1:0] killed_q;
  logic [ENTRIES-1:0] div_wait;
  logic [ENTRIES-1:0] fdiv_wait;
  logic [ENTRIES-1:0] cancel_rearm_q;
  logic [ENTRIES-1:0] cancel_kill_q;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      picked[e] = 1'b0;
      for (int l = 0; l < PORTS; l++) begin
        if (port_grant[l][e] && pick_valid[l]) picked[e] = 1'b1;
      end
      rearm[e] = issued_q[e] &&
                 (cancel_any[e] ||
                  ((cls_q[e] == OC_LOAD || cls_q[e] == OC_AMO) && !picked_q[e] && ld_replay[own_q[e]]) ||
                  (div_cnt_q[e] == DIV_RESP && ((cls_q[e] == OC_DIV && div_rej) ||
                                                (cls_q[e] == OC_FDIV && fdiv_rej))));
      kill_now[e] = valid_q[e] && killed(tid_q[e], seq_q[e]);
      div_wait[e] = valid_q[e] && issued_q[e] && !kill_now[e] && div_cnt_q[e] == DIV_RESP && cls_q[e] == OC_DIV;
      fdiv_wait[e] = valid_q[e] && issued_q[e] && !kill_now[e] && div_cnt_q[e] == DIV_RESP && cls_q[e] == OC_FDIV;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q        <= '0;
      picked_q       <= '0;
      killed_q       <= '0;
      cancel_rearm_q <= '0;
      cancel_kill_q  <= '0;
    end else begin
      armed_q        <= write | rearm | (armed_q & ~picked);
      picked_q       <= picked;
      killed_q       <= kill_now;
      cancel_rearm_q <= valid_q & issued_q & cancel_any & ~kill_now;
      cancel_kill_q  <= valid_q & cancel_any & kill_now;
    end
  end

  a_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n) (picked & ~armed_q) == '0)
  else $error("queue %0d: an entry issued twice without a cancel or replay", Q);

  // a cancel sends an issued entry back to waiting, unless a kill drops it
  a_cancel_rearms :
  assert property (@(posedge clk) disable iff (!rst_n) (cancel_rearm_q & ~(valid_q & ~issued_q)) == '0)
  else $error("queue %0d: a cancelled entry was not re-armed", Q);

  a_kill_beats_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) (cancel_kill_q & valid_q) == '0)
  else $error("queue %0d: an entry cancelled and killed in one cycle was kept", Q);

  a_issued_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (issued_q & ~valid_q) == '0)
  else $error("queue %0d: issued state on a free entry", Q);

  a_kill_frees :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_q & killed_q) == '0)
  else $error("queue %0d: killed entry kept", Q);

  a_div_answer :
  assert property (@(posedge clk) disable iff (!rst_n) div_wait != '0 |-> div_acc ^ div_rej)
  else $error("queue %0d: divide not answered three cycles after its pick", Q);

  a_fdiv_answer :
  assert property (@(posedge clk) disable iff (!rst_n) fdiv_wait != '0 |-> fdiv_acc ^ fdiv_rej)
  else $error("queue %0d: FP divide not answered three cycles after its pick", Q);

endmodule
