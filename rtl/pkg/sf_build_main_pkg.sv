// =============================================================================
// sf_build_main_pkg.sv : main build sizes, four threads six wide
// =============================================================================

package sf_build_pkg;

  // ---------------------------------------------------------------------------
  // Threads and widths
  // ---------------------------------------------------------------------------
  localparam int  NUM_THREADS = 4;
  localparam int  WIDTH       = 6;
  localparam int  SEQ_W       = 10;
  localparam bit  MOVE_ELIM   = 1'b1;
  localparam bit  EDGE_BUILD  = 1'b0;

  // ---------------------------------------------------------------------------
  // Register files, reorder buffer, checkpoints
  // ---------------------------------------------------------------------------
  localparam int  INT_PREGS   = 288;
  localparam int  FP_PREGS    = 224;
  localparam int  PREG_W      = 9;
  localparam int  ROB_SEGS    = 40;
  localparam int  SEG_ENTRIES = 8;
  localparam int  CKPTS       = 32;

  // ---------------------------------------------------------------------------
  // Issue queues
  // ---------------------------------------------------------------------------
  localparam int  NUM_QUEUES  = 5;
  localparam int  Q_INT_A     = 0;
  localparam int  Q_INT_B     = 1;
  localparam int  Q_MEM       = 2;
  localparam int  Q_STD       = 3;
  localparam int  Q_FP        = 4;
  localparam bit  HAS_STD     = 1'b1;
  localparam int  STD_LANES   = WIDTH;

  localparam int  Q_ENTRIES [NUM_QUEUES] = '{32, 32, 32, 16, 32};
  localparam int  Q_SRCS    [NUM_QUEUES] = '{2,  2,  1,  1,  3 };
  localparam int  Q_PORTS   [NUM_QUEUES] = '{2,  2,  3,  1,  2 };
  localparam int  Q_PORT0   [NUM_QUEUES] = '{0,  2,  4,  7,  8 };

  // ---------------------------------------------------------------------------
  // Issue ports
  // ---------------------------------------------------------------------------
  localparam int  NUM_PORTS   = 10;
  localparam int  P_ALU0      = 0;
  localparam int  P_ALU1      = 1;
  localparam int  P_ALU2      = 2;
  localparam int  P_ALU3      = 3;
  localparam int  P_LD0       = 4;
  localparam int  P_LD1       = 5;
  localparam int  P_STA       = 6;
  localparam int  P_STD       = 7;
  localparam int  P_FP0       = 8;
  localparam int  P_FP1       = 9;
  localparam int  P_MUL       = P_ALU0;
  localparam int  P_DIV       = P_ALU1;
  localparam int  P_FDIV      = P_FP1;
  localparam int  NUM_LD_PORTS = 2;
  localparam int  NUM_BR_PORTS = 2;

  localparam int  PORT_QUEUE   [NUM_PORTS] = '{0, 0, 1, 1, 2, 2, 2, 3, 4, 4};
  // -1 marks a port with no sibling
  localparam int  PORT_SIBLING [NUM_PORTS] = '{1, 0, 3, 2, 5, 4, -1, -1, 9, 8};
  localparam int  LD_PORT      [NUM_LD_PORTS] = '{4, 5};
  localparam int  BR_PORT      [NUM_BR_PORTS] = '{2, 3};

  // Op classes each port executes, one bit per sf_pkg::op_class_e value
  //                                            SYS FDIV FPU AMO STD STA LD DIV MUL BR ALU
  localparam logic [10:0] PORT_CLASSES [NUM_PORTS] = '{
    11'b1_0_0_0_0_0_0_0_1_0_1,  // ALU0
    11'b0_0_0_0_0_0_0_1_0_0_1,  // ALU1
    11'b0_0_0_0_0_0_0_0_0_1_1,  // ALU2
    11'b0_0_0_0_0_0_0_0_0_1_1,  // ALU3
    11'b0_0_0_1_0_0_1_0_0_0_0,  // LD0
    11'b0_0_0_0_0_0_1_0_0_0_0,  // LD1
    11'b0_0_0_0_0_1_0_0_0_0_0,  // STA
    11'b0_0_0_0_1_0_0_0_0_0_0,  // STD
    11'b0_0_1_0_0_0_0_0_0_0_0,  // FP0
    11'b0_1_1_0_0_0_0_0_0_0_0   // FP1
  };

  // ---------------------------------------------------------------------------
  // Load-store credits and speculative pools
  // ---------------------------------------------------------------------------
  localparam int  LD_CREDITS   = 48;
  localparam int  ST_CREDITS   = 32;
  localparam int  INT_SPEC_POOL = INT_PREGS - 1 - NUM_THREADS * 31;
  localparam int  FP_SPEC_POOL  = FP_PREGS - 1 - NUM_THREADS * 32;

endpackage
