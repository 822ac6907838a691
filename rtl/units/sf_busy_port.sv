// =============================================================================
// sf_busy_port.sv : scheduled wakeups of one issue port
// =============================================================================

module sf_busy_port
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                             iss_valid,
    input op_class_e                        iss_cls,
    input tid_t                             iss_tid,
    input seq_t                             iss_seq,
    input psrc_t                            iss_dst,
    input shadow_t                          iss_shadow,
    input logic      [$clog2(SHADOW_W)-1:0] own_bit,
    input logic      [     NUM_THREADS-1:0] throttle,
    input shadow_t                          cancel_mask,
    input shadow_t                          clear_mask,
    input shadow_t                          clear_prev,
    input logic      [     NUM_THREADS-1:0] kill_valid,
    input seq_t      [     NUM_THREADS-1:0] kill_seq,

    // one-cycle ops, tag again in S+1
    output logic    one_valid,
    output ptag_t   one_tag,
    output shadow_t one_shadow,

    // multiply in S+2, FMA pipe and speculative load in S+3
    output logic    sched_valid,
    output ptag_t   sched_tag,
    output shadow_t sched_shadow,

    // load of a throttled thread, the cycle after its confirmed hit in S+5
    output logic  conf_valid,
    output ptag_t conf_tag
);

  localparam logic [10:0] CLASSES = PORT_CLASSES[PORT];
  localparam bit HAS_ONE = CLASSES[OC_ALU] || CLASSES[OC_BRANCH] || CLASSES[OC_SYS];
  localparam bit HAS_MUL = CLASSES[OC_MUL];
  localparam bit HAS_FMA = CLASSES[OC_FPU];
  localparam bit HAS_LOAD = CLASSES[OC_LOAD] || CLASSES[OC_AMO];
  localparam int STAGES = 4;

  typedef struct packed {
    logic                        valid;
    op_class_e                   cls;
    logic                        load;
    tid_t                        tid;
    seq_t                        seq;
    ptag_t                       tag;
    shadow_t                     mask;
    logic                        thr;
    logic [$clog2(SHADOW_W)-1:0] own;
  } stage_t;

  function automatic logic killed(tid_t tid, seq_t seq);
    return kill_valid[tid] && seq_at_or_after(seq, kill_seq[tid]);
  endfunction

  // ---------------------------------------------------------------------------
  // Packet in S+1
  // ---------------------------------------------------------------------------
  // The wakeup lanes leave without this cycle's kill, cancel and hit clear,
  // because every receiver applies them itself. Only the stage registers
  // take them in.
  logic    pkt_live;
  shadow_t pkt_mask;
  logic    pkt_one;
  logic    pkt_tracked;
  logic    pkt_load;

  assign pkt_mask = iss_shadow & ~clear_prev;
  assign pkt_live = iss_valid && iss_dst.valid && !killed(
      iss_tid, iss_seq
  ) && !(|(iss_shadow & cancel_mask));
  assign pkt_one = HAS_ONE && (iss_cls == OC_ALU || iss_cls == OC_BRANCH || iss_cls == OC_SYS);
  // an atomic's address half wakes like a load
  assign pkt_load = HAS_LOAD && (iss_cls == OC_LOAD || iss_cls == OC_AMO);
  assign pkt_tracked = (HAS_MUL && iss_cls == OC_MUL) || (HAS_FMA && iss_cls == OC_FPU) || pkt_load;

  assign one_valid = iss_valid && iss_dst.valid && pkt_one;
  assign one_tag = iss_dst.tag;
  assign one_shadow = pkt_mask;

  // ---------------------------------------------------------------------------
  // Stages S+2 to S+5
  // ---------------------------------------------------------------------------
  stage_t [STAGES-1:0] stage_q;
  logic   [STAGES-1:0] live;

  always_comb begin
    for (int k = 0; k < STAGES; k++) begin
      live[k] = stage_q[k].valid && !killed(stage_q[k].tid, stage_q[k].seq) &&
          !(|(stage_q[k].mask & cancel_mask));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q[0].valid <= pkt_live && pkt_tracked;
      stage_q[0].cls   <= iss_cls;
      stage_q[0].load  <= pkt_load;
      stage_q[0].tid   <= iss_tid;
      stage_q[0].seq   <= iss_seq;
      stage_q[0].tag   <= iss_dst.tag;
      stage_q[0].mask  <= pkt_mask & ~clear_mask;
      stage_q[0].thr   <= throttle[iss_tid];
      stage_q[0].own   <= own_bit;

      // FMA and loads go on to S+3, throttled loads to S+5
      for (int k = 1; k < STAGES; k++) begin
        stage_q[k] <= stage_q[k-1];
        stage_q[k].mask <= stage_q[k-1].mask & ~clear_mask;
        stage_q[k].valid <= live[k-1] && (k == 1 ? stage_q[0].cls != OC_MUL :
                                          (stage_q[k-1].load && stage_q[k-1].thr));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wakeups
  // ---------------------------------------------------------------------------
  logic mul_now;
  logic late_now;

  assign mul_now = stage_q[0].valid && stage_q[0].cls == OC_MUL;
  assign late_now = stage_q[1].valid &&
      (stage_q[1].cls == OC_FPU || (stage_q[1].load && !stage_q[1].thr));

  always_comb begin
    sched_valid  = mul_now || late_now;
    sched_tag    = mul_now ? stage_q[0].tag : stage_q[1].tag;
    sched_shadow = mul_now ? stage_q[0].mask : stage_q[1].mask;
    if (!mul_now && stage_q[1].load) sched_shadow[stage_q[1].own] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Confirmed wakeup of a throttled load, S+6
  // ---------------------------------------------------------------------------
  // clear_mask carries the load's own bit only when its hit is confirmed. The
  // hit is registered first so that no hit clear reaches a lane in its cycle.
  logic  conf_q;
  ptag_t conf_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conf_q     <= 1'b0;
      conf_tag_q <= '0;
    end else begin
      conf_q <= stage_q[3].valid && !killed(
          stage_q[3].tid, stage_q[3].seq
      ) && clear_mask[stage_q[3].own];
      conf_tag_q <= stage_q[3].tag;
    end
  end

  assign conf_valid = conf_q;
  assign conf_tag   = conf_tag_q;

endmodule
