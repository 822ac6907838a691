// =============================================================================
// sf_replay_chk.sv : load shadow and replay assertions
// =============================================================================

module sf_replay_chk
  import sf_build_pkg::*, sf_pkg::*, sf_busy_wake_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [$clog2(SHADOW_SLOTS)-1:0] slot_now,
    input shadow_t                            cancel_mask,
    input shadow_t                            clear_mask,
    input logic    [            SHADOW_W-1:0] ld_done,
    input logic    [            SHADOW_W-1:0] ld_replay,
    input shadow_t                            skill_mask,
    input logic    [         NUM_THREADS-1:0] throttle,
    input logic    [                     7:0] window,

    input logic     [NUM_LD_PORTS-1:0] ld_resp_valid,
    input ld_resp_e [NUM_LD_PORTS-1:0] ld_resp_kind,

    // shadow records and whether the kill bus hits their load this cycle
    input logic [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_valid,
    input logic [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_drop,
    input logic [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_killed,
    input tid_t [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_tid,
    input seq_t [NUM_LD_PORTS-1:0][SHADOW_SLOTS-1:0] rec_seq,

    // packets on the ports, the kill bus and last cycle's hit clears
    input logic    [  NUM_PORTS-1:0] iss_valid,
    input pkt_t    [  NUM_PORTS-1:0] iss_pkt,
    input logic    [NUM_THREADS-1:0] kill_valid,
    input seq_t    [NUM_THREADS-1:0] kill_seq,
    input shadow_t                   clear_prev,

    // wakeup lanes, which make the sources of a cancelled op ready again
    input logic    [NUM_WK-1:0] wk_valid,
    input ptag_t   [NUM_WK-1:0] wk_tag,
    input shadow_t [NUM_WK-1:0] wk_shadow
);

  // ---------------------------------------------------------------------------
  // Outcome masks
  // ---------------------------------------------------------------------------
  a_slot_advances :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 slot_now == $past(slot_now) + 1'b1);

  a_cancel_clear_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (cancel_mask & clear_mask) == '0);

  a_done_replay_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_done & ld_replay) == '0);

  a_clear_means_done :
  assert property (@(posedge clk) disable iff (!rst_n) (clear_mask & ~ld_done) == '0);

  a_replay_is_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_replay & ~cancel_mask) == '0);

  a_done_has_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_done & ~(cancel_mask | clear_mask)) == '0);

  a_skill_is_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) skill_mask == cancel_mask);

  a_throttle_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 throttle != $past(
      throttle
  ) |-> $past(
      &window
  ));

  // ---------------------------------------------------------------------------
  // Responses, per load port and slot
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_LD_PORTS; p++) begin : g_port
    a_resp_kind_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      ld_resp_valid[p] |-> ld_resp_kind[p] inside {LR_HIT, LR_MISS, LR_BANK});

    for (genvar s = 0; s < SHADOW_SLOTS; s++) begin : g_slot
      localparam int BIT = p * SHADOW_SLOTS + s;

      // the load-store queue answers only a load it was sent
      a_resp_has_load :
      assert property (@(posedge clk) disable iff (!rst_n)
        ld_resp_valid[p] && slot_now == s |-> rec_valid[p][s]);

      a_live_load_answered :
      assert property (@(posedge clk) disable iff (!rst_n)
        slot_now == s && rec_valid[p][s] && !rec_drop[p][s] && !rec_killed[p][s] |-> ld_resp_valid[p]);

      // dependents of a miss or bank conflict are cancelled within two cycles
      a_miss_cancels :
      assert property (@(posedge clk) disable iff (!rst_n)
        ld_resp_valid[p] && ld_resp_kind[p] != LR_HIT && slot_now == s |=> cancel_mask[BIT]);

      a_drop_cancels_own_bit :
      assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[p][s] && rec_drop[p][s] |-> cancel_mask[BIT]);

      a_outcome_needs_record :
      assert property (@(posedge clk) disable iff (!rst_n)
        cancel_mask[BIT] || clear_mask[BIT] |-> rec_valid[p][s]);

      a_kill_beats_response :
      assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[p][s] && rec_killed[p][s] |-> !ld_done[BIT] && !ld_replay[BIT] && !clear_mask[BIT]);
    end
  end

  // ---------------------------------------------------------------------------
  // One issue per cancel
  // ---------------------------------------------------------------------------
  // Issued ops are followed from their packet to their confirmation, keyed by
  // thread, sequence number and store half. A cancel of a bit an op carries,
  // or a bank conflict of a load, owes exactly one more packet of that op. A
  // kill in the same cycle or later drops the op and clears what it owes.
  // These rules hold only behind a real issue queue, so a testbench that
  // drives free-form packets turns them off with +replay_free_packets.
  //
  // The queue holds a cancelled op until its sources are ready again, and a
  // refill may come any number of cycles after its miss, so the bound counts
  // only the cycles in which every source of the owed op is ready. A
  // register named on a wakeup lane is followed with the lane's mask, and a
  // cancel of one of those bits leaves it not ready until its next wakeup. A
  // lane whose mask meets the cancel of its own cycle wakes nothing.
  localparam int OWED_BOUND = 2048;
  localparam int KILL_WINDOW = 3;

  typedef logic [TID_W+SEQ_W:0] op_key_t;
  typedef psrc_t [2:0] srcs_t;

  function automatic op_key_t key_of(tid_t tid, seq_t seq, op_class_e cls);
    return {tid, seq, cls == OC_STD};
  endfunction

  function automatic logic key_killed(op_key_t key);
    tid_t tid;
    seq_t seq;
    {tid, seq} = key[TID_W+SEQ_W:1];
    return kill_valid[tid] && seq_at_or_after(seq, kill_seq[tid]);
  endfunction

  function automatic logic is_mem_read(op_class_e cls);
    return cls == OC_LOAD || cls == OC_AMO;
  endfunction

  function automatic logic is_ld_port(int p);
    for (int k = 0; k < NUM_LD_PORTS; k++) if (LD_PORT[k] == p) return 1'b1;
    return 1'b0;
  endfunction

  // Registers woken with a shadow mask, one vector of tags per shadow bit,
  // and registers whose wakeup was cancelled, indexed by the whole tag
  localparam int TAGS = 1 << $bits(ptag_t);

  typedef logic [TAGS-1:0] tag_set_t;

  tag_set_t [SHADOW_W-1:0] reg_by_bit;
  tag_set_t                reg_waiting;

  function automatic logic sources_waiting(srcs_t srcs);
    for (int j = 0; j < 3; j++) begin
      if (srcs[j].valid && reg_waiting[srcs[j].tag]) return 1'b1;
    end
    return 1'b0;
  endfunction

  bit      queue_rules;
  shadow_t wait_mask    [op_key_t];
  bit      wait_own     [op_key_t];
  longint  wait_since   [op_key_t];
  srcs_t   wait_srcs    [op_key_t];
  longint  owed_since   [op_key_t];
  srcs_t   owed_srcs    [op_key_t];
  longint  cycle_count;

  logic    [NUM_THREADS-1:0] kill_hist_valid[KILL_WINDOW];
  seq_t    [NUM_THREADS-1:0] kill_hist_seq  [KILL_WINDOW];

  logic    issued_twice;
  logic    killed_issued;
  logic    rearm_lost;
  logic    rearm_seen;
  logic    kill_drop_seen;

  initial queue_rules = !$test$plusargs("replay_free_packets");

  always_ff @(posedge clk) begin
    issued_twice   <= 1'b0;
    killed_issued  <= 1'b0;
    rearm_lost     <= 1'b0;
    rearm_seen     <= 1'b0;
    kill_drop_seen <= 1'b0;
    if (!rst_n || !queue_rules) begin
      wait_mask.delete();
      wait_own.delete();
      wait_srcs.delete();
      owed_since.delete();
      owed_srcs.delete();
      reg_by_bit  = '0;
      reg_waiting = '0;
      cycle_count <= 0;
      for (int k = 0; k < KILL_WINDOW; k++) kill_hist_valid[k] <= '0;
    end else begin
      op_key_t keys[$];

      // ops already issued: kill first, then cancel, then hit clears
      keys.delete();
      foreach (wait_mask[key]) keys.push_back(key);
      foreach (keys[i]) begin
        op_key_t key;
        key = keys[i];
        if (key_killed(key)) begin
          if ((wait_mask[key] & cancel_mask) != '0) kill_drop_seen <= 1'b1;
          wait_mask.delete(key);
          wait_own.delete(key);
          wait_srcs.delete(key);
        end else if ((wait_mask[key] & cancel_mask) != '0) begin
          owed_since[key] = cycle_count;
          owed_srcs[key]  = wait_srcs[key];
          wait_mask.delete(key);
          wait_own.delete(key);
          wait_srcs.delete(key);
          rearm_seen <= 1'b1;
        end else begin
          wait_mask[key] = wait_mask[key] & ~clear_mask;
          if (wait_mask[key] == '0 && !wait_own[key]) begin
            wait_mask.delete(key);
            wait_own.delete(key);
            wait_srcs.delete(key);
          end
        end
      end

      // own outcome of a load or atomic
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        for (int s = 0; s < SHADOW_SLOTS; s++) begin
          op_key_t key;
          int      bit_idx;
          bit_idx = p * SHADOW_SLOTS + s;
          key = key_of(rec_tid[p][s], rec_seq[p][s], OC_LOAD);
          if (!rec_valid[p][s] || !wait_own.exists(key)) continue;
          if (ld_replay[bit_idx]) begin
            owed_since[key] = cycle_count;
            owed_srcs[key]  = wait_srcs[key];
            wait_mask.delete(key);
            wait_own.delete(key);
            wait_srcs.delete(key);
            rearm_seen <= 1'b1;
          end else if (ld_done[bit_idx]) begin
            wait_own[key] = 1'b0;
            if (wait_mask[key] == '0) begin
              wait_mask.delete(key);
              wait_own.delete(key);
              wait_srcs.delete(key);
            end
          end
        end
      end

      // registers woken with a mask, cancels first and then this cycle's lanes
      begin
        tag_set_t cancelled;
        cancelled = '0;
        for (int b = 0; b < SHADOW_W; b++) if (cancel_mask[b]) cancelled = cancelled | reg_by_bit[b];
        reg_waiting = reg_waiting | cancelled;
        for (int b = 0; b < SHADOW_W; b++) begin
          if (clear_mask[b]) reg_by_bit[b] = '0;
          reg_by_bit[b] = reg_by_bit[b] & ~cancelled;
        end
      end
      for (int l = 0; l < NUM_WK; l++) begin
        logic cancel_now;
        if (!wk_valid[l] || wk_tag[l].preg == '0) continue;
        cancel_now = (wk_shadow[l] & cancel_mask) != '0;
        reg_waiting[wk_tag[l]] = cancel_now;
        for (int b = 0; b < SHADOW_W; b++) begin
          reg_by_bit[b][wk_tag[l]] = !cancel_now && wk_shadow[l][b] && !clear_mask[b];
        end
      end

      // ops owed a packet, timed while every source is ready
      keys.delete();
      foreach (owed_since[key]) keys.push_back(key);
      foreach (keys[i]) begin
        op_key_t key;
        key = keys[i];
        if (key_killed(key)) begin
          owed_since.delete(key);
          owed_srcs.delete(key);
          continue;
        end
        if (sources_waiting(owed_srcs[key])) owed_since[key] = cycle_count;
        if (cycle_count - owed_since[key] > longint'(OWED_BOUND)) begin
          rearm_lost <= 1'b1;
          $display("sf_replay_chk: cycle %0d thread %0d seq %0d owed a packet, counted from cycle %0d",
                   cycle_count, key[TID_W+SEQ_W:SEQ_W+1], key[SEQ_W:1], owed_since[key]);
          owed_since[key] = cycle_count;
        end
      end

      // packets of this cycle
      for (int p = 0; p < NUM_PORTS; p++) begin
        op_key_t key;
        shadow_t mask;
        srcs_t   srcs;
        if (!iss_valid[p]) continue;
        key  = key_of(iss_pkt[p].tid, iss_pkt[p].seq, iss_pkt[p].cls);
        srcs = {iss_pkt[p].src3, iss_pkt[p].src2, iss_pkt[p].src1};
        for (int k = 0; k < KILL_WINDOW; k++) begin
          if (kill_hist_valid[k][iss_pkt[p].tid] &&
              seq_at_or_after(iss_pkt[p].seq, kill_hist_seq[k][iss_pkt[p].tid]))
            killed_issued <= 1'b1;
        end
        if (owed_since.exists(key)) begin
          owed_since.delete(key);
          owed_srcs.delete(key);
        end else if (wait_mask.exists(key) && !(iss_pkt[p].cls inside {OC_DIV, OC_FDIV})) begin
          issued_twice <= 1'b1;
          $display("sf_replay_chk: cycle %0d port %0d thread %0d seq %0d class %0d issued at %0d, mask %h own %0b", cycle_count,
                   p, iss_pkt[p].tid, iss_pkt[p].seq, iss_pkt[p].cls, wait_since[key],
                   wait_mask[key], wait_own[key]);
        end
        wait_mask.delete(key);
        wait_own.delete(key);
        wait_srcs.delete(key);
        if (key_killed(key)) continue;
        if ((iss_pkt[p].shadow & cancel_mask) != '0) begin
          owed_since[key] = cycle_count;
          owed_srcs[key]  = srcs;
          rearm_seen <= 1'b1;
          continue;
        end
        mask = iss_pkt[p].shadow & ~clear_mask & ~clear_prev;
        if (mask != '0 || is_mem_read(iss_pkt[p].cls)) begin
          wait_mask[key]  = mask;
          wait_own[key]   = is_mem_read(iss_pkt[p].cls) && is_ld_port(p);
          wait_since[key] = cycle_count;
          wait_srcs[key]  = srcs;
          if (!wait_own[key] && mask == '0) begin
            wait_mask.delete(key);
            wait_own.delete(key);
            wait_srcs.delete(key);
          end
        end
      end

      kill_hist_valid[0] <= kill_valid;
      kill_hist_seq[0]   <= kill_seq;
      for (int k = 1; k < KILL_WINDOW; k++) begin
        kill_hist_valid[k] <= kill_hist_valid[k-1];
        kill_hist_seq[k]   <= kill_hist_seq[k-1];
      end
      cycle_count <= cycle_count + 1;
    end
  end

  a_reissue_once :
  assert property (@(posedge clk) disable iff (!rst_n) !issued_twice)
  else $error("an op left on a port twice without a cancel or bank conflict in between");

  a_reissue_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) !killed_issued)
  else $error("an op killed in the last %0d cycles left on a port", KILL_WINDOW);

  a_reissue_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !rearm_lost)
  else $error("a cancelled op was not issued again within %0d cycles of becoming ready", OWED_BOUND);

  c_rearm :
  cover property (@(posedge clk) disable iff (!rst_n) rearm_seen);

  c_kill_beats_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) kill_drop_seen);

endmodule
