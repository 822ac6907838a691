// =============================================================================
// sf_replay.sv : load shadows, cancels and replay throttle
// =============================================================================

module sf_replay
  import sf_build_pkg::*, sf_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           sf_sched_if.replay                    sched,
           sf_kill_if.dst                        kill,
           sf_ctl_if.unit                        ctl,
           sf_stat_if.replay                     stat,
    input  logic              [NUM_LD_PORTS-1:0] ld_resp_valid,
    input  ld_resp_e          [NUM_LD_PORTS-1:0] ld_resp_kind,
    output shadow_t                              skill_mask
);

  localparam int SLOT_IDX_W = $clog2(SHADOW_SLOTS);
  localparam int BIT_IDX_W = $clog2(SHADOW_W);
  localparam int WINDOW_W = 8;
  localparam int ACC_W = 8;
  localparam int ACC_MAX = (1 << ACC_W) - 1;

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [BIT_IDX_W-1:0] bit_idx_t;
  typedef logic [REPLAY_W-1:0] replay_cnt_t;
  typedef logic [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic    valid;
    logic    drop;
    tid_t    tid;
    seq_t    seq;
    shadow_t mask;
  } shadow_rec_t;

  // ---------------------------------------------------------------------------
  // Shadow slot counter
  // ---------------------------------------------------------------------------
  slot_idx_t slot_q;
  slot_idx_t slot_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) slot_q <= '0;
    else slot_q <= slot_q + 1'b1;
  end

  // A load picked last cycle took the slot before the current one
  assign slot_prev      = slot_q - 1'b1;
  assign sched.slot_now = slot_q;

  // ---------------------------------------------------------------------------
  // Registered responses
  // ---------------------------------------------------------------------------
  logic     [NUM_LD_PORTS-1:0] resp_valid_q;
  ld_resp_e [NUM_LD_PORTS-1:0] resp_kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q <= '0;
      resp_kind_q  <= {NUM_LD_PORTS{LR_HIT}};
    end else begin
      resp_valid_q <= ld_resp_valid;
      resp_kind_q  <= ld_resp_kind;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow outcomes
  // ---------------------------------------------------------------------------
  shadow_rec_t [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_q;
  shadow_t                                          cancel;
  shadow_t                                          confirm;
  shadow_t                                          done;
  shadow_t                                          replay;
  logic        [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_valid;
  logic        [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_drop;
  logic        [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_killed;
  tid_t        [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_tid;
  seq_t        [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_seq;

  always_comb begin
    cancel  = '0;
    confirm = '0;
    done    = '0;
    replay  = '0;
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      for (int s = 0; s < SHADOW_SLOTS; s++) begin
        automatic bit_idx_t bit_idx = bit_idx_t'(p * SHADOW_SLOTS + s);
        automatic logic acting;

        rec_valid[p][s] = rec_q[p][s].valid;
        rec_drop[p][s] = rec_q[p][s].drop;
        rec_tid[p][s] = rec_q[p][s].tid;
        rec_seq[p][s] = rec_q[p][s].seq;
        rec_killed[p][s] = kill.valid[rec_tid[p][s]] &&
            seq_at_or_after(rec_seq[p][s], kill.seq[rec_tid[p][s]]);
        acting = rec_valid[p][s] && !rec_drop[p][s] && (slot_idx_t'(s) == slot_prev);

        // A dropped load gets no response, so its own bit goes the cycle after the drop
        if (rec_valid[p][s] && rec_drop[p][s]) cancel[bit_idx] = 1'b1;

        // A kill wins over the response of a load it hits
        if (acting && rec_killed[p][s]) begin
          cancel[bit_idx] = 1'b1;
        end else if (acting) begin
          if (resp_valid_q[p] && resp_kind_q[p] == LR_HIT) begin
            confirm[bit_idx] = 1'b1;
            done[bit_idx]    = 1'b1;
          end else if (resp_valid_q[p] && resp_kind_q[p] == LR_MISS) begin
            cancel[bit_idx] = 1'b1;
            done[bit_idx]   = 1'b1;
          end else begin
            // bank conflict, or a response that never came
            cancel[bit_idx] = 1'b1;
            replay[bit_idx] = 1'b1;
          end
        end
      end
    end
  end

  assign sched.cancel_mask = cancel;
  assign sched.clear_mask  = confirm;
  assign sched.ld_done     = done;
  assign sched.ld_replay   = replay;
  assign skill_mask        = cancel;

  // ---------------------------------------------------------------------------
  // Shadow records
  // ---------------------------------------------------------------------------
  shadow_t                 clear_prev_q;
  logic    [NUM_PORTS-1:0] pkt_killed;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pkt_killed[p] = kill.valid[sched.iss_pkt[p].tid] &&
          seq_at_or_after(sched.iss_pkt[p].seq, kill.seq[sched.iss_pkt[p].tid]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) clear_prev_q <= '0;
    else clear_prev_q <= confirm;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        for (int s = 0; s < SHADOW_SLOTS; s++) begin
          if (rec_q[p][s].valid) begin
            if (rec_q[p][s].drop || slot_idx_t'(s) == slot_prev) begin
              rec_q[p][s].valid <= 1'b0;
            end else begin
              if (rec_killed[p][s] || |(rec_q[p][s].mask & cancel)) rec_q[p][s].drop <= 1'b1;
              rec_q[p][s].mask <= rec_q[p][s].mask & ~confirm;
            end
          end
        end

        // new load packets, after the slot's previous owner has acted
        if (sched.iss_valid[LD_PORT[p]] && (sched.iss_pkt[LD_PORT[p]].cls == OC_LOAD ||
                                            sched.iss_pkt[LD_PORT[p]].cls == OC_AMO)) begin
          rec_q[p][slot_prev].valid <= 1'b1;
          rec_q[p][slot_prev].drop  <= pkt_killed[LD_PORT[p]] || |(sched.iss_pkt[LD_PORT[p]].shadow & cancel);
          rec_q[p][slot_prev].tid <= sched.iss_pkt[LD_PORT[p]].tid;
          rec_q[p][slot_prev].seq <= sched.iss_pkt[LD_PORT[p]].seq;
          rec_q[p][slot_prev].mask <= sched.iss_pkt[LD_PORT[p]].shadow & ~confirm & ~clear_prev_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Replay counts
  // ---------------------------------------------------------------------------
  // A replay is a packet dropped by the shadow kill, or a load sent back by a
  // bank conflict. Both are re-armed by the issue queue.
  replay_cnt_t [NUM_THREADS-1:0] replayed_d;
  replay_cnt_t [NUM_THREADS-1:0] replayed_q;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      automatic replay_cnt_t count = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (sched.iss_valid[p] && sched.iss_pkt[p].tid == tid_t'(t) &&
            |(sched.iss_pkt[p].shadow & cancel) && !pkt_killed[p])
          count = count + 1'b1;
      end
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        for (int s = 0; s < SHADOW_SLOTS; s++) begin
          if (replay[p*SHADOW_SLOTS+s] && rec_q[p][s].tid == tid_t'(t)) count = count + 1'b1;
        end
      end
      replayed_d[t] = count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) replayed_q <= '0;
    else replayed_q <= replayed_d;
  end

  assign stat.replayed = replayed_q;

  // ---------------------------------------------------------------------------
  // Replay window and throttle
  // ---------------------------------------------------------------------------
  logic [WINDOW_W-1:0]    window_q;
  acc_t [NUM_THREADS-1:0] acc_q;
  logic [NUM_THREADS-1:0] throttle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q   <= '0;
      acc_q      <= '0;
      throttle_q <= '0;
    end else begin
      window_q <= window_q + 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        automatic logic [ACC_W:0] sum = {1'b0, acc_q[t]} + (ACC_W + 1)'(replayed_q[t]);
        automatic acc_t total = (sum > (ACC_W + 1)'(ACC_MAX)) ? acc_t'(ACC_MAX) : sum[ACC_W-1:0];
        if (&window_q) begin
          throttle_q[t] <= total > ctl.replay_thresh;
          acc_q[t]      <= '0;
        end else begin
          acc_q[t] <= total;
        end
      end
    end
  end

  assign sched.throttle = throttle_q;

endmodule
