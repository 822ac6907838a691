// =============================================================================
// sf_rob_recov.sv : recovery events, kill bus, traps and restores
// =============================================================================

module sf_rob_recov
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // branch resolutions and interrupt pins
    input  logic     [NUM_BR_PORTS-1:0] br_valid,
    input  tid_t     [NUM_BR_PORTS-1:0] br_tid,
    input  seq_t     [NUM_BR_PORTS-1:0] br_seq,
    input  rob_id_t  [NUM_BR_PORTS-1:0] br_rob,
    input  logic     [NUM_BR_PORTS-1:0] br_ckpt_valid,
    input  ckpt_id_t [NUM_BR_PORTS-1:0] br_ckpt,
    input  logic     [NUM_BR_PORTS-1:0] br_mispredict,
    input  logic     [ NUM_THREADS-1:0] irq_req,
    output logic     [ NUM_THREADS-1:0] irq_ack,

    // thread control
    input  logic          [NUM_THREADS-1:0] flush_req,
    input  logic          [NUM_THREADS-1:0] flush_report,
    output logic          [NUM_THREADS-1:0] flush_ack,
    input  thread_state_e [NUM_THREADS-1:0] state,

    // entry state, oldest ops and committed tables
    input logic   [    ENTRIES-1:0]                  ent_live,
    input seq_t                                      ent_seq    [ ENTRIES],
    input tid_t                                      seg_owner  [ROB_SEGS],
    input seq_t   [NUM_THREADS-1:0]                  next_seq,
    input logic   [NUM_THREADS-1:0]                  head_valid,
    input logic   [NUM_THREADS-1:0]                  head_exc,
    input cause_t [NUM_THREADS-1:0]                  head_cause,
    input brtag_t [NUM_THREADS-1:0]                  head_br_tag,
    input logic   [NUM_THREADS-1:0]                  pend_valid,
    input brtag_t [NUM_THREADS-1:0]                  pend_br_tag,
    input preg_t  [NUM_THREADS-1:0][MAP_ENTRIES-1:0] cm_map,
    input logic   [NUM_THREADS-1:0]                  walk_hold,

    // kill bus and its details
    output logic [NUM_THREADS-1:0]          kill_valid,
    output seq_t [NUM_THREADS-1:0]          kill_seq,
    output logic [NUM_THREADS-1:0]          kill_branch,
    output seg_t [NUM_THREADS-1:0]          kill_seg,
    output logic [NUM_THREADS-1:0][OFF_W:0] kill_off,
    output logic [NUM_THREADS-1:0]          event_valid,
    output logic [NUM_THREADS-1:0]          block,

    // branch completions
    output logic    [NUM_BR_PORTS-1:0] br_cpl_valid,
    output rob_id_t [NUM_BR_PORTS-1:0] br_cpl_rob,

    // trap report
    output logic       [NUM_THREADS-1:0] trap_valid,
    output trap_kind_e [NUM_THREADS-1:0] trap_kind,
    output cause_t     [NUM_THREADS-1:0] trap_cause,
    output seq_t       [NUM_THREADS-1:0] trap_seq,
    output brtag_t     [NUM_THREADS-1:0] trap_brtag,

    // restores, resolutions and hold
    output logic     [ NUM_THREADS-1:0] restore_pend,
    output logic     [ NUM_THREADS-1:0] restored,
    output logic                        req_valid,
    output tid_t                        req_tid,
    output logic                        req_commit,
    output ckpt_id_t                    req_ckpt,
    output preg_t    [ MAP_ENTRIES-1:0] req_map,
    output logic     [NUM_BR_PORTS-1:0] res_valid,
    output tid_t     [NUM_BR_PORTS-1:0] res_tid,
    output seq_t     [NUM_BR_PORTS-1:0] res_seq,
    output logic     [NUM_BR_PORTS-1:0] res_mispredict,
    output logic     [NUM_BR_PORTS-1:0] res_ckpt_valid,
    output ckpt_id_t [NUM_BR_PORTS-1:0] res_ckpt,
    output logic     [ NUM_THREADS-1:0] hold
);

  typedef logic [OFF_W:0] offs_t;

  typedef enum logic [1:0] {
    RESTORE_COMMIT = 2'd0,
    RESTORE_CKPT   = 2'd1,
    RESTORE_UNDO   = 2'd2
  } restore_e;

  // ---------------------------------------------------------------------------
  // Pin registers
  // ---------------------------------------------------------------------------
  logic     [NUM_BR_PORTS-1:0] br_valid_q;
  tid_t     [NUM_BR_PORTS-1:0] br_tid_q;
  seq_t     [NUM_BR_PORTS-1:0] br_seq_q;
  rob_id_t  [NUM_BR_PORTS-1:0] br_rob_q;
  logic     [NUM_BR_PORTS-1:0] br_ckpt_valid_q;
  ckpt_id_t [NUM_BR_PORTS-1:0] br_ckpt_q;
  logic     [NUM_BR_PORTS-1:0] br_mispredict_q;
  rob_id_t  [NUM_BR_PORTS-1:0] br_read_q;
  logic     [ NUM_THREADS-1:0] irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      br_valid_q <= '0;
      irq_q      <= '0;
    end else begin
      br_valid_q <= br_valid;
      irq_q      <= irq_req;
    end
  end

  always_ff @(posedge clk) begin
    br_tid_q        <= br_tid;
    br_seq_q        <= br_seq;
    br_rob_q        <= br_rob;
    br_ckpt_valid_q <= br_ckpt_valid;
    br_ckpt_q       <= br_ckpt;
    br_mispredict_q <= br_mispredict;
  end

  // A second copy of the entry number drives only the live check, whose read
  // across every entry would otherwise load the flop that also leaves the
  // unit. It is loaded with the valid lane alone, which keeps synthesis from
  // merging the two copies.
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_BR_PORTS; p++) begin
      if (br_valid[p]) br_read_q[p] <= br_rob[p];
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic       [ NUM_THREADS-1:0] kill_q;
  seq_t       [ NUM_THREADS-1:0] kill_seq_q;
  logic       [ NUM_THREADS-1:0] kill_branch_q;
  seg_t       [ NUM_THREADS-1:0] kill_seg_q;
  offs_t      [ NUM_THREADS-1:0] kill_off_q;
  logic       [ NUM_THREADS-1:0] trap_q;
  trap_kind_e [ NUM_THREADS-1:0] trap_kind_q;
  cause_t     [ NUM_THREADS-1:0] trap_cause_q;
  seq_t       [ NUM_THREADS-1:0] trap_seq_q;
  brtag_t     [ NUM_THREADS-1:0] trap_brtag_q;
  logic       [ NUM_THREADS-1:0] irq_ack_q;
  logic       [ NUM_THREADS-1:0] flush_ack_q;
  logic       [ NUM_THREADS-1:0] flush_late_q;
  logic       [ NUM_THREADS-1:0] restore_q;
  logic       [ NUM_THREADS-1:0] restore_commit_q;
  ckpt_id_t   [ NUM_THREADS-1:0] restore_ckpt_q;
  tid_t                          restore_rotate_q;
  logic       [ NUM_THREADS-1:0] hold_q;

  // ---------------------------------------------------------------------------
  // Resolutions of live branches
  // ---------------------------------------------------------------------------
  logic       [NUM_BR_PORTS-1:0] br_live;

  always_comb begin
    for (int p = 0; p < NUM_BR_PORTS; p++) begin
      rob_id_t e;
      tid_t    t;
      e = br_read_q[p];
      t = br_tid_q[p];
      br_live[p] = br_valid_q[p] && ent_live[e] && (seg_owner[e[ROB_ID_W-1:OFF_W]] == t) &&
                   (ent_seq[e] == br_seq_q[p]) &&
                   !(kill_q[t] && seq_at_or_after(br_seq_q[p], kill_seq_q[t]));
    end
    br_cpl_valid      = br_live;
    br_cpl_rob        = br_rob_q;
  end

  // ---------------------------------------------------------------------------
  // Events per thread, oldest flush point wins
  // ---------------------------------------------------------------------------
  logic       [NUM_THREADS-1:0] flush_take;
  logic       [NUM_THREADS-1:0] irq_due;
  logic       [NUM_THREADS-1:0] irq_take;
  logic       [NUM_THREADS-1:0] exc_take;
  seq_t       [NUM_THREADS-1:0] event_seq;
  restore_e   [NUM_THREADS-1:0] event_kind;
  ckpt_id_t   [NUM_THREADS-1:0] event_ckpt;
  seg_t       [NUM_THREADS-1:0] event_seg;
  offs_t      [NUM_THREADS-1:0] event_off;
  logic       [NUM_THREADS-1:0] event_trap;
  trap_kind_e [NUM_THREADS-1:0] event_trap_kind;
  cause_t     [NUM_THREADS-1:0] event_cause;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      // An exception at the head goes before an interrupt at the same boundary.
      // Retire is blocked on irq_due alone, which keeps the entry read off the
      // retire path and changes nothing, because an excepting head retires nothing.
      flush_take[t] = flush_req[t] && !kill_q[t] && !flush_late_q[t];
      irq_due[t]    = irq_q[t] && !irq_ack_q[t] && (state[t] == TS_ACTIVE) && !kill_q[t] &&
                      !flush_take[t];
      exc_take[t] = head_exc[t] && !kill_q[t] && !flush_take[t];
      irq_take[t] = irq_due[t] && !exc_take[t];

      event_valid[t] = 1'b0;
      event_seq[t] = next_seq[t];
      event_kind[t] = RESTORE_COMMIT;
      event_ckpt[t] = '0;
      event_seg[t] = '0;
      event_off[t] = '0;
      event_trap[t] = 1'b0;
      event_trap_kind[t] = TRAP_EXC;
      event_cause[t] = '0;

      if (flush_take[t] || irq_take[t] || exc_take[t]) begin
        event_valid[t] = 1'b1;
        if (flush_take[t]) begin
          event_trap[t]      = flush_report[t];
          event_trap_kind[t] = TRAP_PARK;
        end else if (exc_take[t]) begin
          event_trap[t]  = head_cause[t] != CAUSE_REFETCH;
          event_cause[t] = head_cause[t];
        end else begin
          event_trap[t]      = 1'b1;
          event_trap_kind[t] = TRAP_INTR;
        end
      end else begin
        for (int p = 0; p < NUM_BR_PORTS; p++) begin
          if (br_live[p] && br_mispredict_q[p] && br_tid_q[p] == tid_t'(t) &&
              (!event_valid[t] || seq_older(
                  br_seq_q[p] + 1'b1, event_seq[t]
              ))) begin
            event_valid[t] = 1'b1;
            event_seq[t]   = br_seq_q[p] + 1'b1;
            event_kind[t]  = br_ckpt_valid_q[p] ? RESTORE_CKPT : RESTORE_UNDO;
            event_ckpt[t]  = br_ckpt_q[p];
            event_seg[t]   = br_rob_q[p][ROB_ID_W-1:OFF_W];
            event_off[t]   = offs_t'(br_rob_q[p][OFF_W-1:0]) + 1'b1;
          end
        end
      end
    end
    block = flush_take | irq_due;
  end

  // Resolutions killed by a same-cycle event are dropped. The event of the
  // thread is either a flush, interrupt or exception from the next op, or the
  // oldest mispredicted live branch, so each resolution is compared with
  // every such branch from registers and the live checks come in last.
  logic [NUM_THREADS-1:0]                   head_event;
  logic [NUM_BR_PORTS-1:0]                  behind_head;
  logic [NUM_BR_PORTS-1:0][NUM_BR_PORTS-1:0] behind_branch;

  always_comb begin
    head_event = flush_take | irq_take | exc_take;
    for (int p = 0; p < NUM_BR_PORTS; p++) begin
      tid_t t;
      t = br_tid_q[p];
      behind_head[p] = head_event[t] && seq_at_or_after(br_seq_q[p], next_seq[t]);
      for (int q = 0; q < NUM_BR_PORTS; q++) begin
        behind_branch[p][q] = !head_event[t] && br_mispredict_q[q] && br_tid_q[q] == t &&
                              seq_at_or_after(br_seq_q[p], br_seq_q[q] + 1'b1);
      end
    end
    for (int p = 0; p < NUM_BR_PORTS; p++) begin
      res_valid[p] = br_live[p] && !behind_head[p] && (behind_branch[p] & br_live) == '0;
    end
    res_tid        = br_tid_q;
    res_seq        = br_seq_q;
    res_mispredict = br_mispredict_q;
    res_ckpt_valid = br_ckpt_valid_q;
    res_ckpt       = br_ckpt_q;
  end

  // ---------------------------------------------------------------------------
  // Restore requests, one a cycle
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] served;

  always_comb begin
    req_valid = 1'b0;
    req_tid   = '0;
    for (int k = NUM_THREADS - 1; k >= 0; k--) begin
      tid_t t;
      t = restore_rotate_q + tid_t'(k);
      if (restore_q[t]) begin
        req_valid = 1'b1;
        req_tid   = t;
      end
    end
    req_commit = restore_commit_q[req_tid];
    req_ckpt   = restore_ckpt_q[req_tid];
    req_map    = cm_map[req_tid];
    served     = '0;
    if (req_valid) served[req_tid] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] restore_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (event_valid[t]) restore_d[t] = event_kind[t] != RESTORE_UNDO;
      else restore_d[t] = restore_q[t] && !served[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_q           <= '0;
      trap_q           <= '0;
      irq_ack_q        <= '0;
      flush_ack_q      <= '0;
      flush_late_q     <= '0;
      restore_q        <= '0;
      restore_rotate_q <= '0;
      hold_q           <= '0;
    end else begin
      kill_q       <= event_valid;
      trap_q       <= event_valid & event_trap;
      irq_ack_q    <= (irq_ack_q | irq_take) & irq_q;
      flush_ack_q  <= flush_take;
      flush_late_q <= flush_ack_q;
      restore_q    <= restore_d;
      if (req_valid) restore_rotate_q <= req_tid + 1'b1;
      hold_q <= event_valid | restore_d | served | walk_hold;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_seq_q[t]    <= event_seq[t];
      kill_branch_q[t] <= event_kind[t] != RESTORE_COMMIT;
      kill_seg_q[t]    <= event_seg[t];
      kill_off_q[t]    <= event_off[t];
      trap_kind_q[t]   <= event_trap_kind[t];
      trap_cause_q[t]  <= event_cause[t];
      trap_seq_q[t]    <= event_seq[t];
      // The named op can still be ahead of dispatch, and a thread with nothing
      // accepted past its retire point reports a zero tag.
      if (head_valid[t]) trap_brtag_q[t] <= head_br_tag[t];
      else if (pend_valid[t]) trap_brtag_q[t] <= pend_br_tag[t];
      else trap_brtag_q[t] <= '0;
      if (event_valid[t]) begin
        restore_commit_q[t] <= event_kind[t] == RESTORE_COMMIT;
        restore_ckpt_q[t]   <= event_ckpt[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign kill_valid   = kill_q;
  assign kill_seq     = kill_seq_q;
  assign kill_branch  = kill_branch_q;
  assign restore_pend = restore_q;
  assign restored     = served;
  assign kill_seg     = kill_seg_q;
  assign kill_off     = kill_off_q;
  assign trap_valid   = trap_q;
  assign trap_kind    = trap_kind_q;
  assign trap_cause   = trap_cause_q;
  assign trap_seq     = trap_seq_q;
  assign trap_brtag   = trap_brtag_q;
  assign irq_ack      = irq_ack_q;
  assign flush_ack    = flush_ack_q;
  assign hold         = hold_q;

endmodule
