// =============================================================================
// sf_iq_reissue_fv.sv : issue queues with replay, reissue proof harness
// =============================================================================

module sf_iq_reissue_fv
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int NSRC = 3,
    localparam int NWK  = 16
) (
    input logic                                         clk,
    input logic                                         rst_n,

    // dispatch lanes
    input logic      [WIDTH-1:0]                        ds_valid,
    input queue_t    [WIDTH-1:0]                        ds_queue,
    input port_t     [WIDTH-1:0]                        ds_port,
    input tid_t      [WIDTH-1:0]                        ds_tid,
    input seq_t      [WIDTH-1:0]                        ds_seq,
    input rob_id_t   [WIDTH-1:0]                        ds_rob,
    input op_class_e [WIDTH-1:0]                        ds_cls,
    input func_t     [WIDTH-1:0]                        ds_func,
    input psrc_t     [WIDTH-1:0][NSRC-1:0]              ds_src,
    input logic      [WIDTH-1:0][NSRC-1:0]              ds_src_ready,
    input shadow_t   [WIDTH-1:0][NSRC-1:0]              ds_src_shadow,
    input logic      [WIDTH-1:0][NSRC-1:0]              ds_src_prod_valid,
    input logic      [WIDTH-1:0][NSRC-1:0]              ds_src_prod_b,
    input iq_idx_t   [WIDTH-1:0][NSRC-1:0]              ds_src_prod_idx,
    input psrc_t     [WIDTH-1:0]                        ds_dst,

    // wakeups, port blocks and dividers
    input logic      [NWK-1:0]                          wk_valid,
    input ptag_t     [NWK-1:0]                          wk_tag,
    input shadow_t   [NWK-1:0]                          wk_shadow,
    input logic      [NUM_PORTS-1:0][NUM_CLASSES-1:0]   block,
    input logic                                         div_acc,
    input logic                                         div_rej,
    input logic                                         fdiv_acc,
    input logic                                         fdiv_rej,

    // load responses and kills
    input logic      [NUM_LD_PORTS-1:0]                 ld_resp_valid,
    input ld_resp_e  [NUM_LD_PORTS-1:0]                 ld_resp_kind,
    input logic      [NUM_THREADS-1:0]                  kill_valid,
    input seq_t      [NUM_THREADS-1:0]                  kill_seq
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Dispatch contract
  // ---------------------------------------------------------------------------
  // Each op goes to a port of its queue that executes its class. Sources,
  // wakeups, divider answers, load responses and kills are left free, so a
  // shadow bit can be cancelled or confirmed at any time.
  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      if (ds_valid[s]) begin
        assume (int'(ds_port[s]) < NUM_PORTS);
        assume (PORT_QUEUE[ds_port[s]] == int'(ds_queue[s]));
        assume (PORT_CLASSES[ds_port[s]][ds_cls[s]]);
        assume (ds_cls[s] != OC_STD);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buses
  // ---------------------------------------------------------------------------
  sf_iq_ds_if iq_ds ();
  sf_sched_if sched ();
  sf_kill_if  kill ();
  sf_ctl_if   ctl ();
  sf_stat_if  stat ();

  assign iq_ds.valid          = ds_valid;
  assign iq_ds.queue          = ds_queue;
  assign iq_ds.port           = ds_port;
  assign iq_ds.tid            = ds_tid;
  assign iq_ds.seq            = ds_seq;
  assign iq_ds.rob            = ds_rob;
  assign iq_ds.cls            = ds_cls;
  assign iq_ds.func           = ds_func;
  assign iq_ds.src            = ds_src;
  assign iq_ds.src_ready      = ds_src_ready;
  assign iq_ds.src_shadow     = ds_src_shadow;
  assign iq_ds.src_prod_valid = ds_src_prod_valid;
  assign iq_ds.src_prod_b     = ds_src_prod_b;
  assign iq_ds.src_prod_idx   = ds_src_prod_idx;
  assign iq_ds.dst            = ds_dst;
  assign iq_ds.ckpt_valid     = '0;
  assign iq_ds.ckpt           = '0;

  assign iq_ds.std_valid          = '0;
  assign iq_ds.std_src            = '0;
  assign iq_ds.std_src_ready      = '0;
  assign iq_ds.std_src_shadow     = '0;
  assign iq_ds.std_src_prod_valid = '0;
  assign iq_ds.std_src_prod_b     = '0;
  assign iq_ds.std_src_prod_idx   = '0;

  // Two wakeup lanes carry any tag and shadow, the others are held low to
  // keep the proof small.
  assign sched.wk_valid  = {{(NWK - 2){1'b0}}, wk_valid[1:0]};
  assign sched.wk_tag    = wk_tag;
  assign sched.wk_shadow = wk_shadow;
  assign sched.block     = block;
  assign sched.div_acc   = div_acc;
  assign sched.div_rej   = div_rej;
  assign sched.fdiv_acc  = fdiv_acc;
  assign sched.fdiv_rej  = fdiv_rej;

  assign kill.valid = kill_valid;
  assign kill.seq   = kill_seq;

  assign ctl.state         = '0;
  assign ctl.init          = '0;
  assign ctl.weight        = '0;
  assign ctl.starve_bound  = '0;
  assign ctl.limit         = '0;
  assign ctl.reserve       = '0;
  assign ctl.fence         = '0;
  assign ctl.replay_thresh = '0;

  shadow_t skill_mask;

  sf_iq u_iq (
      .clk  (clk),
      .rst_n(rst_n),
      .iq_ds(iq_ds.iq),
      .sched(sched.iq),
      .kill (kill.dst),
      .ctl  (ctl.unit),
      .stat (stat.iq)
  );

  sf_replay u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .sched        (sched.replay),
      .kill         (kill.dst),
      .ctl          (ctl.unit),
      .stat         (stat.replay),
      .ld_resp_valid(ld_resp_valid),
      .ld_resp_kind (ld_resp_kind),
      .skill_mask   (skill_mask)
  );

  // ---------------------------------------------------------------------------
  // Properties, one checker a queue
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_prop
    sf_iq_reissue_prop_chk #(
        .Q(q)
    ) u_prop (
        .clk        (clk),
        .rst_n      (rst_n),
        .pick_valid (u_iq.g_queue[q].u_queue.pick_valid),
        .pick_pkt   (u_iq.g_queue[q].u_queue.pick_pkt),
        .pick_idx   (u_iq.g_queue[q].u_queue.pick_idx),
        .cancel_mask(sched.cancel_mask),
        .clear_mask (sched.clear_mask),
        .ld_replay  (sched.ld_replay),
        .slot_now   (sched.slot_now),
        .div_rej    (sched.div_rej),
        .fdiv_rej   (sched.fdiv_rej),
        .kill_valid (kill.valid),
        .kill_seq   (kill.seq),
        .valid      (u_iq.g_queue[q].u_queue.valid_r),
        .issued     (u_iq.g_queue[q].u_queue.issued_r)
    );
  end

  // ---------------------------------------------------------------------------
  // Reach of the proof
  // ---------------------------------------------------------------------------
  // A consumer cancelled by a load's shadow bit and reissued, and a load
  // sent back by a bank conflict and reissued
  logic [NUM_QUEUES-1:0] shadow_reissue;
  logic [NUM_QUEUES-1:0] load_reissue;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_reach
    always_comb begin
      shadow_reissue[q] = 1'b0;
      load_reissue[q]   = 1'b0;
      for (int l = 0; l < Q_PORTS[q]; l++) begin
        if (g_prop[q].u_prop.pick_valid[l] && g_prop[q].u_prop.owed_q[g_prop[q].u_prop.pick_idx[l]]) begin
          if (g_prop[q].u_prop.load_q[g_prop[q].u_prop.pick_idx[l]]) load_reissue[q] = 1'b1;
          else shadow_reissue[q] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (shadow_reissue != '0);
      cover (load_reissue != '0);
    end
  end

endmodule
