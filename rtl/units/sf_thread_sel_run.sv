// =============================================================================
// sf_thread_sel_run.sv : ops one thread can take within given room
// =============================================================================

module sf_thread_sel_run
  import sf_build_pkg::*, sf_pkg::*, sf_thread_sel_pkg::*;
(
    input logic    [WIDTH-1:0] op_valid,
    input op_dec_t [WIDTH-1:0] op_dec,

    // ---------------------------------------------------------------------------
    // Room for this thread in this group, bit v set while the room exceeds v
    // ---------------------------------------------------------------------------
    input therm_t                  slots,
    input therm_t                  lanes,
    input therm_t                  cap_rob,
    input therm_t                  cap_ireg,
    input therm_t                  cap_freg,
    input therm_t                  cap_ldc,
    input therm_t                  cap_stc,
    input therm_t [NUM_QUEUES-1:0] cap_q,
    input therm_t                  ckpt_own,
    input therm_t                  ckpt_group,
    input logic                    pref_b,
    input logic                    first,
    input logic                    idle,

    // ---------------------------------------------------------------------------
    // Accepted prefix
    // ---------------------------------------------------------------------------
    output logic   [  WIDTH-1:0] take,
    output logic   [  WIDTH-1:0] to_b,
    output logic   [  WIDTH-1:0] ckpt,
    output logic   [  WIDTH-1:0] fallback,
    output num_t   [NUM_RES-1:0] used,
    output room_t                lanes_used,
    output stall_e               reason,

    // ---------------------------------------------------------------------------
    // Use of every prefix length, and the length taken as a one-hot
    // ---------------------------------------------------------------------------
    output num_t  [WIDTH:0][NUM_RES-1:0] pre_used,
    output room_t [WIDTH:0]              pre_lanes,
    output logic  [WIDTH:0]              stop
);

  typedef num_t [WIDTH:0] pre_t;

  // ---------------------------------------------------------------------------
  // Counts of the ops ahead of each op
  // ---------------------------------------------------------------------------
  // Every count depends on the window alone, so all are formed in parallel
  // and each check of an op is one bit of a room thermometer picked by its
  // count. Position WIDTH holds the count over the whole window.
  pre_t                        n_pref;
  pre_t                        n_other;
  pre_t                        n_ireg;
  pre_t                        n_freg;
  pre_t                        n_ldc;
  pre_t                        n_stc;
  pre_t                        n_cbr;
  pre_t  [NUM_QUEUES-1:0]      n_q;
  room_t [       WIDTH:0]      n_lanes;
  logic  [     WIDTH-1:0][1:0] op_lanes;
  logic  [     WIDTH-1:0]      bound_pref;
  logic  [     WIDTH-1:0]      bound_other;
  // ALU ops ahead that find the preferred queue's room used up, for every
  // room m of that queue
  pre_t  [       WIDTH:0]      n_spill;

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      bound_pref[k]  = pref_b ? op_dec[k].int_b : op_dec[k].int_a;
      bound_other[k] = pref_b ? op_dec[k].int_a : op_dec[k].int_b;
      op_lanes[k]    = op_dec[k].zero ? 2'd0 : 2'd1;
    end

    n_pref  = '0;
    n_other = '0;
    n_ireg  = '0;
    n_freg  = '0;
    n_ldc   = '0;
    n_stc   = '0;
    n_cbr   = '0;
    n_q     = '0;
    n_lanes = '0;
    n_spill = '0;
    for (int k = 1; k <= WIDTH; k++) begin
      n_pref[k]  = n_pref[k-1] + num_t'(bound_pref[k-1] || op_dec[k-1].alu);
      n_other[k] = n_other[k-1] + num_t'(bound_other[k-1]);
      n_ireg[k]  = n_ireg[k-1] + num_t'(op_dec[k-1].ireg);
      n_freg[k]  = n_freg[k-1] + num_t'(op_dec[k-1].freg);
      n_ldc[k]   = n_ldc[k-1] + num_t'(op_dec[k-1].ldc);
      n_stc[k]   = n_stc[k-1] + num_t'(op_dec[k-1].stc);
      n_cbr[k]   = n_cbr[k-1] + num_t'(op_dec[k-1].cbr);
      n_lanes[k] = n_lanes[k-1] + room_t'(op_lanes[k-1]);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic in_q;
        in_q = (q == Q_MEM && op_dec[k-1].mem) || (q == Q_FP && op_dec[k-1].fp) ||
               (HAS_STD && q == Q_STD && op_dec[k-1].split);
        n_q[q][k] = n_q[q][k-1] + num_t'(in_q);
      end
      for (int m = 0; m <= WIDTH; m++) begin
        n_spill[m][k] = n_spill[m][k-1] + num_t'(op_dec[k-1].alu && int'(n_pref[k-1]) >= m);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Room thermometers read at a count
  // ---------------------------------------------------------------------------
  function automatic logic above(therm_t room, num_t n);
    logic a;
    a = 1'b0;
    for (int v = 0; v < WIDTH; v++) begin
      if (n == num_t'(v)) a = room[v];
    end
    return a;
  endfunction

  // room equals n exactly
  function automatic logic equal(therm_t room, num_t n);
    logic a;
    a = (n == '0);
    for (int v = 1; v <= WIDTH; v++) begin
      if (n == num_t'(v)) a = room[v-1];
    end
    return a && !above(room, n);
  endfunction

  // ---------------------------------------------------------------------------
  // Integer queue steering
  // ---------------------------------------------------------------------------
  // An ALU op goes to the preferred integer queue while the ops ahead of it
  // that can go there stay below that queue's room, and to the other queue
  // after. An op bound to the preferred queue fails on that room alone. The
  // other queue holds its bound ops plus the ALU ops that spilled over, whose
  // count depends on the preferred room m, so it is formed for every m and
  // the room picks one.
  therm_t             cap_pref;
  therm_t             cap_other;
  logic   [  WIDTH:0] pref_is;
  logic   [WIDTH-1:0] go_pref;
  logic   [WIDTH-1:0] f_pref;
  logic   [WIDTH-1:0] f_other;

  always_comb begin
    cap_pref  = pref_b ? cap_q[Q_INT_B] : cap_q[Q_INT_A];
    cap_other = pref_b ? cap_q[Q_INT_A] : cap_q[Q_INT_B];
    for (int m = 0; m <= WIDTH; m++) pref_is[m] = equal(cap_pref, num_t'(m));
    for (int k = 0; k < WIDTH; k++) begin
      logic spill;
      go_pref[k] = above(cap_pref, n_pref[k]);
      to_b[k]    = op_dec[k].alu && (pref_b ? go_pref[k] : !go_pref[k]);
      f_pref[k]  = bound_pref[k] && !go_pref[k];
      spill      = 1'b0;
      for (int m = 0; m <= WIDTH; m++) begin
        if (pref_is[m] && !above(cap_other, n_other[k] + n_spill[m][k])) spill = 1'b1;
      end
      f_other[k] = (bound_other[k] || (op_dec[k].alu && !go_pref[k])) && spill;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-op checks
  // ---------------------------------------------------------------------------
  logic   [WIDTH-1:0]                 ok;
  logic   [WIDTH-1:0][NUM_QUEUES-1:0] ins;
  stall_e [WIDTH-1:0]                 why;

  // One branch of a thread without a checkpoint goes in a group, so that
  // the fallback count sees each.
  logic   [WIDTH-1:0]                 fb_ahead;

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      logic  ck_room;
      logic  f_serial;
      logic  f_slots;
      logic  f_rob;
      logic  f_ireg;
      logic  f_freg;
      logic  f_queue;
      logic  f_ldc;
      logic  f_stc;
      room_t lanes_to;

      ins[k]          = '0;
      ins[k][Q_INT_A] = op_dec[k].int_a || (op_dec[k].alu && !to_b[k]);
      ins[k][Q_INT_B] = op_dec[k].int_b || (op_dec[k].alu && to_b[k]);
      ins[k][Q_MEM]   = op_dec[k].mem;
      ins[k][Q_FP]    = op_dec[k].fp;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (HAS_STD && q == Q_STD) ins[k][q] = op_dec[k].split;
      end

      // checkpoint within the thread's allowance and the group's two
      ck_room     = above(ckpt_own, n_cbr[k]);
      ckpt[k]     = op_dec[k].cbr && ck_room && above(ckpt_group, n_cbr[k]);
      fallback[k] = op_dec[k].cbr && !ck_room;

      // A serializing op goes alone, first in the group, with nothing of its
      // thread in flight.
      f_serial    = (op_dec[k].serial && !(k == 0 && first && idle)) || (k > 0 && op_dec[0].serial);
      lanes_to    = n_lanes[k] + room_t'(op_lanes[k]);
      fb_ahead[k] = 1'b0;
      for (int j = 0; j < k; j++) begin
        if (op_dec[j].cbr && !above(ckpt_own, n_cbr[j])) fb_ahead[k] = 1'b1;
      end
      f_slots = !slots[k] || (fallback[k] && fb_ahead[k]) ||
          ((lanes_to != '0) && !above(lanes, num_t'(lanes_to - 1'b1))) ||
          (int'(lanes_to) > WIDTH) || (op_dec[k].cbr && ck_room && !above(ckpt_group, n_cbr[k]));
      f_rob = !cap_rob[k];
      f_ireg = op_dec[k].ireg && !above(cap_ireg, n_ireg[k]);
      f_freg = op_dec[k].freg && !above(cap_freg, n_freg[k]);
      f_ldc = op_dec[k].ldc && !above(cap_ldc, n_ldc[k]);
      f_stc = op_dec[k].stc && !above(cap_stc, n_stc[k]);
      f_queue = f_pref[k] || f_other[k];
      for (int q = Q_MEM; q < NUM_QUEUES; q++) begin
        if (ins[k][q] && (!above(cap_q[q], n_q[q][k]) || (HAS_STD && q == Q_STD && int'(n_q[q][k]) >= STD_LANES))) f_queue = 1'b1;
      end

      ok[k] = op_valid[k] && !f_serial && !f_slots && !f_rob && !f_ireg &&
              !f_freg && !f_queue && !f_ldc && !f_stc;

      if (!op_valid[k]) why[k] = STALL_NONE;
      else if (f_serial) why[k] = STALL_SERIAL;
      else if (f_slots) why[k] = STALL_SLOTS;
      else if (f_rob) why[k] = STALL_ROB;
      else if (f_ireg) why[k] = STALL_IREG;
      else if (f_freg) why[k] = STALL_FREG;
      else if (f_queue) why[k] = STALL_IQ;
      else if (f_ldc) why[k] = STALL_LDQ;
      else if (f_stc) why[k] = STALL_STQ;
      else why[k] = STALL_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefix, stop reason and use
  // ---------------------------------------------------------------------------
  // The prefix is a thermometer, so its end is one-hot and selects the use
  // from the counts at that position. Only the checkpoints and the integer
  // queues depend on the room, and their counts are ready before the prefix.
  always_comb begin
    logic run;
    run = 1'b1;
    for (int k = 0; k < WIDTH; k++) begin
      run     = run && ok[k];
      take[k] = run;
    end
    stop[0] = !take[0];
    for (int e = 1; e < WIDTH; e++) stop[e] = take[e-1] && !take[e];
    stop[WIDTH] = take[WIDTH-1];

    reason = STALL_NONE;
    for (int k = 0; k < WIDTH; k++) begin
      if (stop[k]) reason = stall_e'(reason | why[k]);
    end
  end

  always_comb begin
    pre_used  = '0;
    pre_lanes = n_lanes;
    for (int e = 0; e <= WIDTH; e++) begin
      pre_used[e][RES_ROB]  = num_t'(e);
      pre_used[e][RES_IREG] = n_ireg[e];
      pre_used[e][RES_FREG] = n_freg[e];
      pre_used[e][RES_LDC]  = n_ldc[e];
      pre_used[e][RES_STC]  = n_stc[e];
      for (int q = Q_MEM; q < NUM_QUEUES; q++) pre_used[e][RES_Q0+q] = n_q[q][e];
    end
    for (int e = 1; e <= WIDTH; e++) begin
      pre_used[e][RES_CKPT]       = pre_used[e-1][RES_CKPT] + num_t'(ckpt[e-1]);
      pre_used[e][RES_Q0+Q_INT_A] = pre_used[e-1][RES_Q0+Q_INT_A] + num_t'(ins[e-1][Q_INT_A]);
      pre_used[e][RES_Q0+Q_INT_B] = pre_used[e-1][RES_Q0+Q_INT_B] + num_t'(ins[e-1][Q_INT_B]);
    end
  end

  always_comb begin
    used       = '0;
    lanes_used = '0;
    for (int e = 0; e <= WIDTH; e++) begin
      if (stop[e]) begin
        used       = used | pre_used[e];
        lanes_used = lanes_used | pre_lanes[e];
      end
    end
  end

endmodule
