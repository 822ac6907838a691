// =============================================================================
// sf_slots_bind.sv : rename slot and queue hold monitors
// =============================================================================

// =============================================================================
// Running counts, read by the testbench at the ends of the rate window
// =============================================================================
package sf_slots_pkg;

  import sf_build_pkg::*;
  import sf_pkg::*;

  typedef enum int {
    C_FILLED,
    C_EMPTY,
    C_PACKING,
    C_GUARD,
    C_OWN,
    C_QUEUE0,
    C_QUEUE1,
    C_QUEUE2,
    C_QUEUE3,
    C_QUEUE4,
    C_ROB,
    C_IREG,
    C_FREG,
    C_LD_CREDIT,
    C_ST_CREDIT,
    C_CKPT,
    C_RECOVERY,
    C_LANES,
    C_INSERTS,
    C_SERIAL,
    C_STATE,
    C_FIT_TIMING,
    C_NONE
  } cause_e;

  localparam int CAUSES = int'(C_NONE);

  bit     enabled;
  longint cycles;
  longint slots      [CAUSES];
  longint own_by_res [NUM_RES];
  longint behind     [CAUSES];
  longint by_reason  [16][CAUSES+1];
  longint unseen;
  longint misaligned;

  // Queue entries: first issue and free events with their summed ages
  longint issue_count  [NUM_QUEUES];
  longint wait_sum     [NUM_QUEUES];
  longint free_count   [NUM_QUEUES];
  longint after_sum    [NUM_QUEUES];
  longint unissued     [NUM_QUEUES];

  function automatic string cause_name(int c);
    case (c)
      C_FILLED:     return "filled";
      C_EMPTY:      return "no_op_staged";
      C_PACKING:    return "packing";
      C_GUARD:      return "guard_band";
      C_OWN:        return "own_limit";
      C_ROB:        return "rob";
      C_IREG:       return "int_registers";
      C_FREG:       return "fp_registers";
      C_LD_CREDIT:  return "load_credits";
      C_ST_CREDIT:  return "store_credits";
      C_CKPT:       return "checkpoints";
      C_RECOVERY:   return "recovery_walk";
      C_LANES:      return "lanes";
      C_INSERTS:    return "queue_inserts";
      C_SERIAL:     return "serialization";
      C_STATE:      return "thread_state";
      C_FIT_TIMING: return "fit_timing";
      default:      return {"queue_", queue_name(c - int'(C_QUEUE0))};
    endcase
  endfunction

  function automatic string queue_name(int q);
    if (q == Q_INT_A) return "int_a";
    if (q == Q_INT_B) return "int_b";
    if (q == Q_MEM) return "mem";
    if (q == Q_STD) return "std";
    if (q == Q_FP) return "fp";
    return "none";
  endfunction

  function automatic string res_name(int r);
    case (r)
      RES_ROB:  return "rob";
      RES_IREG: return "int_registers";
      RES_FREG: return "fp_registers";
      RES_CKPT: return "checkpoints";
      RES_LDC:  return "load_credits";
      RES_STC:  return "store_credits";
      default:  return {"queue_", queue_name(r - RES_Q0)};
    endcase
  endfunction

endpackage

// =============================================================================
// Rename slots, charged once per cycle against the group in RN1
// =============================================================================
// The group in RN1 was picked in the cycle before, against the allowances of
// the cycle before that, so the window and the allowances are delayed here
// as in the thread select checker. Every empty slot goes to one cause:
//
//   no thread with a staged op left out       no op staged
//   a left-out op passes every check below    packing
//   otherwise                                 the cause of the thread that
//                                             filled the last slot, or the
//                                             first cause in table order
//
// The cause of a thread comes from its stall reason. Slots and resource
// reasons are refined on its first op left out: lanes, checkpoints, then
// for each resource in the order of the stall checks the own headroom (own
// limit), the free pool (that resource) and the reach (guard band).
module sf_slots_mon
  import sf_build_pkg::*, sf_pkg::*, sf_thread_sel_pkg::*, sf_slots_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input stall_e  [NUM_THREADS-1:0]               stall,
    input logic    [      WIDTH-1:0]               g_valid,
    input tid_t    [      WIDTH-1:0]               g_tid,
    input uop_t    [      WIDTH-1:0]               g_uop,
    input logic    [      WIDTH-1:0]               g_ckpt,
    input queue_t  [      WIDTH-1:0]               g_queue,
    input logic    [NUM_THREADS-1:0][WIDTH-1:0]    win_valid,
    input op_dec_t [NUM_THREADS-1:0][WIDTH-1:0]    win_dec,
    input cnt_t    [NUM_THREADS-1:0][NUM_RES-1:0]  allow,
    input cnt_t    [NUM_THREADS-1:0][NUM_RES-1:0]  reach,
    input cnt_t    [    NUM_RES-1:0]               pool,
    input logic                                    int_b_first
);

  // Pick cycle and the cycle before it
  logic    [NUM_THREADS-1:0][WIDTH-1:0]   win_valid_q;
  op_dec_t [NUM_THREADS-1:0][WIDTH-1:0]   win_dec_q;
  logic                                   int_b_first_q;
  cnt_t    [NUM_THREADS-1:0][NUM_RES-1:0] allow_q, allow_qq;
  cnt_t    [NUM_THREADS-1:0][NUM_RES-1:0] reach_q, reach_qq;
  cnt_t    [    NUM_RES-1:0]              pool_q;

  // Takes of the group in RN1 and of the three groups before it
  int own_now   [NUM_THREADS][NUM_RES];
  int total_now [NUM_RES];
  int own_lag   [3][NUM_THREADS][NUM_RES];
  int total_lag [3][NUM_RES];
  int lanes_now;
  int ckpts_now;
  int taken     [NUM_THREADS];
  bit bare_cbr  [NUM_THREADS];

  // Resource that cut each thread's own headroom
  int own_res   [NUM_THREADS];

  // ---------------------------------------------------------------------------
  // One resource of one op
  // ---------------------------------------------------------------------------
  function automatic int room_cause(int t, int r, int resource_cause);
    int own_room;
    int pool_room;
    int reach_room;

    own_room = int'(allow_qq[t][r]) - own_now[t][r];
    for (int g = 0; g < 3; g++) own_room -= own_lag[g][t][r];
    if (own_room < 1) begin
      own_res[t] = r;
      return C_OWN;
    end

    // ROB reach and pool count segments, which the entry takes do not show
    if (r == RES_ROB) return C_NONE;

    pool_room = int'(pool_q[r]) - total_now[r] - total_lag[0][r] - total_lag[1][r];
    if (pool_room < 1) return resource_cause;
    reach_room = int'(reach_qq[t][r]) - total_now[r];
    for (int g = 0; g < 3; g++) reach_room -= total_lag[g][r];
    if (reach_room < 1) return C_GUARD;
    return C_NONE;
  endfunction

  function automatic int queue_cause(int t, int q);
    if (total_now[RES_Q0+q] >= INS_MAX) return C_INSERTS;
    return room_cause(t, RES_Q0 + q, int'(C_QUEUE0) + q);
  endfunction

  // ---------------------------------------------------------------------------
  // First op of a thread left out of the group
  // ---------------------------------------------------------------------------
  function automatic int op_cause(int t, op_dec_t d);
    int lanes;
    int cause;

    lanes = d.zero ? 0 : 1;
    if (lanes_now + lanes > WIDTH) return C_LANES;
    if (d.cbr && (ckpts_now >= CKPT_GROUP || bare_cbr[t])) return C_CKPT;

    cause = room_cause(t, RES_ROB, C_ROB);
    if (cause == C_NONE && d.ireg) cause = room_cause(t, RES_IREG, C_IREG);
    if (cause == C_NONE && d.freg) cause = room_cause(t, RES_FREG, C_FREG);

    // An ALU op is short of queue room only when both integer queues are
    if (cause == C_NONE && op_has_queue(d)) begin
      if (d.alu) begin
        int cause_a = queue_cause(t, Q_INT_A);
        int res_a   = own_res[t];
        int cause_b = queue_cause(t, Q_INT_B);
        if (cause_a != C_NONE && cause_b != C_NONE) begin
          cause = int_b_first_q ? cause_b : cause_a;
          if (!int_b_first_q) own_res[t] = res_a;
        end
      end else begin
        cause = queue_cause(t, int'(op_queue(d, 1'b0)));
      end
      if (cause == C_NONE && d.split) cause = queue_cause(t, Q_STD);
    end

    if (cause == C_NONE && d.ldc) cause = room_cause(t, RES_LDC, C_LD_CREDIT);
    if (cause == C_NONE && d.stc) cause = room_cause(t, RES_STC, C_ST_CREDIT);
    return cause;
  endfunction

  function automatic int thread_cause(int t);
    int cause;

    case (stall[t])
      STALL_NONE, STALL_EMPTY: return C_NONE;
      STALL_RECOV:             return C_RECOVERY;
      STALL_STATE:             return C_STATE;
      STALL_SERIAL:            return C_SERIAL;
      STALL_BRCAP:             return C_CKPT;
      default: ;
    endcase

    // A thread can report a reason for an op that entered staging in the
    // pick cycle. No such op could be picked, so the thread had none staged.
    if (taken[t] >= WIDTH || !win_valid_q[t][taken[t]]) begin
      unseen++;
      return C_NONE;
    end
    cause = op_cause(t, win_dec_q[t][taken[t]]);
    if (cause != C_NONE) return cause;
    if (stall[t] == STALL_SLOTS) return C_PACKING;
    if (stall[t] == STALL_ROB) return C_ROB;
    return C_FIT_TIMING;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int filled;
    int charged;
    int ranked;
    int owner;
    int cause [NUM_THREADS];
    op_dec_t            d;
    logic [NUM_RES-1:0] takes;
    int                 tid;

    // Takes of the group
    filled    = 0;
    lanes_now = 0;
    ckpts_now = 0;
    foreach (own_now[t, r]) own_now[t][r] = 0;
    foreach (total_now[r]) total_now[r] = 0;
    foreach (taken[t]) begin
      taken[t]    = 0;
      bare_cbr[t] = 1'b0;
      own_res[t]  = -1;
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (g_valid[i]) begin
        d     = op_decode(g_uop[i]);
        takes = op_takes(d, g_ckpt[i], g_queue[i]);
        tid   = int'(g_tid[i]);
        if (rst_n && enabled && (!win_valid_q[tid][taken[tid]] || win_dec_q[tid][taken[tid]] != d))
          misaligned++;
        filled++;
        taken[tid]++;
        lanes_now += d.zero ? 0 : 1;
        ckpts_now += int'(g_ckpt[i]);
        if (d.cbr && !g_ckpt[i]) bare_cbr[tid] = 1'b1;
        for (int r = 0; r < NUM_RES; r++) begin
          own_now[tid][r] += int'(takes[r]);
          total_now[r]  += int'(takes[r]);
        end
      end
    end

    // Charge the empty slots
    if (rst_n && enabled) begin
      charged = C_NONE;
      owner   = -1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        cause[t] = thread_cause(t);
        by_reason[int'(stall[t])][cause[t]]++;
      end
      if (filled < WIDTH) begin
        if (filled > 0 && cause[int'(g_tid[filled-1])] != C_NONE &&
            cause[int'(g_tid[filled-1])] != C_PACKING) begin
          owner   = int'(g_tid[filled-1]);
          charged = cause[owner];
        end
        if (charged == C_NONE) begin
          for (int t = 0; t < NUM_THREADS; t++) begin
            if (cause[t] != C_PACKING && cause[t] < charged) begin
              owner   = t;
              charged = cause[t];
            end
          end
        end
        if (charged == C_NONE) charged = C_EMPTY;

        // Packing wins, and what stopped the others is kept beside it
        ranked = charged;
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (cause[t] == C_PACKING) charged = C_PACKING;
        end
        if (charged == C_PACKING) behind[ranked] += 64'(WIDTH) - 64'(filled);
        slots[charged] += 64'(WIDTH) - 64'(filled);
        if (charged == C_OWN) own_by_res[own_res[owner]] += 64'(WIDTH) - 64'(filled);
      end
      slots[C_FILLED] += 64'(filled);
      cycles++;
    end

    // Age the takes and the pick-cycle state
    for (int g = 2; g > 0; g--) begin
      own_lag[g]   = own_lag[g-1];
      total_lag[g] = total_lag[g-1];
    end
    own_lag[0]   = own_now;
    total_lag[0] = total_now;
    if (!rst_n) begin
      foreach (own_lag[g, t, r]) own_lag[g][t][r] = 0;
      foreach (total_lag[g, r]) total_lag[g][r] = 0;
    end
    win_valid_q   = win_valid;
    win_dec_q     = win_dec;
    int_b_first_q = int_b_first;
    allow_qq      = allow_q;
    allow_q       = allow;
    reach_qq      = reach_q;
    reach_q       = reach;
    pool_q        = pool;
  end

endmodule

// =============================================================================
// Issue queue entries, write to first issue and first issue to free
// =============================================================================
module sf_iq_hold_mon
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter  int Q       = 0,
    localparam int PORTS   = Q_PORTS  [Q],
    localparam int ENTRIES = Q_ENTRIES[Q]
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [  ENTRIES-1:0]            valid_q,
    input logic [  ENTRIES-1:0]            write,
    input logic [    PORTS-1:0][ENTRIES-1:0] port_grant,
    input logic [    PORTS-1:0]              pick_valid
);

  longint     now;
  longint     written_at [ENTRIES];
  longint     issued_at  [ENTRIES];
  logic [ENTRIES-1:0] issued;
  logic [ENTRIES-1:0] held;

  always @(posedge clk) begin
    logic granted;

    if (!rst_n) begin
      issued = '0;
      held   = '0;
    end else begin
      now++;
      for (int e = 0; e < ENTRIES; e++) begin
        granted = 1'b0;
        for (int l = 0; l < PORTS; l++) granted |= port_grant[l][e] && pick_valid[l];

        // Freed in the cycle before
        if (held[e] && !valid_q[e]) begin
          if (issued[e]) begin
            sf_slots_pkg::free_count[Q]++;
            sf_slots_pkg::after_sum[Q] += now - issued_at[e];
          end else begin
            sf_slots_pkg::unissued[Q]++;
          end
          issued[e] = 1'b0;
        end

        if (valid_q[e] && granted && !issued[e]) begin
          issued[e]    = 1'b1;
          issued_at[e] = now;
          sf_slots_pkg::issue_count[Q]++;
          sf_slots_pkg::wait_sum[Q] += now - written_at[e];
        end

        if (write[e]) begin
          written_at[e] = now;
          issued[e]     = 1'b0;
        end
      end
      held = valid_q;
    end
  end

endmodule

// =============================================================================
// Binds
// =============================================================================
bind sf_engine sf_slots_mon u_sf_slots_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .stall      (stat.stall),
    .g_valid    (ts_grp.valid),
    .g_tid      (ts_grp.tid),
    .g_uop      (ts_grp.uop),
    .g_ckpt     (ts_grp.ckpt),
    .g_queue    (ts_grp.queue),
    .win_valid  (u_thread_sel.win_valid),
    .win_dec    (u_thread_sel.win_dec),
    .allow      (allowance.allow),
    .reach      (allowance.reach),
    .pool       (allowance.pool),
    .int_b_first(allowance.int_b_first)
);

bind sf_iq_queue sf_iq_hold_mon #(
    .Q(Q)
) u_sf_iq_hold_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_q   (valid_q),
    .write     (write),
    .port_grant(port_grant),
    .pick_valid(pick_valid)
);
