// =============================================================================
// sf_thread_sel_pkg.sv : op decode and takes for select and dispatch
// =============================================================================

package sf_thread_sel_pkg;

  import sf_build_pkg::*;
  import sf_pkg::*;

  // ---------------------------------------------------------------------------
  // Group rules
  // ---------------------------------------------------------------------------
  localparam int STG_DEPTH = 2 * WIDTH;
  localparam int INS_MAX = 4;
  localparam int CKPT_GROUP = 2;
  localparam int RANKS = (NUM_THREADS < 4) ? NUM_THREADS : 4;

  // Room seen by the slot assignment saturates here, above any group's take
  // plus the take of the group ahead of it.
  localparam int ROOM_W = 4;
  localparam int ROOM_MAX = (1 << ROOM_W) - 1;
  localparam int NUM_W = $clog2(WIDTH + 1);

  typedef logic [ROOM_W-1:0] room_t;
  typedef logic [NUM_W-1:0] num_t;

  // Room as a thermometer, bit v set while the room exceeds v
  typedef logic [WIDTH-1:0] therm_t;

  // ---------------------------------------------------------------------------
  // Decoded op, written with the op into staging
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic zero;
    logic ireg;
    logic freg;
    logic cbr;
    logic serial;
    logic ldc;
    logic stc;
    logic split;
    logic alu;
    logic int_a;
    logic int_b;
    logic mem;
    logic fp;
  } op_dec_t;

  function automatic logic cls_is_store(op_class_e c);
    return (c == OC_STORE) || (c == OC_STA) || (c == OC_STD);
  endfunction

  function automatic op_dec_t op_decode(uop_t u);
    op_dec_t d;
    logic    store;
    logic    amo;
    store    = cls_is_store(u.cls);
    amo      = (u.cls == OC_AMO);
    d        = '0;
    d.zero   = uop_is_zero_idiom(u);
    d.ireg   = uop_writes_int(u) && !d.zero;
    d.freg   = uop_writes_fp(u);
    d.cbr    = uop_is_cond_branch(u);
    d.serial = uop_is_serial(u);
    d.ldc    = (u.cls == OC_LOAD) || amo;
    d.stc    = store;
    d.split  = HAS_STD && (store || amo);
    d.int_a  = (u.cls == OC_MUL) || (u.cls == OC_DIV) || (u.cls == OC_SYS);
    d.int_b  = (u.cls == OC_BRANCH);
    d.mem    = (u.cls == OC_LOAD) || store || amo;
    d.fp     = (u.cls == OC_FPU) || (u.cls == OC_FDIV);
    d.alu    = !d.zero && !d.int_a && !d.int_b && !d.mem && !d.fp;
    return d;
  endfunction

  // queue of the first (or only) entry, INT_A for an op with none
  function automatic queue_t op_queue(op_dec_t d, logic to_b);
    if (d.mem) return queue_t'(Q_MEM);
    if (d.fp) return queue_t'(Q_FP);
    if (d.int_b || (d.alu && to_b)) return queue_t'(Q_INT_B);
    return queue_t'(Q_INT_A);
  endfunction

  function automatic logic op_has_queue(op_dec_t d);
    return !d.zero;
  endfunction

  // queue entries, registers, credits and checkpoint of one op
  function automatic logic [NUM_RES-1:0] op_takes(op_dec_t d, logic ckpt, queue_t q);
    logic [NUM_RES-1:0] t;
    t           = '0;
    t[RES_ROB]  = 1'b1;
    t[RES_IREG] = d.ireg;
    t[RES_FREG] = d.freg;
    t[RES_CKPT] = ckpt;
    t[RES_LDC]  = d.ldc;
    t[RES_STC]  = d.stc;
    for (int k = 0; k < NUM_QUEUES; k++) begin
      t[RES_Q0+k] = (op_has_queue(d) && q == queue_t'(k)) || (d.split && k == Q_STD);
    end
    return t;
  endfunction

  // largest take of one resource by one whole group
  function automatic int group_max(int r);
    if (r == RES_CKPT) return CKPT_GROUP;
    if (r == RES_LDC || r == RES_STC || r >= RES_Q0) return INS_MAX;
    return WIDTH;
  endfunction

  // tail segment room after n more entries, a group never passing one segment
  function automatic room_t tail_after(room_t room, num_t n);
    return (room_t'(n) <= room) ? room - room_t'(n) : room + room_t'(SEG_ENTRIES) - room_t'(n);
  endfunction

  function automatic room_t room_sat(cnt_t v);
    return (v > cnt_t'(ROOM_MAX)) ? room_t'(ROOM_MAX) : room_t'(v);
  endfunction

  function automatic room_t room_min(room_t a, room_t b);
    return (a < b) ? a : b;
  endfunction

  // a - b, floored at zero
  function automatic room_t room_sub(room_t a, room_t b);
    return (a > b) ? a - b : '0;
  endfunction

endpackage
