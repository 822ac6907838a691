// =============================================================================
// sf_dispatch_chk.sv : dispatch lane, credit and allowance invariants
// =============================================================================

module sf_dispatch_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int SUM_W = 14
) (
    input logic clk,
    input logic rst_n,

    // ---------------------------------------------------------------------------
    // DS writes
    // ---------------------------------------------------------------------------
    input logic      [WIDTH-1:0] rn_valid,
    input tid_t      [WIDTH-1:0] rn_tid,
    input logic      [WIDTH-1:0] rn_alloc,
    input psrc_t     [WIDTH-1:0] rn_dst,
    input psrc_t     [WIDTH-1:0] rn_src1,
    input psrc_t     [WIDTH-1:0] rn_src2,
    input psrc_t     [WIDTH-1:0] rn_src3,
    input logic      [WIDTH-1:0] ds_valid,
    input logic      [WIDTH-1:0] lane_valid,
    input queue_t    [WIDTH-1:0] lane_queue,
    input port_t     [WIDTH-1:0] lane_port,
    input op_class_e [WIDTH-1:0] lane_cls,
    input logic      [WIDTH-1:0] std_valid,

    // ---------------------------------------------------------------------------
    // Credits and allowances
    // ---------------------------------------------------------------------------
    input logic        [      WIDTH-1:0]                  rn1_valid,
    input tid_t        [      WIDTH-1:0]                  rn1_tid,
    input seq_t        [      WIDTH-1:0]                  rn1_seq,
    input uop_t        [      WIDTH-1:0]                  rn1_uop,
    input logic        [      WIDTH-1:0]                  rn2_valid,
    input logic        [      WIDTH-1:0]                  rn2_live,
    input tid_t        [      WIDTH-1:0]                  rn2_tid,
    input logic        [      WIDTH-1:0][    NUM_RES-1:0] rn2_takes,
    input logic        [      WIDTH-1:0]                  ds_stage_valid,
    input tid_t        [      WIDTH-1:0]                  ds_tid,
    input seq_t        [      WIDTH-1:0]                  ds_seq,
    input logic        [      WIDTH-1:0][    NUM_RES-1:0] ds_takes,
    input logic        [      WIDTH-1:0]                  rob_valid,
    input tid_t        [      WIDTH-1:0]                  rob_tid,
    input seq_t        [      WIDTH-1:0]                  rob_seq,
    input op_class_e   [      WIDTH-1:0]                  rob_cls,
    input logic        [NUM_THREADS-1:0]                  kill_valid,
    input seq_t        [NUM_THREADS-1:0]                  kill_seq,
    input logic signed [      SUM_W-1:0]                  ld_total,
    input logic signed [      SUM_W-1:0]                  st_total,
    input cnt_t        [    NUM_RES-1:0][NUM_THREADS-1:0] occ,
    input cnt_t        [    NUM_RES-1:0][NUM_THREADS-1:0] part,
    input cnt_t        [NUM_THREADS-1:0][    NUM_RES-1:0] limit
);

  logic [NUM_QUEUES-1:0][SLOT_W:0] ins;
  logic [     WIDTH-1:0]           paired;
  logic [     WIDTH-1:0]           first_only;

  // Store data lanes count against the STD queue, the first lanes against
  // their own queues.
  always_comb begin
    ins = '0;
    for (int l = 0; l < WIDTH; l++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (lane_valid[l] && lane_queue[l] == queue_t'(q)) ins[q] = ins[q] + 1'b1;
        if (HAS_STD && q == Q_STD && std_valid[l]) ins[q] = ins[q] + 1'b1;
      end
    end
  end

  // Every store data entry has its store or atomic on the same slot's lane,
  // and no first lane carries a data half.
  always_comb begin
    for (int l = 0; l < WIDTH; l++) begin
      paired[l]     = !std_valid[l] ||
                      (lane_valid[l] && lane_queue[l] == queue_t'(Q_MEM) &&
                       (lane_cls[l] == OC_STA || lane_cls[l] == OC_AMO));
      first_only[l] = !(lane_valid[l] && (lane_cls[l] == OC_STD ||
                                          (HAS_STD && lane_queue[l] == queue_t'(Q_STD))));
    end
  end

  // a new register of the group is read only by its own thread
  logic [WIDTH-1:0] own_sources;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      psrc_t [2:0] src;
      src = {rn_src3[i], rn_src2[i], rn_src1[i]};
      own_sources[i] = 1'b1;
      for (int k = 0; k < i; k++) begin
        for (int j = 0; j < 3; j++) begin
          if (rn_valid[i] && src[j].valid && rn_valid[k] && rn_alloc[k] && rn_dst[k].valid &&
              rn_dst[k].tag == src[j].tag && rn_tid[k] != rn_tid[i]) begin
            own_sources[i] = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  a_own_sources :
  assert property (@(posedge clk) disable iff (!rst_n) &own_sources);

  a_rename_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rn_valid == ds_valid);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_inserts :
    assert property (@(posedge clk) disable iff (!rst_n) ins[q] <= (SLOT_W + 1)'(4));
  end

  for (genvar l = 0; l < WIDTH; l++) begin : g_lane
    a_port_of_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
      !lane_valid[l] || (int'(lane_port[l]) < NUM_PORTS &&
                         PORT_QUEUE[int'(lane_port[l]) % NUM_PORTS] == int'(lane_queue[l])));

    a_data_paired :
    assert property (@(posedge clk) disable iff (!rst_n) paired[l]);

    a_data_lane :
    assert property (@(posedge clk) disable iff (!rst_n) first_only[l]);
  end

  // ===========================================================================
  // Credit pools
  // ===========================================================================
  a_ld_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ld_total[SUM_W-1] && ld_total <= (SUM_W)'(LD_CREDITS));

  a_st_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
    !st_total[SUM_W-1] && st_total <= (SUM_W)'(ST_CREDITS));

  // ===========================================================================
  // Credits of each thread through the rename pipeline
  // ===========================================================================
  // Every load or store credit that a thread takes as its op enters RN1 alive
  // leaves exactly once: given back by a kill in RN2 or DS, or held by the op
  // written live into the ROB. The credits still between the two are those
  // of the RN2 and DS registers.
  localparam int FLOW_W = 16;

  typedef logic [FLOW_W-1:0] flow_t;

  function automatic logic is_ld(op_class_e c);
    return (c == OC_LOAD) || (c == OC_AMO);
  endfunction

  function automatic logic is_st(op_class_e c);
    return (c == OC_STORE) || (c == OC_STA) || (c == OC_STD);
  endfunction

  function automatic logic hit(tid_t tid, seq_t seq);
    return kill_valid[tid] && seq_at_or_after(seq, kill_seq[tid]);
  endfunction

  flow_t [NUM_THREADS-1:0] ld_in_q;
  flow_t [NUM_THREADS-1:0] ld_out_q;
  flow_t [NUM_THREADS-1:0] st_in_q;
  flow_t [NUM_THREADS-1:0] st_out_q;
  flow_t [NUM_THREADS-1:0] ld_between;
  flow_t [NUM_THREADS-1:0] st_between;

  always_comb begin
    ld_between = '0;
    st_between = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (rn2_valid[i]) begin
        ld_between[rn2_tid[i]] = ld_between[rn2_tid[i]] + flow_t'(rn2_takes[i][RES_LDC]);
        st_between[rn2_tid[i]] = st_between[rn2_tid[i]] + flow_t'(rn2_takes[i][RES_STC]);
      end
      if (ds_stage_valid[i]) begin
        ld_between[ds_tid[i]] = ld_between[ds_tid[i]] + flow_t'(ds_takes[i][RES_LDC]);
        st_between[ds_tid[i]] = st_between[ds_tid[i]] + flow_t'(ds_takes[i][RES_STC]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ld_in_q  <= '0;
      ld_out_q <= '0;
      st_in_q  <= '0;
      st_out_q <= '0;
    end else begin
      flow_t [NUM_THREADS-1:0] ld_in;
      flow_t [NUM_THREADS-1:0] ld_out;
      flow_t [NUM_THREADS-1:0] st_in;
      flow_t [NUM_THREADS-1:0] st_out;
      ld_in  = ld_in_q;
      ld_out = ld_out_q;
      st_in  = st_in_q;
      st_out = st_out_q;
      for (int i = 0; i < WIDTH; i++) begin
        if (rn1_valid[i] && !hit(rn1_tid[i], rn1_seq[i])) begin
          ld_in[rn1_tid[i]] = ld_in[rn1_tid[i]] + flow_t'(is_ld(rn1_uop[i].cls));
          st_in[rn1_tid[i]] = st_in[rn1_tid[i]] + flow_t'(is_st(rn1_uop[i].cls));
        end
        if (rn2_valid[i] && !rn2_live[i]) begin
          ld_out[rn2_tid[i]] = ld_out[rn2_tid[i]] + flow_t'(rn2_takes[i][RES_LDC]);
          st_out[rn2_tid[i]] = st_out[rn2_tid[i]] + flow_t'(rn2_takes[i][RES_STC]);
        end
        if (ds_stage_valid[i] && hit(ds_tid[i], ds_seq[i])) begin
          ld_out[ds_tid[i]] = ld_out[ds_tid[i]] + flow_t'(ds_takes[i][RES_LDC]);
          st_out[ds_tid[i]] = st_out[ds_tid[i]] + flow_t'(ds_takes[i][RES_STC]);
        end
        if (rob_valid[i] && !hit(rob_tid[i], rob_seq[i])) begin
          ld_out[rob_tid[i]] = ld_out[rob_tid[i]] + flow_t'(is_ld(rob_cls[i]));
          st_out[rob_tid[i]] = st_out[rob_tid[i]] + flow_t'(is_st(rob_cls[i]));
        end
      end
      ld_in_q  <= ld_in;
      ld_out_q <= ld_out;
      st_in_q  <= st_in;
      st_out_q <= st_out;
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_flow
    a_ld_credit_flow :
    assert property (@(posedge clk) disable iff (!rst_n) ld_in_q[t] - ld_out_q[t] == ld_between[t]);

    a_st_credit_flow :
    assert property (@(posedge clk) disable iff (!rst_n) st_in_q[t] - st_out_q[t] == st_between[t]);
  end

  // ===========================================================================
  // Allowances never pass the limit
  // ===========================================================================
  // A partition is formed from the occupancy and limits of the cycle before.
  cnt_t [NUM_RES-1:0][NUM_THREADS-1:0] occ_q;
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] limit_q;

  always_ff @(posedge clk) begin
    occ_q   <= occ;
    limit_q <= limit;
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar r = 0; r < NUM_RES; r++) begin : g_res
      a_within_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
        part[r][t] == '0 ||
        (limit_q[t][r] > occ_q[r][t] && part[r][t] <= limit_q[t][r] - occ_q[r][t]));
    end
  end

endmodule
