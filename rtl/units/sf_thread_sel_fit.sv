// =============================================================================
// sf_thread_sel_fit.sv : one thread's fit for the next pick
// =============================================================================

module sf_thread_sel_fit
  import sf_build_pkg::*, sf_pkg::*, sf_thread_sel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---------------------------------------------------------------------------
    // Ops behind the head, staged or arriving
    // ---------------------------------------------------------------------------
    input logic    [2*WIDTH-1:0] ext_valid,
    input op_dec_t [2*WIDTH-1:0] ext_dec,
    input logic                  idle,

    // ---------------------------------------------------------------------------
    // Registered room and the takes of the group in RN1
    // ---------------------------------------------------------------------------
    input logic  [NUM_RES-1:0][3*WIDTH-1:0] own_base,
    input logic  [NUM_RES-1:0][4*WIDTH-1:0] reach_base,
    input num_t  [NUM_RES-1:0]              lag_own,
    input num_t  [NUM_RES-1:0]              lag_all,
    input num_t                             lag_segs,
    input logic  [NUM_RES-1:0][2*WIDTH-1:0] pool_room,
    input logic  [        1:0]              segs_room,
    input room_t                            tail,
    input logic                             int_b_first,

    // ---------------------------------------------------------------------------
    // Pick of this cycle
    // ---------------------------------------------------------------------------
    input logic [WIDTH-1:0] take,
    input logic             open_next,

    // ---------------------------------------------------------------------------
    // Fit for the next cycle
    // ---------------------------------------------------------------------------
    output logic   [WIDTH-1:0]              fit,
    output num_t                            fit_count,
    output logic   [WIDTH-1:0]              fit_to_b,
    output logic   [WIDTH-1:0]              fit_ckpt,
    output logic   [WIDTH-1:0]              fit_fallback,
    output num_t   [  WIDTH:0][NUM_RES-1:0] fit_pre_used,
    output room_t  [  WIDTH:0]              fit_pre_lanes,
    output stall_e                          fit_reason,
    output logic                            fit_short,
    output logic                            fit_rest
);

  // Alternative 0 is the window if the thread takes nothing in this cycle,
  // alternative 1 the window behind its whole fit.
  localparam int ALTS = 2;

  // ===========================================================================
  // Fit registers
  // ===========================================================================
  logic    [  WIDTH-1:0]              fit_q;
  num_t                               count_q;
  logic    [  WIDTH-1:0]              to_b_q;
  logic    [  WIDTH-1:0]              ckpt_q;
  logic    [  WIDTH-1:0]              fallback_q;
  num_t    [    WIDTH:0][NUM_RES-1:0] pre_used_q;
  room_t   [    WIDTH:0]              pre_lanes_q;
  stall_e                             reason_q;
  logic                               short_q;
  logic                               rest_q;

  num_t    [NUM_RES-1:0]              used_q;

  // ===========================================================================
  // Windows of the alternatives
  // ===========================================================================
  logic    [   ALTS-1:0][  WIDTH-1:0] alt_valid;
  op_dec_t [   ALTS-1:0][  WIDTH-1:0] alt_dec;
  num_t    [   ALTS-1:0][NUM_RES-1:0] alt_taken;
  room_t   [   ALTS-1:0]              alt_tail;
  logic    [   ALTS-1:0]              alt_idle;

  always_comb begin
    alt_valid[0] = ext_valid[WIDTH-1:0];
    alt_dec[0]   = ext_dec[WIDTH-1:0];
    alt_valid[1] = '0;
    alt_dec[1]   = '0;
    for (int n = 0; n <= WIDTH; n++) begin
      if (count_q == num_t'(n)) begin
        alt_valid[1] = ext_valid[n+:WIDTH];
        alt_dec[1]   = ext_dec[n+:WIDTH];
      end
    end
    alt_taken[0] = '0;
    alt_taken[1] = used_q;
    alt_tail[0]  = tail;
    alt_tail[1]  = tail_after(tail, count_q);
    alt_idle[0]  = idle;
    alt_idle[1]  = idle && (count_q == '0);
  end

  // ===========================================================================
  // Room of the alternatives
  // ===========================================================================
  // A thread's own takes of this cycle come off its headroom, its reach and
  // the pools. The takes of the other thread of this cycle's group are not
  // known yet and are left out, so the fit can pass the shared room, which
  // the pick checks again.
  therm_t [ALTS-1:0][NUM_RES-1:0] room;
  logic   [ALTS-1:0]              new_seg;

  function automatic therm_t window_of(logic [4*WIDTH-1:0] span, int shift);
    return therm_t'(span >> shift);
  endfunction

  always_comb begin
    new_seg[0] = segs_room[0] && reach_base[RES_ROB][int'(lag_segs)];
    if (room_t'(count_q) > tail) begin
      new_seg[1] = segs_room[1] && reach_base[RES_ROB][int'(lag_segs)+1];
    end else begin
      new_seg[1] = new_seg[0];
    end
    for (int a = 0; a < ALTS; a++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        therm_t head_room;
        therm_t reach_room;
        therm_t shared_room;
        head_room =
            window_of({{WIDTH{1'b0}}, own_base[r]}, int'(lag_own[r]) + int'(alt_taken[a][r]));
        reach_room = window_of(reach_base[r], int'(lag_all[r]) + int'(alt_taken[a][r]));
        shared_room = window_of({{2 * WIDTH{1'b0}}, pool_room[r]}, int'(alt_taken[a][r]));
        room[a][r] = (r == RES_ROB) ? head_room : head_room & reach_room & shared_room;
      end
    end
  end

  // ===========================================================================
  // Runs
  // ===========================================================================
  logic   [ALTS-1:0][  WIDTH-1:0]              run_take;
  logic   [ALTS-1:0][  WIDTH-1:0]              run_to_b;
  logic   [ALTS-1:0][  WIDTH-1:0]              run_ckpt;
  logic   [ALTS-1:0][  WIDTH-1:0]              run_fallback;
  num_t   [ALTS-1:0][NUM_RES-1:0]              run_used;
  stall_e [ALTS-1:0]                           run_reason;
  num_t   [ALTS-1:0][    WIDTH:0][NUM_RES-1:0] run_pre_used;
  room_t  [ALTS-1:0][    WIDTH:0]              run_pre_lanes;

  function automatic therm_t below(int limit);
    therm_t t;
    for (int v = 0; v < WIDTH; v++) t[v] = v < limit;
    return t;
  endfunction

  for (genvar a = 0; a < ALTS; a++) begin : g_alt
    therm_t [NUM_QUEUES-1:0] cap_q;
    therm_t                  cap_rob;
    logic                    pref_b;
    // verilator lint_off UNUSEDSIGNAL
    room_t                   lanes_used;
    logic   [       WIDTH:0] stop;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      for (int q = 0; q < NUM_QUEUES; q++) cap_q[q] = room[a][RES_Q0+q] & below(INS_MAX);
      for (int v = 0; v < WIDTH; v++) begin
        cap_rob[v] = room[a][RES_ROB][v] && (new_seg[a] || v < int'(alt_tail[a]));
      end

      // less occupied integer queue, unless the thread has no room in it
      if (int_b_first) begin
        pref_b = room[a][RES_Q0+Q_INT_B][0] || !room[a][RES_Q0+Q_INT_A][0];
      end else begin
        pref_b = !room[a][RES_Q0+Q_INT_A][0] && room[a][RES_Q0+Q_INT_B][0];
      end
    end

    sf_thread_sel_run u_run (
        .op_valid  (alt_valid[a]),
        .op_dec    (alt_dec[a]),
        .slots     ('1),
        .lanes     ('1),
        .cap_rob   (cap_rob),
        .cap_ireg  (room[a][RES_IREG]),
        .cap_freg  (room[a][RES_FREG]),
        .cap_ldc   (room[a][RES_LDC]),
        .cap_stc   (room[a][RES_STC]),
        .cap_q     (cap_q),
        .ckpt_own  (room[a][RES_CKPT]),
        .ckpt_group(below(CKPT_GROUP)),
        .pref_b    (pref_b),
        .first     (1'b1),
        .idle      (alt_idle[a]),
        .take      (run_take[a]),
        .to_b      (run_to_b[a]),
        .ckpt      (run_ckpt[a]),
        .fallback  (run_fallback[a]),
        .used      (run_used[a]),
        .lanes_used(lanes_used),
        .reason    (run_reason[a]),
        .pre_used  (run_pre_used[a]),
        .pre_lanes (run_pre_lanes[a]),
        .stop      (stop)
    );
  end

  // ===========================================================================
  // Rest of a fit taken in part
  // ===========================================================================
  // Ops of the fit behind a partial pick still fit in the next cycle,
  // because every count ahead of them only shrinks, so the rest of the fit
  // moves to the head of the window with its counts taken from the end of
  // the pick.
  logic  [  WIDTH-1:0]              rest;
  logic  [  WIDTH-1:0]              rest_to_b;
  logic  [  WIDTH-1:0]              rest_ckpt;
  logic  [  WIDTH-1:0]              rest_fallback;
  num_t  [    WIDTH:0][NUM_RES-1:0] rest_pre_used;
  room_t [    WIDTH:0]              rest_pre_lanes;
  num_t  [NUM_RES-1:0]              rest_used;
  logic  [    WIDTH:0]              stop;

  always_comb begin
    num_t  [NUM_RES-1:0] base;
    room_t               base_lanes;
    stop[0] = !take[0];
    for (int e = 1; e < WIDTH; e++) stop[e] = take[e-1] && !take[e];
    stop[WIDTH]    = take[WIDTH-1];

    rest           = '0;
    rest_to_b      = '0;
    rest_ckpt      = '0;
    rest_fallback  = '0;
    rest_pre_used  = '0;
    rest_pre_lanes = '0;
    base           = '0;
    base_lanes     = '0;
    for (int e = 1; e < WIDTH; e++) begin
      if (stop[e]) begin
        base       = base | pre_used_q[e];
        base_lanes = base_lanes | pre_lanes_q[e];
        for (int k = 0; k < WIDTH; k++) begin
          if (e + k < WIDTH) begin
            rest[k]          = rest[k] | fit_q[e+k];
            rest_to_b[k]     = rest_to_b[k] | to_b_q[e+k];
            rest_ckpt[k]     = rest_ckpt[k] | ckpt_q[e+k];
            rest_fallback[k] = rest_fallback[k] | fallback_q[e+k];
          end
        end
        for (int k = 0; k <= WIDTH; k++) begin
          rest_pre_used[k]  = rest_pre_used[k] | pre_used_q[(e+k>WIDTH)?WIDTH : e+k];
          rest_pre_lanes[k] = rest_pre_lanes[k] | pre_lanes_q[(e+k>WIDTH)?WIDTH : e+k];
        end
      end
    end
    for (int k = 0; k <= WIDTH; k++) begin
      for (int r = 0; r < NUM_RES; r++) rest_pre_used[k][r] = rest_pre_used[k][r] - base[r];
      rest_pre_lanes[k] = rest_pre_lanes[k] - base_lanes;
    end
    for (int r = 0; r < NUM_RES; r++) rest_used[r] = used_q[r] - base[r];
  end

  // ===========================================================================
  // Choice by the pick
  // ===========================================================================
  logic took_none;
  logic took_fit;
  logic sel;

  assign took_none = !take[0];
  assign took_fit  = take == fit_q;
  assign sel       = !took_none;

  always_ff @(posedge clk) begin
    if (!rst_n || !open_next) begin
      fit_q      <= '0;
      count_q    <= '0;
      used_q     <= '0;
      pre_used_q <= '0;
      reason_q   <= STALL_SLOTS;
      short_q    <= 1'b0;
      rest_q     <= 1'b0;
    end else if (took_none || took_fit) begin
      fit_q <= run_take[sel];
      count_q <= run_used[sel][RES_ROB];
      used_q <= run_used[sel];
      pre_used_q <= run_pre_used[sel];
      reason_q <= run_reason[sel];
      short_q    <= !run_take[sel][0] && alt_valid[sel][0] && run_reason[sel] != STALL_SERIAL &&
                    run_reason[sel] != STALL_SLOTS;
      rest_q <= 1'b0;
    end else begin
      fit_q      <= rest;
      count_q    <= rest_used[RES_ROB];
      used_q     <= rest_used;
      pre_used_q <= rest_pre_used;
      short_q    <= 1'b0;
      rest_q     <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (took_none || took_fit) begin
      to_b_q      <= run_to_b[sel];
      ckpt_q      <= run_ckpt[sel];
      fallback_q  <= run_fallback[sel];
      pre_lanes_q <= run_pre_lanes[sel];
    end else begin
      to_b_q      <= rest_to_b;
      ckpt_q      <= rest_ckpt;
      fallback_q  <= rest_fallback;
      pre_lanes_q <= rest_pre_lanes;
    end
  end

  assign fit           = fit_q;
  assign fit_count     = count_q;
  assign fit_to_b      = to_b_q;
  assign fit_ckpt      = ckpt_q;
  assign fit_fallback  = fallback_q;
  assign fit_pre_used  = pre_used_q;
  assign fit_pre_lanes = pre_lanes_q;
  assign fit_reason    = reason_q;
  assign fit_short     = short_q;
  assign fit_rest      = rest_q;

endmodule
