// =============================================================================
// sf_thread_sel_run.sv : ops one thread can take within given room
// =============================================================================

module sf_thread_sel_run
  import sf_build_pkg::*, sf_pkg::*, sf_thread_sel_pkg::*;
(
    input logic    [WIDTH-1:0] op_valid,
    input op_dec_t [WIDTH-1:0] op_dec,

    // ---------------------------------------------------------------------------
    // Room for this thread in this group
    // ---------------------------------------------------------------------------
    input num_t                   slots,
    input room_t                  lanes,
    input room_t                  cap_rob,
    input room_t                  cap_ireg,
    input room_t                  cap_freg,
    input room_t                  cap_ldc,
    input room_t                  cap_stc,
    input room_t [NUM_QUEUES-1:0] cap_q,
    input room_t                  ckpt_own,
    input room_t                  ckpt_group,
    input logic                   pref_b,
    input logic                   first,
    input logic                   idle,
    input logic                   fb_free,
    input num_t                   br_room,

    // ---------------------------------------------------------------------------
    // Accepted prefix
    // ---------------------------------------------------------------------------
    output logic   [  WIDTH-1:0] take,
    output logic   [  WIDTH-1:0] to_b,
    output logic   [  WIDTH-1:0] ckpt,
    output logic   [  WIDTH-1:0] fallback,
    output num_t   [NUM_RES-1:0] used,
    output room_t                lanes_used,
    output stall_e               reason
);

  logic   [WIDTH-1:0]                 ok;
  logic   [WIDTH-1:0][NUM_QUEUES-1:0] ins;
  logic   [WIDTH-1:0][           1:0] op_lanes;
  stall_e [WIDTH-1:0]                 why;

  // ---------------------------------------------------------------------------
  // Per-op checks against running totals
  // ---------------------------------------------------------------------------
  // An ALU op goes to the preferred integer queue until that queue's room is
  // used up by earlier ALU ops and ops bound to it, then to the other queue.
  // Within an accepted prefix this is the same as comparing the count of
  // earlier ops that could go to the preferred queue with its room.
  always_comb begin
    room_t cap_pref;
    num_t n_pref;
    num_t n_ireg;
    num_t n_freg;
    num_t n_ldc;
    num_t n_stc;
    num_t n_cbr;
    room_t n_lanes;
    num_t [NUM_QUEUES-1:0] n_q;

    cap_pref = pref_b ? cap_q[Q_INT_B] : cap_q[Q_INT_A];
    n_pref   = '0;
    n_ireg   = '0;
    n_freg   = '0;
    n_ldc    = '0;
    n_stc    = '0;
    n_cbr    = '0;
    n_lanes  = '0;
    n_q      = '0;

    for (int k = 0; k < WIDTH; k++) begin
      op_dec_t d;
      logic    go_pref;
      logic    bound_pref;
      logic    f_serial;
      logic    f_branch;
      logic    f_slots;
      logic    f_rob;
      logic    f_ireg;
      logic    f_freg;
      logic    f_queue;
      logic    f_ldc;
      logic    f_stc;
      logic    ck_room;

      d               = op_dec[k];
      bound_pref      = pref_b ? d.int_b : d.int_a;
      go_pref         = d.alu && (room_t'(n_pref) < cap_pref);
      to_b[k]         = d.alu && (pref_b ? go_pref : !go_pref);

      ins[k]          = '0;
      ins[k][Q_INT_A] = d.int_a || (d.alu && !to_b[k]);
      ins[k][Q_INT_B] = d.int_b || (d.alu && to_b[k]);
      ins[k][Q_MEM]   = d.mem;
      ins[k][Q_FP]    = d.fp;
      if (HAS_STD) ins[k][Q_STD] = d.split;
      op_lanes[k] = d.zero ? 2'd0 : (d.split ? 2'd2 : 2'd1);

      // checkpoint within the thread's allowance and the group's two
      ck_room = room_t'(n_cbr) < ckpt_own;
      ckpt[k] = d.cbr && ck_room && (room_t'(n_cbr) < ckpt_group);
      fallback[k] = d.cbr && !ck_room;

      // A serializing op goes alone, first in the group, with nothing of its
      // thread in flight.
      f_serial = (d.serial && !(k == 0 && first && idle)) || (k > 0 && op_dec[0].serial);
      f_branch = (num_t'(k) >= br_room) ||
                 (d.cbr && !ck_room && !(room_t'(n_cbr) == ckpt_own && fb_free));
      f_slots  = (num_t'(k) >= slots) ||
                 (n_lanes + room_t'(op_lanes[k]) > lanes) ||
                 (d.cbr && ck_room && room_t'(n_cbr) >= ckpt_group);
      f_rob = room_t'(k) >= cap_rob;
      f_ireg = d.ireg && room_t'(n_ireg) >= cap_ireg;
      f_freg = d.freg && room_t'(n_freg) >= cap_freg;
      f_ldc = d.ldc && room_t'(n_ldc) >= cap_ldc;
      f_stc = d.stc && room_t'(n_stc) >= cap_stc;
      f_queue = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (ins[k][q] && room_t'(n_q[q]) >= cap_q[q]) f_queue = 1'b1;
      end

      ok[k] = op_valid[k] && !f_serial && !f_branch && !f_slots && !f_rob && !f_ireg &&
              !f_freg && !f_queue && !f_ldc && !f_stc;

      if (!op_valid[k]) why[k] = STALL_NONE;
      else if (f_serial) why[k] = STALL_SERIAL;
      else if (f_branch) why[k] = STALL_BRCAP;
      else if (f_slots) why[k] = STALL_SLOTS;
      else if (f_rob) why[k] = STALL_ROB;
      else if (f_ireg) why[k] = STALL_IREG;
      else if (f_freg) why[k] = STALL_FREG;
      else if (f_queue) why[k] = STALL_IQ;
      else if (f_ldc) why[k] = STALL_LDQ;
      else if (f_stc) why[k] = STALL_STQ;
      else why[k] = STALL_NONE;

      n_pref  = n_pref + num_t'(bound_pref || d.alu);
      n_ireg  = n_ireg + num_t'(d.ireg);
      n_freg  = n_freg + num_t'(d.freg);
      n_ldc   = n_ldc + num_t'(d.ldc);
      n_stc   = n_stc + num_t'(d.stc);
      n_cbr   = n_cbr + num_t'(d.cbr);
      n_lanes = n_lanes + room_t'(op_lanes[k]);
      for (int q = 0; q < NUM_QUEUES; q++) n_q[q] = n_q[q] + num_t'(ins[k][q]);
    end
  end

  // ---------------------------------------------------------------------------
  // Prefix, stop reason and use
  // ---------------------------------------------------------------------------
  always_comb begin
    logic run;
    run    = 1'b1;
    reason = STALL_NONE;
    for (int k = 0; k < WIDTH; k++) begin
      if (run && !ok[k]) reason = why[k];
      run     = run && ok[k];
      take[k] = run;
    end
  end

  always_comb begin
    used       = '0;
    lanes_used = '0;
    for (int k = 0; k < WIDTH; k++) begin
      if (take[k]) begin
        used[RES_ROB]  = used[RES_ROB] + 1'b1;
        used[RES_IREG] = used[RES_IREG] + num_t'(op_dec[k].ireg);
        used[RES_FREG] = used[RES_FREG] + num_t'(op_dec[k].freg);
        used[RES_CKPT] = used[RES_CKPT] + num_t'(ckpt[k]);
        used[RES_LDC]  = used[RES_LDC] + num_t'(op_dec[k].ldc);
        used[RES_STC]  = used[RES_STC] + num_t'(op_dec[k].stc);
        for (int q = 0; q < NUM_QUEUES; q++) begin
          used[RES_Q0+q] = used[RES_Q0+q] + num_t'(ins[k][q]);
        end
        lanes_used = lanes_used + room_t'(op_lanes[k]);
      end
    end
  end

endmodule
