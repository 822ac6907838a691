// =============================================================================
// sf_rob_m47_retire_fv.sv : retire and recovery ignore an empty list's offset
// =============================================================================

module sf_rob_m47_retire_fv
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic    [    ENTRIES-1:0]               ent_done,
    input logic    [    ENTRIES-1:0]               ent_exc,
    input logic    [    ENTRIES-1:0]               ent_serial,
    input logic    [    ENTRIES-1:0]               ent_alloc,
    input logic    [    ENTRIES-1:0]               ent_store,
    input logic    [    ENTRIES-1:0]               ent_load,
    input cause_t                                  ent_cause     [ ENTRIES],
    input areg_t                                   ent_adst      [ ENTRIES],
    input ptag_t                                   ent_pdst      [ ENTRIES],
    input preg_t                                   ent_pold      [ ENTRIES],
    input brtag_t                                  ent_br_tag    [ ENTRIES],
    input fflags_t                                 ent_fflags    [ ENTRIES],
    input logic    [NUM_THREADS-1:0]               has_seg,
    input seg_t    [NUM_THREADS-1:0]               head_seg,
    input seg_t    [NUM_THREADS-1:0]               head_next,
    input logic    [NUM_THREADS-1:0][OFF_W:0]      head_off_unit,
    input logic    [NUM_THREADS-1:0][OFF_W:0]      head_off_mutant,
    input logic    [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols_unit,
    input logic    [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols_mutant,
    input seq_t    [NUM_THREADS-1:0]               tail_seq,
    input logic    [NUM_THREADS-1:0]               kill_valid,
    input seq_t    [NUM_THREADS-1:0]               kill_seq,
    input logic    [NUM_THREADS-1:0]               block,
    input logic                                    lane_reserve,
    input logic    [NUM_THREADS-1:0]               init,
    input logic    [   NUM_BR_PORTS-1:0]           br_valid,
    input tid_t    [   NUM_BR_PORTS-1:0]           br_tid,
    input seq_t    [   NUM_BR_PORTS-1:0]           br_seq,
    input rob_id_t [   NUM_BR_PORTS-1:0]           br_rob,
    input logic    [   NUM_BR_PORTS-1:0]           br_ckpt_valid,
    input ckpt_id_t [  NUM_BR_PORTS-1:0]           br_ckpt,
    input logic    [   NUM_BR_PORTS-1:0]           br_mispredict,
    input logic    [    NUM_THREADS-1:0]           irq_req,
    input logic    [    NUM_THREADS-1:0]           flush_req,
    input logic    [    NUM_THREADS-1:0]           flush_report,
    input thread_state_e [NUM_THREADS-1:0]         state,
    input logic    [        ENTRIES-1:0]           ent_live,
    input seq_t                                    ent_seq       [ ENTRIES],
    input tid_t                                    seg_owner     [ROB_SEGS],
    input logic    [    NUM_THREADS-1:0]           pend_valid,
    input brtag_t  [    NUM_THREADS-1:0]           pend_br_tag,
    input preg_t   [NUM_THREADS-1:0][MAP_ENTRIES-1:0] cm_map,
    input logic    [    NUM_THREADS-1:0]           walk_hold
);

  localparam int COPIES = 2;

  typedef logic [SLOT_W:0] count_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Head offsets of the two segment lists
  // ---------------------------------------------------------------------------
  // The miter of the segment lists proves the offsets and their decoded
  // columns equal for every thread that holds a segment. Elsewhere they are
  // left free in each copy.
  logic [NUM_THREADS-1:0][OFF_W:0] head_off [COPIES];

  assign head_off[0] = head_off_unit;
  assign head_off[1] = head_off_mutant;

  logic [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols [COPIES];

  assign head_cols[0] = head_cols_unit;
  assign head_cols[1] = head_cols_mutant;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (has_seg[t]) assume (head_off_unit[t] == head_off_mutant[t]);
      if (has_seg[t]) assume (head_cols_unit[t] == head_cols_mutant[t]);
    end
  end

  // ---------------------------------------------------------------------------
  // Two copies of retire
  // ---------------------------------------------------------------------------
  count_t  [NUM_THREADS-1:0] rt_take      [COPIES];
  logic    [      WIDTH-1:0] rt_clr_valid [COPIES];
  rob_id_t [      WIDTH-1:0] rt_clr_rob   [COPIES];
  seq_t    [NUM_THREADS-1:0] next_seq     [COPIES];
  logic    [NUM_THREADS-1:0][WIDTH-1:0] ld_free [COPIES];
  logic    [NUM_THREADS-1:0][WIDTH-1:0] st_free [COPIES];
  logic    [NUM_THREADS-1:0] head_valid   [COPIES];
  logic    [NUM_THREADS-1:0] head_exc     [COPIES];
  cause_t  [NUM_THREADS-1:0] head_cause   [COPIES];
  brtag_t  [NUM_THREADS-1:0] head_br_tag  [COPIES];
  count_t                    rt2_count    [COPIES];
  logic    [NUM_THREADS-1:0] rt2_busy     [COPIES];
  logic    [      WIDTH-1:0] cw_valid     [COPIES];
  tid_t    [      WIDTH-1:0] cw_tid       [COPIES];
  areg_t   [      WIDTH-1:0] cw_areg      [COPIES];
  preg_t   [      WIDTH-1:0] cw_preg      [COPIES];
  logic    [      WIDTH-1:0] rel_valid    [COPIES];
  ptag_t   [      WIDTH-1:0] rel_tag      [COPIES];
  logic    [      WIDTH-1:0] occ_valid    [COPIES];
  tid_t    [      WIDTH-1:0] occ_tid      [COPIES];
  logic    [      WIDTH-1:0] occ_fp       [COPIES];
  logic    [      WIDTH-1:0] rt_valid     [COPIES];
  retire_t [      WIDTH-1:0] rt           [COPIES];
  count_t  [NUM_THREADS-1:0] retired      [COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    sf_rob_retire u_retire (
        .clk           (clk),
        .rst_n         (rst_n),
        .ent_done      (ent_done),
        .ent_exc       (ent_exc),
        .ent_serial    (ent_serial),
        .ent_alloc     (ent_alloc),
        .ent_store     (ent_store),
        .ent_load      (ent_load),
        .ent_cause     (ent_cause),
        .ent_adst      (ent_adst),
        .ent_pdst      (ent_pdst),
        .ent_pold      (ent_pold),
        .ent_br_tag    (ent_br_tag),
        .ent_fflags    (ent_fflags),
        .has_seg       (has_seg),
        .head_seg      (head_seg),
        .head_next     (head_next),
        .head_off      (head_off[c]),
        .head_cols     (head_cols[c]),
        .tail_seq      (tail_seq),
        .kill_valid    (kill_valid),
        .kill_seq      (kill_seq),
        .block         (block),
        .lane_reserve  (lane_reserve),
        .init          (init),
        .rt_take       (rt_take[c]),
        .rt_clr_valid  (rt_clr_valid[c]),
        .rt_clr_rob    (rt_clr_rob[c]),
        .next_seq      (next_seq[c]),
        .ld_free       (ld_free[c]),
        .st_free       (st_free[c]),
        .head_valid    (head_valid[c]),
        .head_exc      (head_exc[c]),
        .head_cause    (head_cause[c]),
        .head_br_tag   (head_br_tag[c]),
        .rt2_count     (rt2_count[c]),
        .rt2_busy      (rt2_busy[c]),
        .cw_valid      (cw_valid[c]),
        .cw_tid        (cw_tid[c]),
        .cw_areg       (cw_areg[c]),
        .cw_preg       (cw_preg[c]),
        .rel_valid     (rel_valid[c]),
        .rel_tag       (rel_tag[c]),
        .occ_valid     (occ_valid[c]),
        .occ_tid       (occ_tid[c]),
        .occ_fp        (occ_fp[c]),
        .rt_valid      (rt_valid[c]),
        .rt            (rt[c]),
        .retired       (retired[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Two copies of recovery, each fed by its own retire
  // ---------------------------------------------------------------------------
  // The kill bus and the block go back to retire inside sf_rob. Here retire
  // takes them from the inputs, which covers every value they can have.
  logic       [ NUM_THREADS-1:0]                  irq_ack           [COPIES];
  logic       [ NUM_THREADS-1:0]                  flush_ack         [COPIES];
  logic       [ NUM_THREADS-1:0]                  rc_kill_valid     [COPIES];
  seq_t       [ NUM_THREADS-1:0]                  rc_kill_seq       [COPIES];
  logic       [ NUM_THREADS-1:0]                  rc_kill_branch    [COPIES];
  seg_t       [ NUM_THREADS-1:0]                  rc_kill_seg       [COPIES];
  logic       [ NUM_THREADS-1:0][OFF_W:0]         rc_kill_off       [COPIES];
  logic       [ NUM_THREADS-1:0]                  event_valid       [COPIES];
  logic       [ NUM_THREADS-1:0]                  rc_block          [COPIES];
  logic       [NUM_BR_PORTS-1:0]                  br_cpl_valid      [COPIES];
  rob_id_t    [NUM_BR_PORTS-1:0]                  br_cpl_rob        [COPIES];
  logic       [ NUM_THREADS-1:0]                  trap_valid        [COPIES];
  trap_kind_e [ NUM_THREADS-1:0]                  trap_kind         [COPIES];
  cause_t     [ NUM_THREADS-1:0]                  trap_cause        [COPIES];
  seq_t       [ NUM_THREADS-1:0]                  trap_seq          [COPIES];
  brtag_t     [ NUM_THREADS-1:0]                  trap_brtag        [COPIES];
  logic       [ NUM_THREADS-1:0]                  restore_pend      [COPIES];
  logic       [ NUM_THREADS-1:0]                  restored          [COPIES];
  logic                                           req_valid         [COPIES];
  tid_t                                           req_tid           [COPIES];
  logic                                           req_commit        [COPIES];
  ckpt_id_t                                       req_ckpt          [COPIES];
  preg_t      [ MAP_ENTRIES-1:0]                  req_map           [COPIES];
  logic       [NUM_BR_PORTS-1:0]                  res_valid         [COPIES];
  tid_t       [NUM_BR_PORTS-1:0]                  res_tid           [COPIES];
  seq_t       [NUM_BR_PORTS-1:0]                  res_seq           [COPIES];
  logic       [NUM_BR_PORTS-1:0]                  res_mispredict    [COPIES];
  logic       [NUM_BR_PORTS-1:0]                  res_ckpt_valid    [COPIES];
  ckpt_id_t   [NUM_BR_PORTS-1:0]                  res_ckpt          [COPIES];
  logic       [ NUM_THREADS-1:0]                  hold              [COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : g_recov
    sf_rob_recov u_recov (
        .clk              (clk),
        .rst_n            (rst_n),
        .br_valid         (br_valid),
        .br_tid           (br_tid),
        .br_seq           (br_seq),
        .br_rob           (br_rob),
        .br_ckpt_valid    (br_ckpt_valid),
        .br_ckpt          (br_ckpt),
        .br_mispredict    (br_mispredict),
        .irq_req          (irq_req),
        .irq_ack          (irq_ack[c]),
        .flush_req        (flush_req),
        .flush_report     (flush_report),
        .flush_ack        (flush_ack[c]),
        .state            (state),
        .ent_live         (ent_live),
        .ent_seq          (ent_seq),
        .seg_owner        (seg_owner),
        .next_seq         (next_seq[c]),
        .head_valid       (head_valid[c]),
        .head_exc         (head_exc[c]),
        .head_cause       (head_cause[c]),
        .head_br_tag      (head_br_tag[c]),
        .pend_valid       (pend_valid),
        .pend_br_tag      (pend_br_tag),
        .cm_map           (cm_map),
        .walk_hold        (walk_hold),
        .kill_valid       (rc_kill_valid[c]),
        .kill_seq         (rc_kill_seq[c]),
        .kill_branch      (rc_kill_branch[c]),
        .kill_seg         (rc_kill_seg[c]),
        .kill_off         (rc_kill_off[c]),
        .event_valid      (event_valid[c]),
        .block            (rc_block[c]),
        .restore_pend     (restore_pend[c]),
        .restored         (restored[c]),
        .br_cpl_valid     (br_cpl_valid[c]),
        .br_cpl_rob       (br_cpl_rob[c]),
        .trap_valid       (trap_valid[c]),
        .trap_kind        (trap_kind[c]),
        .trap_cause       (trap_cause[c]),
        .trap_seq         (trap_seq[c]),
        .trap_brtag       (trap_brtag[c]),
        .req_valid        (req_valid[c]),
        .req_tid          (req_tid[c]),
        .req_commit       (req_commit[c]),
        .req_ckpt         (req_ckpt[c]),
        .req_map          (req_map[c]),
        .res_valid        (res_valid[c]),
        .res_tid          (res_tid[c]),
        .res_seq          (res_seq[c]),
        .res_mispredict   (res_mispredict[c]),
        .res_ckpt_valid   (res_ckpt_valid[c]),
        .res_ckpt         (res_ckpt[c]),
        .hold             (hold[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Every output equal in every cycle
  // ---------------------------------------------------------------------------
  // The head cause and branch tag of retire go only to recovery, so they are
  // compared through the outputs of recovery.
  logic same;
  logic same_recovery;

  assign same = (rt_take[0] == rt_take[1]) &&
                (rt_clr_valid[0] == rt_clr_valid[1]) &&
                (rt_clr_rob[0] == rt_clr_rob[1]) &&
                (next_seq[0] == next_seq[1]) &&
                (ld_free[0] == ld_free[1]) &&
                (st_free[0] == st_free[1]) &&
                (head_valid[0] == head_valid[1]) &&
                (head_exc[0] == head_exc[1]) &&
                (rt2_count[0] == rt2_count[1]) &&
                (rt2_busy[0] == rt2_busy[1]) &&
                (cw_valid[0] == cw_valid[1]) &&
                (cw_tid[0] == cw_tid[1]) &&
                (cw_areg[0] == cw_areg[1]) &&
                (cw_preg[0] == cw_preg[1]) &&
                (rel_valid[0] == rel_valid[1]) &&
                (rel_tag[0] == rel_tag[1]) &&
                (occ_valid[0] == occ_valid[1]) &&
                (occ_tid[0] == occ_tid[1]) &&
                (occ_fp[0] == occ_fp[1]) &&
                (rt_valid[0] == rt_valid[1]) &&
                (rt[0] == rt[1]) &&
                (retired[0] == retired[1]);

  assign same_recovery = (irq_ack[0] == irq_ack[1]) &&
                         (flush_ack[0] == flush_ack[1]) &&
                         (rc_kill_valid[0] == rc_kill_valid[1]) &&
                         (rc_kill_seq[0] == rc_kill_seq[1]) &&
                         (rc_kill_branch[0] == rc_kill_branch[1]) &&
                         (rc_kill_seg[0] == rc_kill_seg[1]) &&
                         (rc_kill_off[0] == rc_kill_off[1]) &&
                         (event_valid[0] == event_valid[1]) &&
                         (rc_block[0] == rc_block[1]) &&
                         (br_cpl_valid[0] == br_cpl_valid[1]) &&
                         (br_cpl_rob[0] == br_cpl_rob[1]) &&
                         (trap_valid[0] == trap_valid[1]) &&
                         (trap_kind[0] == trap_kind[1]) &&
                         (trap_cause[0] == trap_cause[1]) &&
                         (trap_seq[0] == trap_seq[1]) &&
                         (trap_brtag[0] == trap_brtag[1]) &&
                         (restore_pend[0] == restore_pend[1]) &&
                         (restored[0] == restored[1]) &&
                         (req_valid[0] == req_valid[1]) &&
                         (req_tid[0] == req_tid[1]) &&
                         (req_commit[0] == req_commit[1]) &&
                         (req_ckpt[0] == req_ckpt[1]) &&
                         (req_map[0] == req_map[1]) &&
                         (res_valid[0] == res_valid[1]) &&
                         (res_tid[0] == res_tid[1]) &&
                         (res_seq[0] == res_seq[1]) &&
                         (res_mispredict[0] == res_mispredict[1]) &&
                         (res_ckpt_valid[0] == res_ckpt_valid[1]) &&
                         (res_ckpt[0] == res_ckpt[1]) &&
                         (hold[0] == hold[1]);

  always_comb begin
    if (!first_q) begin
      assert (same);
      assert (same_recovery);
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // Every register of retire and recovery, so a register added later fails
  // the proof until it is listed here
  logic same_state;
  logic same_recovery_state;

  assign same_state = (g_copy[0].u_retire.next_seq_q == g_copy[1].u_retire.next_seq_q) &&
                      (g_copy[0].u_retire.rotate_q == g_copy[1].u_retire.rotate_q) &&
                      (g_copy[0].u_retire.rt2_valid_q == g_copy[1].u_retire.rt2_valid_q) &&
                      (g_copy[0].u_retire.rt2_tid_q == g_copy[1].u_retire.rt2_tid_q) &&
                      (g_copy[0].u_retire.rt2_rob_q == g_copy[1].u_retire.rt2_rob_q) &&
                      (g_copy[0].u_retire.rt2_seq_q == g_copy[1].u_retire.rt2_seq_q) &&
                      (g_copy[0].u_retire.rt2_count_q == g_copy[1].u_retire.rt2_count_q) &&
                      (g_copy[0].u_retire.rt_valid_q == g_copy[1].u_retire.rt_valid_q) &&
                      (g_copy[0].u_retire.rt_q == g_copy[1].u_retire.rt_q) &&
                      (g_copy[0].u_retire.retired_q == g_copy[1].u_retire.retired_q);

  assign same_recovery_state =
      (g_recov[0].u_recov.br_valid_q == g_recov[1].u_recov.br_valid_q) &&
      (g_recov[0].u_recov.br_tid_q == g_recov[1].u_recov.br_tid_q) &&
      (g_recov[0].u_recov.br_seq_q == g_recov[1].u_recov.br_seq_q) &&
      (g_recov[0].u_recov.br_rob_q == g_recov[1].u_recov.br_rob_q) &&
      (g_recov[0].u_recov.br_ckpt_valid_q == g_recov[1].u_recov.br_ckpt_valid_q) &&
      (g_recov[0].u_recov.br_ckpt_q == g_recov[1].u_recov.br_ckpt_q) &&
      (g_recov[0].u_recov.br_mispredict_q == g_recov[1].u_recov.br_mispredict_q) &&
      (g_recov[0].u_recov.br_read_q == g_recov[1].u_recov.br_read_q) &&
      (g_recov[0].u_recov.irq_q == g_recov[1].u_recov.irq_q) &&
      (g_recov[0].u_recov.kill_q == g_recov[1].u_recov.kill_q) &&
      (g_recov[0].u_recov.kill_seq_q == g_recov[1].u_recov.kill_seq_q) &&
      (g_recov[0].u_recov.kill_branch_q == g_recov[1].u_recov.kill_branch_q) &&
      (g_recov[0].u_recov.kill_seg_q == g_recov[1].u_recov.kill_seg_q) &&
      (g_recov[0].u_recov.kill_off_q == g_recov[1].u_recov.kill_off_q) &&
      (g_recov[0].u_recov.trap_q == g_recov[1].u_recov.trap_q) &&
      (g_recov[0].u_recov.trap_kind_q == g_recov[1].u_recov.trap_kind_q) &&
      (g_recov[0].u_recov.trap_cause_q == g_recov[1].u_recov.trap_cause_q) &&
      (g_recov[0].u_recov.trap_seq_q == g_recov[1].u_recov.trap_seq_q) &&
      (g_recov[0].u_recov.trap_brtag_q == g_recov[1].u_recov.trap_brtag_q) &&
      (g_recov[0].u_recov.irq_ack_q == g_recov[1].u_recov.irq_ack_q) &&
      (g_recov[0].u_recov.flush_ack_q == g_recov[1].u_recov.flush_ack_q) &&
      (g_recov[0].u_recov.flush_late_q == g_recov[1].u_recov.flush_late_q) &&
      (g_recov[0].u_recov.restore_q == g_recov[1].u_recov.restore_q) &&
      (g_recov[0].u_recov.restore_commit_q == g_recov[1].u_recov.restore_commit_q) &&
      (g_recov[0].u_recov.restore_ckpt_q == g_recov[1].u_recov.restore_ckpt_q) &&
      (g_recov[0].u_recov.restore_rotate_q == g_recov[1].u_recov.restore_rotate_q) &&
      (g_recov[0].u_recov.hold_q == g_recov[1].u_recov.hold_q);

  always_comb begin
    if (!first_q) begin
      assert (same_state);
      assert (same_recovery_state);
    end
  end

  // The RT2 registers and most of recovery have no reset. Both copies power
  // up alike.
  always_comb begin
    if (first_q) begin
      assume (same_state);
      assume (same_recovery_state);
    end
  end

endmodule
