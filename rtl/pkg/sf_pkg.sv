// =============================================================================
// sf_pkg.sv : common types, op classes and sequence arithmetic
// =============================================================================

package sf_pkg;

  import sf_build_pkg::*;

  // ---------------------------------------------------------------------------
  // Derived widths
  // ---------------------------------------------------------------------------
  localparam int TID_W      = (NUM_THREADS > 1) ? $clog2(NUM_THREADS) : 1;
  localparam int SLOT_W     = $clog2(WIDTH);
  localparam int SEG_W      = $clog2(ROB_SEGS);
  localparam int OFF_W      = $clog2(SEG_ENTRIES);
  localparam int ROB_ID_W   = SEG_W + OFF_W;
  localparam int CKPT_W     = $clog2(CKPTS);
  localparam int PORT_W     = $clog2(NUM_PORTS);
  localparam int QUEUE_W    = $clog2(NUM_QUEUES);
  localparam int IQ_MAX     = 32;
  localparam int IQ_IDX_W   = $clog2(IQ_MAX);
  localparam int AREG_W     = 5;
  localparam int FUNC_W     = 6;
  localparam int IMM_W      = 32;
  localparam int BRTAG_W    = 8;
  localparam int CAUSE_W    = 5;
  localparam int FFLAGS_W   = 5;
  localparam int NUM_AREGS  = 32;
  localparam int MAP_ENTRIES = 2 * NUM_AREGS;

  // Load shadows: one bit per load port and shadow slot
  localparam int SHADOW_SLOTS = 4;
  localparam int SHADOW_W     = NUM_LD_PORTS * SHADOW_SLOTS;

  // Replays of one thread in a cycle: a dropped packet on every port and a
  // bank-conflict load sent back on every load port
  localparam int REPLAY_W     = $clog2(NUM_PORTS + NUM_LD_PORTS + 1);

  // Fixed latencies from select to scheduled wakeup
  localparam int LAT_ALU      = 1;
  localparam int LAT_MUL      = 3;
  localparam int LAT_FMA      = 4;
  localparam int LAT_LOAD     = 4;
  localparam int DIV_LAT_MIN  = 6;
  localparam int FDIV_LAT_MIN = 8;
  localparam int DIV_LAT_MAX  = 36;
  localparam int LAT_W        = 6;

  // Reset values of the configuration
  localparam int STARVE_BOUND_RESET = 16;
  localparam int STARVE_BOUND_MAX   = 32;
  localparam int DRAIN_BOUND_RESET  = 1024;

  typedef logic [TID_W-1:0]    tid_t;
  typedef logic [SEQ_W-1:0]    seq_t;
  typedef logic [PREG_W-1:0]   preg_t;
  typedef logic [ROB_ID_W-1:0] rob_id_t;
  typedef logic [SEG_W-1:0]    seg_t;
  typedef logic [CKPT_W-1:0]   ckpt_id_t;
  typedef logic [PORT_W-1:0]   port_t;
  typedef logic [QUEUE_W-1:0]  queue_t;
  typedef logic [IQ_IDX_W-1:0] iq_idx_t;
  typedef logic [SHADOW_W-1:0] shadow_t;
  typedef logic [FUNC_W-1:0]   func_t;
  typedef logic [BRTAG_W-1:0]  brtag_t;
  typedef logic [CAUSE_W-1:0]  cause_t;
  typedef logic [FFLAGS_W-1:0] fflags_t;
  typedef logic [LAT_W-1:0]    lat_t;

  // ---------------------------------------------------------------------------
  // Op classes
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OC_ALU    = 4'd0,
    OC_BRANCH = 4'd1,
    OC_MUL    = 4'd2,
    OC_DIV    = 4'd3,
    OC_LOAD   = 4'd4,
    OC_STA    = 4'd5,
    OC_STD    = 4'd6,
    OC_AMO    = 4'd7,
    OC_FPU    = 4'd8,
    OC_FDIV   = 4'd9,
    OC_SYS    = 4'd10,
    OC_STORE  = 4'd11
  } op_class_e;

  localparam int NUM_CLASSES = 11;

  // ---------------------------------------------------------------------------
  // Function codes the engine interprets; every other code is carried through
  // ---------------------------------------------------------------------------
  localparam func_t F_ADD      = 6'd0;
  localparam func_t F_SUB      = 6'd1;
  localparam func_t F_XOR      = 6'd5;
  localparam func_t F_JAL      = 6'd40;
  localparam func_t F_JALR     = 6'd41;
  localparam func_t F_FSGNJ_D  = 6'd20;

  // ---------------------------------------------------------------------------
  // Register names and tags
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic              fp;
    logic [AREG_W-1:0] idx;
  } areg_t;

  typedef struct packed {
    logic  fp;
    preg_t preg;
  } ptag_t;

  typedef struct packed {
    logic  valid;
    ptag_t tag;
  } psrc_t;

  localparam ptag_t TAG_ZERO = '0;

  // ---------------------------------------------------------------------------
  // Micro-op as presented on an input lane
  // ---------------------------------------------------------------------------
  typedef struct packed {
    op_class_e          cls;
    func_t              func;
    areg_t              src1;
    areg_t              src2;
    areg_t              src3;
    areg_t              dst;
    logic               use_imm;
    logic [IMM_W-1:0]   imm;
    brtag_t             br_tag;
  } uop_t;

  // ---------------------------------------------------------------------------
  // Issue packet
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tid_t       tid;
    seq_t       seq;
    rob_id_t    rob;
    op_class_e  cls;
    func_t      func;
    psrc_t      src1;
    psrc_t      src2;
    psrc_t      src3;
    psrc_t      dst;
    shadow_t    shadow;
    logic       ckpt_valid;
    ckpt_id_t   ckpt;
  } pkt_t;

  // ---------------------------------------------------------------------------
  // Retire report lane
  // ---------------------------------------------------------------------------
  typedef struct packed {
    tid_t      tid;
    seq_t      seq;
    brtag_t    br_tag;
    areg_t     dst;
    preg_t     pdst;
    logic      store;
    logic      load;
    fflags_t   fflags;
  } retire_t;

  // ---------------------------------------------------------------------------
  // Load responses, trap kinds, thread states
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LR_HIT  = 2'd0,
    LR_MISS = 2'd1,
    LR_BANK = 2'd2
  } ld_resp_e;

  typedef enum logic [1:0] {
    TRAP_EXC    = 2'd0,
    TRAP_INTR   = 2'd1,
    TRAP_PARK   = 2'd2
  } trap_kind_e;

  typedef enum logic [2:0] {
    TS_OFFLINE   = 3'd0,
    TS_ACTIVE    = 3'd1,
    TS_STOPPING  = 3'd2,
    TS_PARKED    = 3'd3,
    TS_RELEASING = 3'd4
  } thread_state_e;

  // Exception cause reserved for a refetch, which flushes without a trap
  localparam cause_t CAUSE_REFETCH = 5'd31;

  // Stall reasons reported per thread
  typedef enum logic [3:0] {
    STALL_NONE   = 4'd0,
    STALL_EMPTY  = 4'd1,
    STALL_ROB    = 4'd2,
    STALL_IREG   = 4'd3,
    STALL_FREG   = 4'd4,
    STALL_IQ     = 4'd5,
    STALL_LDQ    = 4'd6,
    STALL_STQ    = 4'd7,
    STALL_SERIAL = 4'd8,
    STALL_RECOV  = 4'd9,
    STALL_BRCAP  = 4'd10,
    STALL_SLOTS  = 4'd11,
    STALL_STATE  = 4'd12
  } stall_e;

  // ---------------------------------------------------------------------------
  // Counted resources
  // ---------------------------------------------------------------------------
  localparam int RES_ROB   = 0;
  localparam int RES_IREG  = 1;
  localparam int RES_FREG  = 2;
  localparam int RES_CKPT  = 3;
  localparam int RES_LDC   = 4;
  localparam int RES_STC   = 5;
  localparam int RES_Q0    = 6;
  localparam int NUM_RES   = RES_Q0 + NUM_QUEUES;
  localparam int CNT_W     = 10;

  typedef logic [CNT_W-1:0] cnt_t;

  // ---------------------------------------------------------------------------
  // Thread sequence arithmetic
  // ---------------------------------------------------------------------------
  // a is older than b, for two ops of one thread
  function automatic logic seq_older(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // a is at or after b
  function automatic logic seq_at_or_after(seq_t a, seq_t b);
    return !seq_older(a, b);
  endfunction

  // ---------------------------------------------------------------------------
  // Decode helpers shared by thread select and rename
  // ---------------------------------------------------------------------------
  function automatic logic uop_is_zero_idiom(uop_t u);
    logic same_src;
    same_src = u.src1.valid && u.src2.valid && !u.use_imm &&
               !u.src1.fp && !u.src2.fp && (u.src1.idx == u.src2.idx);
    if (u.cls != OC_ALU || !u.dst.valid || u.dst.fp) return 1'b0;
    if (same_src && (u.func == F_XOR || u.func == F_SUB)) return 1'b1;
    if (u.func == F_ADD && u.use_imm && u.imm == '0 &&
        (!u.src1.valid || u.src1.idx == '0)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic uop_is_move(uop_t u);
    if (!MOVE_ELIM || !u.dst.valid) return 1'b0;
    if (u.cls == OC_ALU && u.func == F_ADD && u.use_imm && u.imm == '0 &&
        u.src1.valid && !u.src1.fp && u.src1.idx != '0 && !u.dst.fp)
      return 1'b1;
    if (u.cls == OC_FPU && u.func == F_FSGNJ_D && u.src1.valid && u.src2.valid &&
        u.src1.fp && u.src2.fp && u.src1.idx == u.src2.idx && u.dst.fp)
      return 1'b1;
    return 1'b0;
  endfunction

  // destination that allocates a register (x0 allocates nothing)
  function automatic logic uop_writes_int(uop_t u);
    return u.dst.valid && !u.dst.fp && (u.dst.idx != '0);
  endfunction

  function automatic logic uop_writes_fp(uop_t u);
    return u.dst.valid && u.dst.fp;
  endfunction

  function automatic logic uop_is_serial(uop_t u);
    return (u.cls == OC_SYS) || (u.cls == OC_AMO);
  endfunction

  // a branch that can mispredict and may take a checkpoint
  function automatic logic uop_is_cond_branch(uop_t u);
    return (u.cls == OC_BRANCH) && (u.func != F_JAL);
  endfunction

endpackage
