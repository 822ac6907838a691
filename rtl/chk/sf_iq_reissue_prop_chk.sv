// =============================================================================
// sf_iq_reissue_prop_chk.sv : one reissue per cancel of a queue entry
// =============================================================================

module sf_iq_reissue_prop_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int Q = 0,
    localparam int ENTRIES = Q_ENTRIES[Q],
    localparam int PORTS   = Q_PORTS[Q],
    localparam int PORT0   = Q_PORT0[Q]
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic    [           PORTS-1:0]            pick_valid,
    input pkt_t    [           PORTS-1:0]            pick_pkt,
    input iq_idx_t [           PORTS-1:0]            pick_idx,
    input shadow_t                                   cancel_mask,
    input shadow_t                                   clear_mask,
    input logic    [        SHADOW_W-1:0]            ld_replay,
    input logic    [$clog2(SHADOW_SLOTS)-1:0]        slot_now,
    input logic                                      div_rej,
    input logic                                      fdiv_rej,
    input logic    [     NUM_THREADS-1:0]            kill_valid,
    input seq_t    [     NUM_THREADS-1:0]            kill_seq,
    input logic    [         ENTRIES-1:0]            valid,
    input logic    [         ENTRIES-1:0]            issued
);

  localparam int OWN_W = $clog2(SHADOW_W);

  typedef logic [OWN_W-1:0] own_t;

  // Divider answer, three cycles after the pick
  localparam int DIV_ANSWER = 3;

  function automatic int load_port(int p);
    for (int i = 0; i < NUM_LD_PORTS; i++) begin
      if (LD_PORT[i] == p) return i;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Model of each entry's op after its pick
  // ---------------------------------------------------------------------------
  // An op is in flight from its pick until its entry is freed. It is
  // cancelled by a cancel of a shadow bit it still carries, by the replay of
  // its own bit as a load (not in the cycle after the pick, where the bit can
  // still name its previous owner), or by a divider reject three cycles after
  // the pick. A cancelled op owes one reissue.
  logic    [ENTRIES-1:0] flight_q;
  logic    [ENTRIES-1:0] owed_q;
  shadow_t [ENTRIES-1:0] mask_q;
  logic    [ENTRIES-1:0] load_q;
  logic    [ENTRIES-1:0] div_q;
  logic    [ENTRIES-1:0] fdiv_q;
  own_t    [ENTRIES-1:0] own_q;
  logic    [ENTRIES-1:0][2:0] age_q;
  tid_t    [ENTRIES-1:0] tid_q;
  seq_t    [ENTRIES-1:0] seq_q;
  logic    [ENTRIES-1:0][1:0] cause_q;

  logic    [ENTRIES-1:0] picked;
  logic    [ENTRIES-1:0] killed;
  logic    [ENTRIES-1:0] cancelled;
  logic                  pick_ok;
  logic                  free_ok;
  logic                  rearm_ok;
  logic                  flight_ok;

  always_comb begin
    picked = '0;
    for (int l = 0; l < PORTS; l++) begin
      if (pick_valid[l]) picked[pick_idx[l]] = 1'b1;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      killed[e]    = kill_valid[tid_q[e]] && seq_at_or_after(seq_q[e], kill_seq[tid_q[e]]);
      cancelled[e] = flight_q[e] && valid[e] && !killed[e] &&
                     (|(mask_q[e] & cancel_mask) ||
                      (load_q[e] && age_q[e] >= 3'd2 && ld_replay[own_q[e]]) ||
                      (age_q[e] == 3'(DIV_ANSWER) && ((div_q[e] && div_rej) || (fdiv_q[e] && fdiv_rej))));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
      owed_q   <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (!valid[e] || killed[e]) begin
          flight_q[e] <= 1'b0;
          owed_q[e]   <= 1'b0;
        end else if (cancelled[e]) begin
          flight_q[e] <= 1'b0;
          owed_q[e]   <= 1'b1;
          cause_q[e]  <= |(mask_q[e] & cancel_mask) ? 2'd1 : (load_q[e] ? 2'd2 : 2'd3);
        end else begin
          mask_q[e] <= mask_q[e] & ~clear_mask;
          if (age_q[e] != '1) age_q[e] <= age_q[e] + 1'b1;
        end
      end
      for (int l = 0; l < PORTS; l++) begin
        if (pick_valid[l]) begin
          flight_q[pick_idx[l]] <= 1'b1;
          owed_q[pick_idx[l]]   <= 1'b0;
          mask_q[pick_idx[l]]   <= pick_pkt[l].shadow & ~clear_mask;
          load_q[pick_idx[l]]   <= pick_pkt[l].cls inside {OC_LOAD, OC_AMO};
          div_q[pick_idx[l]]    <= pick_pkt[l].cls == OC_DIV;
          fdiv_q[pick_idx[l]]   <= pick_pkt[l].cls == OC_FDIV;
          own_q[pick_idx[l]]    <= own_t'(load_port(PORT0 + l) * SHADOW_SLOTS) + own_t'(slot_now);
          age_q[pick_idx[l]]    <= 3'd1;
          tid_q[pick_idx[l]]    <= pick_pkt[l].tid;
          seq_q[pick_idx[l]]    <= pick_pkt[l].seq;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // An op in flight stays issued and is picked again only after a cancel. A
  // cancelled op is re-armed and stays in its entry until it is picked again
  // or killed.
  always_comb begin
    pick_ok   = (picked & flight_q) == '0;
    free_ok   = (owed_q & ~valid) == '0;
    rearm_ok  = (owed_q & issued) == '0;
    flight_ok = (flight_q & valid & ~issued) == '0;
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (pick_ok);
      assert (free_ok);
      assert (rearm_ok);
      assert (flight_ok);
    end
  end
`else
  a_reissue_once :
  assert property (@(posedge clk) disable iff (!rst_n) pick_ok)
  else $error("queue %0d issued an op again without a cancel: entries %b", Q, picked & flight_q);

  a_reissue_kept :
  assert property (@(posedge clk) disable iff (!rst_n) free_ok)
  else $error("queue %0d freed a cancelled op before its reissue: entries %b", Q, owed_q & ~valid);

  a_reissue_rearmed :
  assert property (@(posedge clk) disable iff (!rst_n) rearm_ok)
  else $error("queue %0d left a cancelled op issued: entries %b, causes %b (shadow 1, load 2, divider 3)",
               Q, owed_q & issued, cause_q);

  a_reissue_held :
  assert property (@(posedge clk) disable iff (!rst_n) flight_ok)
  else $error("queue %0d re-armed an op in flight without a cancel: entries %b", Q, flight_q & valid & ~issued);
`endif

endmodule
