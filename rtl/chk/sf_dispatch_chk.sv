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
    input logic      [WIDTH-1:0] ds_valid,
    input logic      [WIDTH-1:0] lane_valid,
    input queue_t    [WIDTH-1:0] lane_queue,
    input port_t     [WIDTH-1:0] lane_port,
    input tid_t      [WIDTH-1:0] lane_tid,
    input seq_t      [WIDTH-1:0] lane_seq,
    input rob_id_t   [WIDTH-1:0] lane_rob,
    input op_class_e [WIDTH-1:0] lane_cls,

    // ---------------------------------------------------------------------------
    // Credits and allowances
    // ---------------------------------------------------------------------------
    input logic signed [      SUM_W-1:0]                  ld_total,
    input logic signed [      SUM_W-1:0]                  st_total,
    input cnt_t        [    NUM_RES-1:0][NUM_THREADS-1:0] occ,
    input cnt_t        [    NUM_RES-1:0][NUM_THREADS-1:0] part,
    input cnt_t        [NUM_THREADS-1:0][    NUM_RES-1:0] limit
);

  logic [NUM_QUEUES-1:0][SLOT_W:0] ins;
  logic [     WIDTH-1:0]           paired;

  always_comb begin
    ins = '0;
    for (int l = 0; l < WIDTH; l++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (lane_valid[l] && lane_queue[l] == queue_t'(q)) ins[q] = ins[q] + 1'b1;
      end
    end
  end

  // every store data entry has its address entry in the same group
  always_comb begin
    for (int l = 0; l < WIDTH; l++) begin
      paired[l] = !(lane_valid[l] && lane_cls[l] == OC_STD);
      for (int m = 0; m < WIDTH; m++) begin
        if (lane_valid[l] && lane_cls[l] == OC_STD && lane_valid[m] && m != l &&
            lane_queue[m] == queue_t'(Q_MEM) && lane_rob[m] == lane_rob[l] &&
            lane_tid[m] == lane_tid[l] && lane_seq[m] == lane_seq[l]) begin
          paired[l] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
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
  // Allowances never pass the limit
  // ===========================================================================
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar r = 0; r < NUM_RES; r++) begin : g_res
      a_within_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
        part[r][t] == '0 || (limit[t][r] > occ[r][t] && part[r][t] <= limit[t][r] - occ[r][t]));
    end
  end

endmodule
