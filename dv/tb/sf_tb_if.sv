// =============================================================================
// sf_tb_if.sv : engine port bundle for the testbench classes
// =============================================================================

interface sf_tb_if
  import sf_build_pkg::*, sf_pkg::*;
(
  input logic clk
);

  logic                                 rst_n;

  // ---------------------------------------------------------------------------
  // Lanes, issue, kill
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0][WIDTH-1:0]    in_valid;
  uop_t [NUM_THREADS-1:0][WIDTH-1:0]    in_uop;
  logic [NUM_THREADS-1:0]               in_ready;
  logic [NUM_PORTS-1:0]                 is_valid;
  pkt_t [NUM_PORTS-1:0]                 is_pkt;
  logic [NUM_THREADS-1:0]               kill_valid;
  seq_t [NUM_THREADS-1:0]               kill_seq;
  shadow_t                              skill_mask;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  logic    [NUM_PORTS-1:0]              wb_valid;
  tid_t    [NUM_PORTS-1:0]              wb_tid;
  rob_id_t [NUM_PORTS-1:0]              wb_rob;
  logic    [NUM_PORTS-1:0]              wb_exc;
  cause_t  [NUM_PORTS-1:0]              wb_cause;
  fflags_t [NUM_PORTS-1:0]              wb_fflags;

  logic     [NUM_LD_PORTS-1:0]          ld_resp_valid;
  ld_resp_e [NUM_LD_PORTS-1:0]          ld_resp_kind;
  tid_t     [NUM_LD_PORTS-1:0]          ld_resp_tid;
  rob_id_t  [NUM_LD_PORTS-1:0]          ld_resp_rob;
  logic     [NUM_LD_PORTS-1:0]          ld_resp_exc;
  cause_t   [NUM_LD_PORTS-1:0]          ld_resp_cause;

  logic     [NUM_LD_PORTS-1:0]          refill_valid;
  tid_t     [NUM_LD_PORTS-1:0]          refill_tid;
  rob_id_t  [NUM_LD_PORTS-1:0]          refill_rob;
  ptag_t    [NUM_LD_PORTS-1:0]          refill_tag;
  logic     [NUM_LD_PORTS-1:0]          refill_exc;
  cause_t   [NUM_LD_PORTS-1:0]          refill_cause;

  logic                                 div_acc;
  lat_t                                 div_acc_lat;
  logic                                 div_rej;
  logic                                 fdiv_acc;
  lat_t                                 fdiv_acc_lat;
  logic                                 fdiv_rej;

  logic     [NUM_BR_PORTS-1:0]          br_valid;
  tid_t     [NUM_BR_PORTS-1:0]          br_tid;
  seq_t     [NUM_BR_PORTS-1:0]          br_seq;
  rob_id_t  [NUM_BR_PORTS-1:0]          br_rob;
  logic     [NUM_BR_PORTS-1:0]          br_ckpt_valid;
  ckpt_id_t [NUM_BR_PORTS-1:0]          br_ckpt;
  logic     [NUM_BR_PORTS-1:0]          br_mispredict;

  logic [1:0]                           ld_grant;
  logic [1:0]                           st_grant;

  // ---------------------------------------------------------------------------
  // Reports, thread control, APB4
  // ---------------------------------------------------------------------------
  logic    [WIDTH-1:0]                  rt_valid;
  retire_t [WIDTH-1:0]                  rt;
  logic       [NUM_THREADS-1:0]         trap_valid;
  trap_kind_e [NUM_THREADS-1:0]         trap_kind;
  cause_t     [NUM_THREADS-1:0]         trap_cause;
  seq_t       [NUM_THREADS-1:0]         trap_seq;
  brtag_t     [NUM_THREADS-1:0]         trap_brtag;

  logic [NUM_THREADS-1:0]               park_req;
  logic [NUM_THREADS-1:0]               park_ack;
  logic [NUM_THREADS-1:0]               offline_req;
  logic [NUM_THREADS-1:0]               offline_ack;
  logic [NUM_THREADS-1:0]               irq_req;
  logic [NUM_THREADS-1:0]               irq_ack;

  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic [11:0]                          paddr;
  logic [31:0]                          pwdata;
  logic [3:0]                           pstrb;
  logic [2:0]                           pprot;
  logic [31:0]                          prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic                                 cfg_irq;

endinterface
