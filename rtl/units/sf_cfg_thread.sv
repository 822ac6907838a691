// =============================================================================
// sf_cfg_thread.sv : one thread's online, park and offline sequence
// =============================================================================

module sf_cfg_thread
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int BOUND_W      = 16,
    parameter bit RESET_ACTIVE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // targets
    input logic               mode_allows,
    input logic               room,
    input logic               park_req,
    input logic               offline_req,
    input logic               flush_mode,
    input logic [BOUND_W-1:0] drain_bound,

    // recovery handshakes
    input  logic idle,
    input  logic flush_ack,
    input  logic release_done,
    output logic flush_req,
    output logic flush_report,
    output logic release_req,

    // state
    output thread_state_e state,
    output logic          init,
    output logic          stable
);

  typedef enum logic [2:0] {
    PH_OFFLINE = 3'd0,
    PH_INIT    = 3'd1,
    PH_ACTIVE  = 3'd2,
    PH_DRAIN   = 3'd3,
    PH_FLUSH   = 3'd4,
    PH_SETTLE  = 3'd5,
    PH_PARKED  = 3'd6,
    PH_RELEASE = 3'd7
  } phase_e;

  phase_e               phase_q;
  phase_e               phase_d;
  logic   [BOUND_W-1:0] drained_q;
  logic                 report_q;
  logic                 want_online;
  logic                 drain_over;

  assign want_online = mode_allows && !offline_req;

  // A bound of zero behaves as one.
  assign drain_over  = drained_q >= drain_bound;

  // ---------------------------------------------------------------------------
  // Next phase
  // ---------------------------------------------------------------------------
  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PH_OFFLINE: begin
        if (want_online && room) phase_d = PH_INIT;
      end
      PH_INIT: begin
        if (!want_online) phase_d = PH_OFFLINE;
        else if (park_req) phase_d = PH_PARKED;
        else phase_d = PH_ACTIVE;
      end
      PH_ACTIVE: begin
        if (!want_online || park_req) phase_d = flush_mode ? PH_FLUSH : PH_DRAIN;
      end
      PH_DRAIN: begin
        if (idle || drain_over || flush_mode) phase_d = PH_FLUSH;
      end
      PH_FLUSH: begin
        if (flush_ack) phase_d = PH_SETTLE;
      end
      PH_SETTLE: begin
        if (idle) begin
          if (!want_online) phase_d = PH_RELEASE;
          else if (park_req) phase_d = PH_PARKED;
          else phase_d = PH_ACTIVE;
        end
      end
      PH_PARKED: begin
        if (!want_online) phase_d = PH_RELEASE;
        else if (!park_req) phase_d = PH_ACTIVE;
      end
      PH_RELEASE: begin
        if (release_done) phase_d = PH_OFFLINE;
      end
      default: phase_d = PH_OFFLINE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  // The trap report is asked for only when the thread stays online, and the
  // choice is frozen while the flush request is up.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q   <= RESET_ACTIVE ? PH_ACTIVE : PH_OFFLINE;
      drained_q <= '0;
      report_q  <= 1'b0;
    end else begin
      phase_q <= phase_d;
      if (phase_q != PH_DRAIN) drained_q <= BOUND_W'(1);
      else if (!drain_over) drained_q <= drained_q + 1'b1;
      if (phase_q != PH_FLUSH) report_q <= want_online;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (phase_q)
      PH_OFFLINE, PH_INIT:           state = TS_OFFLINE;
      PH_ACTIVE:                     state = TS_ACTIVE;
      PH_DRAIN, PH_FLUSH, PH_SETTLE: state = TS_STOPPING;
      PH_PARKED:                     state = TS_PARKED;
      default:                       state = TS_RELEASING;
    endcase
  end

  assign init = phase_q == PH_INIT;
  assign flush_req = phase_q == PH_FLUSH;
  assign flush_report = (phase_q == PH_FLUSH) && report_q;
  assign release_req = phase_q == PH_RELEASE;

  assign stable = (phase_q == PH_ACTIVE && want_online && !park_req) ||
                  (phase_q == PH_PARKED && want_online && park_req) ||
                  (phase_q == PH_OFFLINE && !want_online);

endmodule
