// =============================================================================
// sf_build_edge_pkg.sv : edge build sizes, two threads four wide
// =============================================================================

package sf_build_pkg;

  // ---------------------------------------------------------------------------
  // Threads and widths
  // ---------------------------------------------------------------------------
  localparam int  NUM_THREADS = 2;
  localparam int  WIDTH       = 4;
  localparam int  SEQ_W       = 9;
  localparam bit  MOVE_ELIM   = 1'b0;
  localparam bit  EDGE_BUILD  = 1'b1;

  // ---------------------------------------------------------------------------
  // Register files, reorder buffer, checkpoints
  // ---------------------------------------------------------------------------
  localparam int  INT_PREGS   = 192;
  localparam int  FP_PREGS    = 160;
  localparam int  PREG_W      = 8;
  localparam int  ROB_SEGS    = 24;
  localparam int  SEG_ENTRIES = 8;
  localparam int  CKPTS       = 16;

  // ---------------------------------------------------------------------------
  // Issue queues
  // ---------------------------------------------------------------------------
  localparam int  NUM_QUEUES  = 4;
  localparam int  Q_INT_A     = 0;
  localparam int  Q_INT_B     = 1;
  localparam int  Q_MEM       = 2;
  localparam int  Q_STD       = -1;
  localparam int  Q_FP        = 3;
  localparam bit  HAS_STD     = 1'b0;
  localparam int  STD_LANES   = 0;

  localparam int  Q_ENTRIES [NUM_QUEUES] = '{24, 32, 24, 16};
  localparam int  Q_SRCS    [NUM_QUEUES] = '{2,  2,  2,  3 };
  localparam int  Q_PORTS   [NUM_QUEUES] = '{1,  2,  3,  1 };
  localparam int  Q_PORT0   [NUM_QUEUES] = '{0,  1,  3,  6 };

  // ---------------------------------------------------------------------------
  // Issue ports
  // ---------------------------------------------------------------------------
  localparam int  NUM_PORTS   = 7;
  localparam int  P_ALU0      = 0;
  localparam int  P_ALU1      = 1;
  localparam int  P_ALU2      = 2;
  localparam int  P_ALU3      = -1;
  localparam int  P_LD0       = 3;
  localparam int  P_LD1       = 4;
  localparam int  P_STA       = 5;
  localparam int  P_STD       = 5;
  localparam int  P_FP0       = 6;
  localparam int  P_FP1       = -1;
  localparam int  P_MUL       = P_ALU0;
  localparam int  P_DIV       = P_ALU0;
  localparam int  P_FDIV      = P_FP0;
  localparam int  NUM_LD_PORTS = 2;
  localparam int  NUM_BR_PORTS = 2;

  localparam int  PORT_QUEUE   [NUM_PORTS] = '{0, 1, 1, 2, 2, 2, 3};
  localparam int  PORT_SIBLING [NUM_PORTS] = '{-1, 2, 1, 4, 3, -1, -1};
  localparam int  LD_PORT      [NUM_LD_PORTS] = '{3, 4};
  localparam int  BR_PORT      [NUM_BR_PORTS] = '{1, 2};

  //                                            SYS FDIV FPU AMO STD STA LD DIV MUL BR ALU
  localparam logic [10:0] PORT_CLASSES [NUM_PORTS] = '{
    11'b1_0_0_0_0_0_0_1_1_0_1,  // ALU0
    11'b0_0_0_0_0_0_0_0_0_1_1,  // ALU1
    11'b0_0_0_0_0_0_0_0_0_1_1,  // ALU2
    11'b0_0_0_1_0_0_1_0_0_0_0,  // LD0
    11'b0_0_0_0_0_0_1_0_0_0_0,  // LD1
    11'b0_0_0_0_1_1_0_0_0_0_0,  // ST (fused address and data)
    11'b0_1_1_0_0_0_0_0_0_0_0   // FP0
  };

  // ---------------------------------------------------------------------------
  // Load-store credits and speculative pools
  // ---------------------------------------------------------------------------
  localparam int  LD_CREDITS   = 32;
  localparam int  ST_CREDITS   = 24;
  localparam int  INT_SPEC_POOL = INT_PREGS - 1 - NUM_THREADS * 31;
  localparam int  FP_SPEC_POOL  = FP_PREGS - 1 - NUM_THREADS * 32;

endpackage
