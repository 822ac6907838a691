// =============================================================================
// sf_busy_div.sv : divider state, late wakeup and result slot
// =============================================================================

module sf_busy_div
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter op_class_e CLASS   = OC_DIV,
    parameter int        LAT_MIN = DIV_LAT_MIN
) (
    input logic clk,
    input logic rst_n,

    input logic                        iss_valid,
    input op_class_e                   iss_cls,
    input tid_t                        iss_tid,
    input seq_t                        iss_seq,
    input psrc_t                       iss_dst,
    input shadow_t                     iss_shadow,
    input shadow_t                     cancel_mask,
    input shadow_t                     clear_mask,
    input logic      [NUM_THREADS-1:0] kill_valid,
    input seq_t      [NUM_THREADS-1:0] kill_seq,

    // divider report pins, for the divide sent one cycle before
    input logic acc,
    input lat_t acc_lat,
    input logic rej,

    output logic  busy,
    output logic  iq_acc,
    output logic  iq_rej,
    output logic  wk_valid,
    output ptag_t wk_tag,
    output logic  claim_valid,
    output lat_t  claim_ahead
);

  localparam int REPORT_AT = 3;
  localparam int WAKE_AT = 4;

  typedef struct packed {
    logic    valid;
    tid_t    tid;
    seq_t    seq;
    psrc_t   dst;
    shadow_t mask;
  } sent_t;

  typedef struct packed {
    logic  valid;
    tid_t  tid;
    seq_t  seq;
    ptag_t tag;
    lat_t  left;
  } wake_t;

  function automatic logic killed(tid_t tid, seq_t seq);
    return kill_valid[tid] && seq_at_or_after(seq, kill_seq[tid]);
  endfunction

  function automatic lat_t lat_max(lat_t a, lat_t b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Report pins, registered
  // ---------------------------------------------------------------------------
  logic acc_q;
  logic rej_q;
  lat_t lat_q;
  lat_t lat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q <= 1'b0;
      rej_q <= 1'b0;
      lat_q <= lat_t'(LAT_MIN);
    end else begin
      acc_q <= acc;
      rej_q <= rej && !acc;
      lat_q <= acc_lat;
    end
  end

  // A latency under the shortest divide is taken as the shortest
  assign lat = lat_max(lat_q, lat_t'(LAT_MIN));

  // ---------------------------------------------------------------------------
  // Divide in flight, S+2 and S+3
  // ---------------------------------------------------------------------------
  logic  div_now;
  logic  sent_live;
  logic  report_live;
  sent_t sent_q;
  sent_t report_q;

  assign div_now = iss_valid && iss_cls == CLASS;
  assign sent_live = sent_q.valid && !killed(
      sent_q.tid, sent_q.seq
  ) && !(|(sent_q.mask & cancel_mask));
  assign report_live = report_q.valid && !killed(
      report_q.tid, report_q.seq
  ) && !(|(report_q.mask & cancel_mask));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q   <= '0;
      report_q <= '0;
    end else begin
      // a divide dropped in S+1 never reaches the divider
      sent_q.valid   <= div_now && !killed(iss_tid, iss_seq) && !(|(iss_shadow & cancel_mask));
      sent_q.tid     <= iss_tid;
      sent_q.seq     <= iss_seq;
      sent_q.dst     <= iss_dst;
      sent_q.mask    <= iss_shadow & ~clear_mask;

      report_q       <= sent_q;
      report_q.valid <= sent_live;
      report_q.mask  <= sent_q.mask & ~clear_mask;
    end
  end

  assign iq_acc = acc_q && report_live;
  assign iq_rej = rej_q && report_live;

  // ---------------------------------------------------------------------------
  // Divider busy
  // ---------------------------------------------------------------------------
  // The shortest divide is assumed until the report. An accepted divide holds
  // the class until its writeback cycle. A reject means the divider is busy
  // with work the engine cannot see, so the class waits one shortest divide.
  lat_t busy_left_q;
  lat_t busy_next;

  always_comb begin
    busy_next = (busy_left_q != '0) ? busy_left_q - 1'b1 : '0;
    if (div_now) busy_next = lat_max(busy_next, lat_t'(LAT_MIN - 2));
    if (acc_q) busy_next = lat_max(busy_next, lat - lat_t'(WAKE_AT));
    if (rej_q) busy_next = lat_max(busy_next, lat_t'(LAT_MIN - 1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) busy_left_q <= '0;
    else busy_left_q <= busy_next;
  end

  assign busy = (busy_left_q != '0) || div_now;

  // The writeback slot is held even for a killed divide, which the divider may
  // still be finishing.
  assign claim_valid = acc_q;
  assign claim_ahead = lat - lat_t'(REPORT_AT);

  // ---------------------------------------------------------------------------
  // Late wakeup in S+L-1
  // ---------------------------------------------------------------------------
  wake_t wake_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_q <= '0;
    end else if (iq_acc && report_q.dst.valid) begin
      wake_q.valid <= 1'b1;
      wake_q.tid   <= report_q.tid;
      wake_q.seq   <= report_q.seq;
      wake_q.tag   <= report_q.dst.tag;
      wake_q.left  <= lat - lat_t'(WAKE_AT);
    end else if (wake_q.valid) begin
      if (wake_q.left == lat_t'(1) || killed(wake_q.tid, wake_q.seq)) wake_q.valid <= 1'b0;
      wake_q.left <= wake_q.left - 1'b1;
    end
  end

  // A divide killed in its wakeup cycle still wakes, harmless because every
  // consumer of its register is killed with it
  assign wk_valid = wake_q.valid && wake_q.left == lat_t'(1);
  assign wk_tag   = wake_q.tag;

endmodule
