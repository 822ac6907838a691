// =============================================================================
// sf_cfg_fv.sv : thread handshake proof harness
// =============================================================================

module sf_cfg_fv
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic   [NUM_THREADS-1:0]                park_req,
    input logic   [NUM_THREADS-1:0]                offline_req,
    input logic   [NUM_THREADS-1:0]                flush_ack,
    input logic   [NUM_THREADS-1:0]                release_done,
    input logic   [NUM_THREADS-1:0]                idle,
    input logic   [NUM_THREADS-1:0][SLOT_W:0]      renamed,
    input logic   [NUM_THREADS-1:0][SLOT_W:0]      retired,
    input logic   [NUM_THREADS-1:0][REPLAY_W-1:0]  replayed,
    input stall_e [NUM_THREADS-1:0]                stall,
    input logic   [NUM_THREADS-1:0]                ckpt_fallback,
    input cnt_t   [NUM_THREADS-1:0][NUM_RES-1:0]   occ,
    input logic   [NUM_PORTS-1:0]                  port_busy,
    input logic                                    psel,
    input logic                                    penable,
    input logic                                    pwrite,
    input logic   [11:0]                           paddr,
    input logic   [31:0]                           pwdata,
    input logic   [3:0]                            pstrb
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, APB4 transfers in order
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  logic setup_q;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) setup_q <= 1'b0;
    else setup_q <= psel && !penable;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    assume (!penable || (psel && setup_q));
    assume (!setup_q || penable);
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  sf_ctl_if  ctl_bus ();
  sf_stat_if stat_bus ();
  sf_thr_if  thr_bus ();

  logic [NUM_THREADS-1:0] park_ack;
  logic [NUM_THREADS-1:0] offline_ack;
  logic [31:0]            prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   cfg_irq;

  assign stat_bus.renamed       = renamed;
  assign stat_bus.retired       = retired;
  assign stat_bus.replayed      = replayed;
  assign stat_bus.stall         = stall;
  assign stat_bus.ckpt_fallback = ckpt_fallback;
  assign stat_bus.occ           = occ;
  assign stat_bus.port_busy     = port_busy;
  assign thr_bus.flush_ack      = flush_ack;
  assign thr_bus.release_done   = release_done;
  assign thr_bus.idle           = idle;

  sf_cfg u_cfg (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl        (ctl_bus.cfg),
      .stat       (stat_bus.cfg),
      .thr        (thr_bus.cfg),
      .park_req   (park_req),
      .park_ack   (park_ack),
      .offline_req(offline_req),
      .offline_ack(offline_ack),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (3'b000),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .cfg_irq    (cfg_irq)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  sf_cfg_prop_chk u_prop (
      .clk         (clk),
      .rst_n       (rst_n),
      .state       (ctl_bus.state),
      .init        (ctl_bus.init),
      .flush_req   (thr_bus.flush_req),
      .flush_ack   (flush_ack),
      .release_req (thr_bus.release_req),
      .release_done(release_done),
      .idle        (idle),
      .park_req    (park_req),
      .park_ack    (park_ack),
      .offline_req (offline_req),
      .offline_ack (offline_ack)
  );

  // ---------------------------------------------------------------------------
  // Reach of the proof
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (park_ack[0]);
      cover (u_prop.state_q[0] == TS_RELEASING && ctl_bus.state[0] == TS_OFFLINE);
      cover (u_prop.state_q[0] == TS_OFFLINE && ctl_bus.state[0] == TS_ACTIVE);
    end
  end

endmodule
