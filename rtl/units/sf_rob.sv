// =============================================================================
// sf_rob.sv : reorder buffer, retire, recovery and kill bus
// =============================================================================

module sf_rob
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sf_rob_ds_if.rob  rob_ds,
    sf_release_if.rob release_bus,
    sf_recov_if.rob   recov,
    sf_kill_if.src    kill,
    sf_thr_if.rob     thr,
    sf_ctl_if.unit    ctl,
    sf_stat_if.rob    stat,

    // lanes accepted at the engine input
    input logic   [NUM_THREADS-1:0][WIDTH-1:0] acc_valid,
    input brtag_t [NUM_THREADS-1:0][WIDTH-1:0] acc_br_tag,

    // writeback
    input logic    [NUM_PORTS-1:0] wb_valid,
    input tid_t    [NUM_PORTS-1:0] wb_tid,
    input rob_id_t [NUM_PORTS-1:0] wb_rob,
    input logic    [NUM_PORTS-1:0] wb_exc,
    input cause_t  [NUM_PORTS-1:0] wb_cause,
    input fflags_t [NUM_PORTS-1:0] wb_fflags,

    // load responses and refills
    input logic     [NUM_LD_PORTS-1:0] ld_resp_valid,
    input ld_resp_e [NUM_LD_PORTS-1:0] ld_resp_kind,
    input tid_t     [NUM_LD_PORTS-1:0] ld_resp_tid,
    input rob_id_t  [NUM_LD_PORTS-1:0] ld_resp_rob,
    input logic     [NUM_LD_PORTS-1:0] ld_resp_exc,
    input cause_t   [NUM_LD_PORTS-1:0] ld_resp_cause,
    input logic     [NUM_LD_PORTS-1:0] refill_valid,
    input tid_t     [NUM_LD_PORTS-1:0] refill_tid,
    input rob_id_t  [NUM_LD_PORTS-1:0] refill_rob,
    input logic     [NUM_LD_PORTS-1:0] refill_exc,
    input cause_t   [NUM_LD_PORTS-1:0] refill_cause,

    // branch resolution
    input logic     [NUM_BR_PORTS-1:0] br_valid,
    input tid_t     [NUM_BR_PORTS-1:0] br_tid,
    input seq_t     [NUM_BR_PORTS-1:0] br_seq,
    input rob_id_t  [NUM_BR_PORTS-1:0] br_rob,
    input logic     [NUM_BR_PORTS-1:0] br_ckpt_valid,
    input ckpt_id_t [NUM_BR_PORTS-1:0] br_ckpt,
    input logic     [NUM_BR_PORTS-1:0] br_mispredict,

    // retire and trap reports, interrupts
    output logic       [      WIDTH-1:0] rt_valid,
    output retire_t    [      WIDTH-1:0] rt,
    output logic       [NUM_THREADS-1:0] trap_valid,
    output trap_kind_e [NUM_THREADS-1:0] trap_kind,
    output cause_t     [NUM_THREADS-1:0] trap_cause,
    output seq_t       [NUM_THREADS-1:0] trap_seq,
    output brtag_t     [NUM_THREADS-1:0] trap_brtag,
    input  logic       [NUM_THREADS-1:0] irq_req,
    output logic       [NUM_THREADS-1:0] irq_ack
);

  localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES;
  localparam int MAP_W = $clog2(MAP_ENTRIES);

  typedef logic [OFF_W:0] offs_t;

  // ---------------------------------------------------------------------------
  // Connections between the parts
  // ---------------------------------------------------------------------------
  logic    [     ENTRIES-1:0]                  ent_live;
  logic    [     ENTRIES-1:0]                  ent_pend;
  logic    [     ENTRIES-1:0]                  ent_undo;
  logic    [     ENTRIES-1:0]                  ent_done;
  logic    [     ENTRIES-1:0]                  ent_exc;
  logic    [     ENTRIES-1:0]                  ent_serial;
  logic    [     ENTRIES-1:0]                  ent_alloc;
  logic    [     ENTRIES-1:0]                  ent_store;
  logic    [     ENTRIES-1:0]                  ent_load;
  logic    [     ENTRIES-1:0]                  ent_credit;
  cause_t                                      ent_cause         [ ENTRIES];
  seq_t                                        ent_seq           [ ENTRIES];
  areg_t                                       ent_adst          [ ENTRIES];
  ptag_t                                       ent_pdst          [ ENTRIES];
  preg_t                                       ent_pold          [ ENTRIES];
  brtag_t                                      ent_br_tag        [ ENTRIES];
  fflags_t                                     ent_fflags        [ ENTRIES];

  seg_t                                        seg_next          [ROB_SEGS];
  seg_t                                        seg_prev          [ROB_SEGS];
  tid_t                                        seg_owner         [ROB_SEGS];
  logic    [ NUM_THREADS-1:0]                  has_seg;
  seg_t    [ NUM_THREADS-1:0]                  head_seg;
  seg_t    [ NUM_THREADS-1:0]                  head_next;
  offs_t   [ NUM_THREADS-1:0]                  head_off;
  logic    [ NUM_THREADS-1:0][  SEG_ENTRIES-1:0] head_cols;
  seg_t    [ NUM_THREADS-1:0]                  tail_seg;
  offs_t   [ NUM_THREADS-1:0]                  tail_off;
  seg_t    [ NUM_THREADS-1:0]                  candidates;
  seq_t    [ NUM_THREADS-1:0]                  tail_seq;
  logic    [ NUM_THREADS-1:0]                  has_seg_d;
  seg_t    [ NUM_THREADS-1:0]                  tail_seg_d;
  offs_t   [ NUM_THREADS-1:0]                  tail_off_d;
  seq_t    [ NUM_THREADS-1:0]                  tail_seq_d;
  logic    [ NUM_THREADS-1:0]                  region_valid;
  seg_t    [ NUM_THREADS-1:0]                  region_seg;
  offs_t   [ NUM_THREADS-1:0]                  region_off;
  seg_t    [ NUM_THREADS-1:0]                  old_tail_seg;
  offs_t   [ NUM_THREADS-1:0]                  old_tail_off;
  rob_id_t [       WIDTH-1:0]                  ds_rob;

  logic    [ NUM_THREADS-1:0]                  kill_valid;
  seq_t    [ NUM_THREADS-1:0]                  kill_seq;
  logic    [ NUM_THREADS-1:0]                  kill_branch;
  logic    [ NUM_THREADS-1:0]                  restore_pend;
  logic    [ NUM_THREADS-1:0]                  restored;
  seg_t    [ NUM_THREADS-1:0]                  kill_seg;
  offs_t   [ NUM_THREADS-1:0]                  kill_off;
  logic    [ NUM_THREADS-1:0]                  event_valid;
  logic    [ NUM_THREADS-1:0]                  block;
  logic    [NUM_BR_PORTS-1:0]                  br_cpl_valid;
  rob_id_t [NUM_BR_PORTS-1:0]                  br_cpl_rob;

  logic    [ NUM_THREADS-1:0][       SLOT_W:0] rt_take;
  logic    [       WIDTH-1:0]                  rt_clr_valid;
  rob_id_t [       WIDTH-1:0]                  rt_clr_rob;
  seq_t    [ NUM_THREADS-1:0]                  next_seq;
  logic    [ NUM_THREADS-1:0]                  head_valid;
  logic    [ NUM_THREADS-1:0]                  head_exc;
  cause_t  [ NUM_THREADS-1:0]                  head_cause;
  brtag_t  [ NUM_THREADS-1:0]                  head_br_tag;
  logic    [ NUM_THREADS-1:0]                  pend_valid;
  brtag_t  [ NUM_THREADS-1:0]                  pend_br_tag;
  logic    [        SLOT_W:0]                  rt2_count;
  logic    [ NUM_THREADS-1:0]                  rt2_busy;
  logic    [       WIDTH-1:0]                  cw_valid;
  tid_t    [       WIDTH-1:0]                  cw_tid;
  areg_t   [       WIDTH-1:0]                  cw_areg;
  preg_t   [       WIDTH-1:0]                  cw_preg;
  logic    [       WIDTH-1:0]                  rt_rel_valid;
  ptag_t   [       WIDTH-1:0]                  rt_rel_tag;
  logic    [       WIDTH-1:0]                  rt_occ_valid;
  tid_t    [       WIDTH-1:0]                  rt_occ_tid;
  logic    [       WIDTH-1:0]                  rt_occ_fp;
  logic    [ NUM_THREADS-1:0][      WIDTH-1:0] rt_ld_free;
  logic    [ NUM_THREADS-1:0][      WIDTH-1:0] rt_st_free;

  preg_t   [ NUM_THREADS-1:0][MAP_ENTRIES-1:0] cm_map;

  logic    [       WIDTH-1:0]                  wk_rel_valid;
  ptag_t   [       WIDTH-1:0]                  wk_rel_tag;
  logic    [       WIDTH-1:0]                  wk_occ_valid;
  tid_t    [       WIDTH-1:0]                  wk_occ_tid;
  logic    [       WIDTH-1:0]                  wk_occ_fp;
  logic    [       WIDTH-1:0]                  wk_undo_valid;
  tid_t                                        wk_undo_tid;
  areg_t   [       WIDTH-1:0]                  wk_undo_areg;
  preg_t   [       WIDTH-1:0]                  wk_undo_preg;
  logic    [       WIDTH-1:0]                  wk_clr_valid;
  rob_id_t [       WIDTH-1:0]                  wk_clr_rob;
  logic    [       WIDTH-1:0]                  wk_ld_free;
  logic    [       WIDTH-1:0]                  wk_st_free;
  logic    [             1:0]                  wk_free_valid;
  seg_t    [             1:0]                  wk_free_seg;
  tid_t                                        wk_free_tid;
  logic    [       WIDTH-1:0]                  cm_clr_valid;
  tid_t                                        cm_clr_tid;
  logic    [       WIDTH-1:0][      MAP_W-1:0] cm_clr_idx;
  logic    [ NUM_THREADS-1:0]                  walk_pend;
  seg_t    [ NUM_THREADS-1:0]                  walk_seg;
  offs_t   [ NUM_THREADS-1:0]                  walk_off;
  logic                                        lane_reserve;
  logic    [ NUM_THREADS-1:0]                  walk_hold;
  logic    [ NUM_THREADS-1:0]                  walk_busy;
  logic    [ NUM_THREADS-1:0]                  idle_q;

  // ---------------------------------------------------------------------------
  // Dispatch slots hit by the kill in this cycle are written as killed
  // ---------------------------------------------------------------------------
  logic    [       WIDTH-1:0]                  ds_killed;
  logic    [       WIDTH-1:0]                  ds_undo;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      ds_killed[i] = rob_ds.valid[i] && kill_valid[rob_ds.tid[i]] &&
          seq_at_or_after(rob_ds.seq[i], kill_seq[rob_ds.tid[i]]);
      ds_undo[i] = ds_killed[i] && !restored[rob_ds.tid[i]];
    end
  end

  // ---------------------------------------------------------------------------
  // Entry storage and completion
  // ---------------------------------------------------------------------------
  sf_rob_entries u_entries (
      .clk              (clk),
      .rst_n            (rst_n),
      .ds_valid         (rob_ds.valid),
      .ds_tid           (rob_ds.tid),
      .ds_rob           (ds_rob),
      .ds_seq           (rob_ds.seq),
      .ds_cls           (rob_ds.cls),
      .ds_adst          (rob_ds.adst),
      .ds_pdst          (rob_ds.pdst),
      .ds_pold          (rob_ds.pold),
      .ds_alloc         (rob_ds.alloc),
      .ds_done          (rob_ds.done),
      .ds_two_halves    (rob_ds.two_halves),
      .ds_br_tag        (rob_ds.br_tag),
      .ds_serial        (rob_ds.serial),
      .ds_killed        (ds_killed),
      .ds_undo          (ds_undo),
      .kill_valid       (kill_valid),
      .kill_seq         (kill_seq),
      .restored         (restored),
      .seg_owner        (seg_owner),
      .rt_clr_valid     (rt_clr_valid),
      .rt_clr_rob       (rt_clr_rob),
      .wk_clr_valid     (wk_clr_valid),
      .wk_clr_rob       (wk_clr_rob),
      .rt_ld_free       (rt_ld_free),
      .rt_st_free       (rt_st_free),
      .wk_ld_free       (wk_ld_free),
      .wk_st_free       (wk_st_free),
      .wk_free_tid      (wk_free_tid),
      .wb_valid         (wb_valid),
      .wb_tid           (wb_tid),
      .wb_rob           (wb_rob),
      .wb_exc           (wb_exc),
      .wb_cause         (wb_cause),
      .wb_fflags        (wb_fflags),
      .ld_resp_valid    (ld_resp_valid),
      .ld_resp_kind     (ld_resp_kind),
      .ld_resp_tid      (ld_resp_tid),
      .ld_resp_rob      (ld_resp_rob),
      .ld_resp_exc      (ld_resp_exc),
      .ld_resp_cause    (ld_resp_cause),
      .refill_valid     (refill_valid),
      .refill_tid       (refill_tid),
      .refill_rob       (refill_rob),
      .refill_exc       (refill_exc),
      .refill_cause     (refill_cause),
      .br_cpl_valid     (br_cpl_valid),
      .br_cpl_rob       (br_cpl_rob),
      .ent_live         (ent_live),
      .ent_pend         (ent_pend),
      .ent_undo         (ent_undo),
      .ent_done         (ent_done),
      .ent_exc          (ent_exc),
      .ent_serial       (ent_serial),
      .ent_alloc        (ent_alloc),
      .ent_store        (ent_store),
      .ent_load         (ent_load),
      .ent_cause        (ent_cause),
      .ent_seq          (ent_seq),
      .ent_adst         (ent_adst),
      .ent_pdst         (ent_pdst),
      .ent_pold         (ent_pold),
      .ent_br_tag       (ent_br_tag),
      .ent_fflags       (ent_fflags),
      .ent_credit       (ent_credit),
      .ld_occ           (rob_ds.ld_occ),
      .st_occ           (rob_ds.st_occ)
  );

  // ---------------------------------------------------------------------------
  // Segment lists and pool
  // ---------------------------------------------------------------------------
  sf_rob_segs u_segs (
      .clk          (clk),
      .rst_n        (rst_n),
      .ds_valid     (rob_ds.valid),
      .ds_tid       (rob_ds.tid),
      .kill_valid   (kill_valid),
      .kill_seq     (kill_seq),
      .kill_branch  (kill_branch),
      .kill_seg     (kill_seg),
      .kill_off     (kill_off),
      .rt_take      (rt_take),
      .walk_pend    (walk_pend),
      .walk_seg     (walk_seg),
      .wk_free_valid(wk_free_valid),
      .wk_free_seg  (wk_free_seg),
      .wk_free_tid  (wk_free_tid),
      .state        (ctl.state),
      .init         (ctl.init),
      .seg_next     (seg_next),
      .seg_prev     (seg_prev),
      .seg_owner    (seg_owner),
      .has_seg      (has_seg),
      .head_seg     (head_seg),
      .head_next    (head_next),
      .head_off     (head_off),
      .head_cols    (head_cols),
      .tail_seg     (tail_seg),
      .tail_off     (tail_off),
      .tail_seq     (tail_seq),
      .candidates   (candidates),
      .has_seg_d    (has_seg_d),
      .tail_seg_d   (tail_seg_d),
      .tail_off_d   (tail_off_d),
      .tail_seq_d   (tail_seq_d),
      .region_valid (region_valid),
      .region_seg   (region_seg),
      .region_off   (region_off),
      .old_tail_seg (old_tail_seg),
      .old_tail_off (old_tail_off),
      .seg_occ      (rob_ds.seg_occ),
      .seg_free     (rob_ds.seg_free)
  );

  // ---------------------------------------------------------------------------
  // Entry of every dispatch lane
  // ---------------------------------------------------------------------------
  // The lanes count their threads' runs again here, apart from the list
  // updates in sf_rob_segs. There the crossing flags drive the link and owner
  // writes of every segment, and that fanout would load the dispatch output.
  // A lane past its thread's room takes the candidate segment after those of
  // the crossing threads below its own.
  always_comb begin
    offs_t [NUM_THREADS-1:0]            room;
    logic  [NUM_THREADS-1:0][OFF_W-1:0] base_off;
    logic  [NUM_THREADS-1:0][SLOT_W:0]  run;
    logic  [NUM_THREADS-1:0]            crossing;
    for (int t = 0; t < NUM_THREADS; t++) begin
      room[t]     = has_seg[t] ? offs_t'(SEG_ENTRIES) - tail_off[t] : '0;
      base_off[t] = has_seg[t] ? tail_off[t][OFF_W-1:0] : '0;
      run[t]      = '0;
      for (int k = 0; k < WIDTH; k++) begin
        run[t] = run[t] + (SLOT_W + 1)'(rob_ds.valid[k] && rob_ds.tid[k] == tid_t'(t));
      end
      crossing[t] = (OFF_W + 2)'(run[t]) > (OFF_W + 2)'(room[t]);
    end
    for (int i = 0; i < WIDTH; i++) begin
      tid_t            t;
      logic [SLOT_W:0] rank;
      int unsigned     below;
      t     = rob_ds.tid[i];
      rank  = '0;
      below = 0;
      for (int k = 0; k < i; k++) begin
        rank = rank + (SLOT_W + 1)'(rob_ds.valid[k] && rob_ds.tid[k] == t);
      end
      for (int u = 0; u < NUM_THREADS; u++) begin
        if (tid_t'(u) < t && crossing[u]) below = below + 1;
      end
      if (!rob_ds.valid[i]) begin
        ds_rob[i] = '0;
      end else begin
        ds_rob[i] = {((OFF_W + 2)'(rank) < (OFF_W + 2)'(room[t])) ? tail_seg[t] : candidates[below],
                     OFF_W'(base_off[t] + OFF_W'(rank))};
      end
    end
  end

  assign rob_ds.rob_id = ds_rob;

  // ---------------------------------------------------------------------------
  // Retire
  // ---------------------------------------------------------------------------
  // The banks write a dispatch group a cycle late, so retire sees the tail of
  // the cycle before. A kill or an init moves the tail back at once.
  seq_t [NUM_THREADS-1:0] written_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_seq_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        written_seq_q[t] <= (kill_valid[t] || ctl.init[t]) ? tail_seq_d[t] : tail_seq[t];
      end
    end
  end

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
      .head_off      (head_off),
      .head_cols     (head_cols),
      .tail_seq      (written_seq_q),
      .kill_valid    (kill_valid),
      .kill_seq      (kill_seq),
      .block         (block),
      .lane_reserve  (lane_reserve),
      .init          (ctl.init),
      .rt_take       (rt_take),
      .rt_clr_valid  (rt_clr_valid),
      .rt_clr_rob    (rt_clr_rob),
      .next_seq      (next_seq),
      .head_valid    (head_valid),
      .head_exc      (head_exc),
      .head_cause    (head_cause),
      .head_br_tag   (head_br_tag),
      .rt2_count     (rt2_count),
      .rt2_busy      (rt2_busy),
      .cw_valid      (cw_valid),
      .cw_tid        (cw_tid),
      .cw_areg       (cw_areg),
      .cw_preg       (cw_preg),
      .rel_valid     (rt_rel_valid),
      .rel_tag       (rt_rel_tag),
      .occ_valid     (rt_occ_valid),
      .occ_tid       (rt_occ_tid),
      .occ_fp        (rt_occ_fp),
      .ld_free       (rt_ld_free),
      .st_free       (rt_st_free),
      .rt_valid      (rt_valid),
      .rt            (rt),
      .retired       (stat.retired)
  );

  // ---------------------------------------------------------------------------
  // Tags of ops ahead of dispatch, for trap reports
  // ---------------------------------------------------------------------------
  sf_rob_tags u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .acc_valid  (acc_valid),
      .acc_br_tag (acc_br_tag),
      .kill_valid (kill_valid),
      .kill_seq   (kill_seq),
      .init       (ctl.init),
      .next_seq   (next_seq),
      .next_valid (pend_valid),
      .next_br_tag(pend_br_tag)
  );

  // ---------------------------------------------------------------------------
  // Committed alias tables
  // ---------------------------------------------------------------------------
  sf_rob_cmt u_cmt (
      .clk      (clk),
      .rst_n    (rst_n),
      .cw_valid (cw_valid),
      .cw_tid   (cw_tid),
      .cw_areg  (cw_areg),
      .cw_preg  (cw_preg),
      .clr_valid(cm_clr_valid),
      .clr_tid  (cm_clr_tid),
      .clr_idx  (cm_clr_idx),
      .init     (ctl.init),
      .cm_map   (cm_map)
  );

  // ---------------------------------------------------------------------------
  // Recovery and kill bus
  // ---------------------------------------------------------------------------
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
      .irq_ack          (irq_ack),
      .flush_req        (thr.flush_req),
      .flush_report     (thr.flush_report),
      .flush_ack        (thr.flush_ack),
      .state            (ctl.state),
      .ent_live         (ent_live),
      .ent_seq          (ent_seq),
      .seg_owner        (seg_owner),
      .next_seq         (next_seq),
      .head_valid       (head_valid),
      .head_exc         (head_exc),
      .head_cause       (head_cause),
      .head_br_tag      (head_br_tag),
      .pend_valid       (pend_valid),
      .pend_br_tag      (pend_br_tag),
      .cm_map           (cm_map),
      .walk_hold        (walk_hold),
      .kill_valid       (kill_valid),
      .kill_seq         (kill_seq),
      .kill_branch      (kill_branch),
      .kill_seg         (kill_seg),
      .kill_off         (kill_off),
      .event_valid      (event_valid),
      .block            (block),
      .restore_pend     (restore_pend),
      .restored         (restored),
      .br_cpl_valid     (br_cpl_valid),
      .br_cpl_rob       (br_cpl_rob),
      .trap_valid       (trap_valid),
      .trap_kind        (trap_kind),
      .trap_cause       (trap_cause),
      .trap_seq         (trap_seq),
      .trap_brtag       (trap_brtag),
      .req_valid        (recov.req_valid),
      .req_tid          (recov.req_tid),
      .req_commit       (recov.req_commit),
      .req_ckpt         (recov.req_ckpt),
      .req_map          (recov.cm_map),
      .res_valid        (recov.res_valid),
      .res_tid          (recov.res_tid),
      .res_seq          (recov.res_seq),
      .res_mispredict   (recov.res_mispredict),
      .res_ckpt_valid   (recov.res_ckpt_valid),
      .res_ckpt         (recov.res_ckpt),
      .hold             (recov.hold)
  );

  assign kill.valid = kill_valid;
  assign kill.seq   = kill_seq;

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------
  sf_rob_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .ent_pend    (ent_pend),
      .ent_undo    (ent_undo),
      .ent_alloc   (ent_alloc),
      .ent_credit  (ent_credit),
      .ent_load    (ent_load),
      .ent_store   (ent_store),
      .ent_adst    (ent_adst),
      .ent_pdst    (ent_pdst),
      .ent_pold    (ent_pold),
      .seg_next    (seg_next),
      .seg_prev    (seg_prev),
      .tail_seg    (tail_seg),
      .tail_seg_d  (tail_seg_d),
      .kill_valid  (kill_valid),
      .restore_pend(restore_pend),
      .restored    (restored),
      .region_valid(region_valid),
      .region_seg  (region_seg),
      .region_off  (region_off),
      .old_tail_seg(old_tail_seg),
      .old_tail_off(old_tail_off),
      .release_req (thr.release_req),
      .idle        (idle_q),
      .cm_map      (cm_map),
      .release_done(thr.release_done),
      .lane_base   (rt2_count),
      .rel_valid   (wk_rel_valid),
      .rel_tag     (wk_rel_tag),
      .occ_valid   (wk_occ_valid),
      .occ_tid     (wk_occ_tid),
      .occ_fp      (wk_occ_fp),
      .undo_valid  (wk_undo_valid),
      .undo_tid    (wk_undo_tid),
      .undo_areg   (wk_undo_areg),
      .undo_preg   (wk_undo_preg),
      .clr_valid   (wk_clr_valid),
      .clr_rob     (wk_clr_rob),
      .ld_free     (wk_ld_free),
      .st_free     (wk_st_free),
      .free_valid  (wk_free_valid),
      .free_seg    (wk_free_seg),
      .free_tid    (wk_free_tid),
      .cm_clr_valid(cm_clr_valid),
      .cm_clr_tid  (cm_clr_tid),
      .cm_clr_idx  (cm_clr_idx),
      .walk_pend   (walk_pend),
      .walk_seg    (walk_seg),
      .walk_off    (walk_off),
      .lane_reserve(lane_reserve),
      .walk_hold   (walk_hold),
      .walk_busy   (walk_busy)
  );

  // ---------------------------------------------------------------------------
  // Release lanes and undo writes leave from registers
  // ---------------------------------------------------------------------------
  logic  [WIDTH-1:0] rel_valid_q;
  ptag_t [WIDTH-1:0] rel_tag_q;
  logic  [WIDTH-1:0] occ_valid_q;
  tid_t  [WIDTH-1:0] occ_tid_q;
  logic  [WIDTH-1:0] occ_fp_q;
  logic  [WIDTH-1:0] undo_valid_q;
  tid_t              undo_tid_q;
  areg_t [WIDTH-1:0] undo_areg_q;
  preg_t [WIDTH-1:0] undo_preg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_q  <= '0;
      occ_valid_q  <= '0;
      undo_valid_q <= '0;
    end else begin
      rel_valid_q  <= rt_rel_valid | wk_rel_valid;
      occ_valid_q  <= rt_occ_valid | wk_occ_valid;
      undo_valid_q <= wk_undo_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      rel_tag_q[i] <= wk_rel_valid[i] ? wk_rel_tag[i] : rt_rel_tag[i];
      occ_tid_q[i] <= wk_occ_valid[i] ? wk_occ_tid[i] : rt_occ_tid[i];
      occ_fp_q[i]  <= wk_occ_valid[i] ? wk_occ_fp[i] : rt_occ_fp[i];
    end
    undo_tid_q  <= wk_undo_tid;
    undo_areg_q <= wk_undo_areg;
    undo_preg_q <= wk_undo_preg;
  end

  assign release_bus.rel_valid = rel_valid_q;
  assign release_bus.rel_tag   = rel_tag_q;
  assign release_bus.occ_valid = occ_valid_q;
  assign release_bus.occ_tid   = occ_tid_q;
  assign release_bus.occ_fp    = occ_fp_q;
  assign recov.undo_valid      = undo_valid_q;
  assign recov.undo_tid        = undo_tid_q;
  assign recov.undo_areg       = undo_areg_q;
  assign recov.undo_preg       = undo_preg_q;

  // ---------------------------------------------------------------------------
  // Room in the tail segment, idle threads
  // ---------------------------------------------------------------------------
  offs_t [NUM_THREADS-1:0] tail_room_q;
  offs_t [NUM_THREADS-1:0] tail_room_d;
  logic  [NUM_THREADS-1:0] idle_d;

  // Entries that the walker has not passed are not offered. The walker's
  // place is taken from its registers, which trail it by at most the walk of
  // this cycle, so that the thread choice and the column reads stay off the
  // room. A kill restarts the walk only at the end of its cycle, so the room
  // of a killed thread is zero until the restarted walk is registered.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!has_seg_d[t] || kill_valid[t]) begin
        tail_room_d[t] = '0;
      end else if (walk_pend[t] && walk_seg[t] == tail_seg_d[t]) begin
        tail_room_d[t] = walk_off[t] - tail_off_d[t];
      end else begin
        tail_room_d[t] = offs_t'(SEG_ENTRIES) - tail_off_d[t];
      end
      // A thread whose next tail meets its next op to retire has nothing to
      // retire in this cycle either, so the RT1 fill is left off the flag.
      idle_d[t] = (ctl.init[t] ? (tail_seq[t] == next_seq[t]) : (tail_seq_d[t] == next_seq[t])) &&
                  !walk_busy[t] && !rt2_busy[t] && !event_valid[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_room_q <= '0;
      idle_q      <= '1;
    end else begin
      tail_room_q <= tail_room_d;
      idle_q      <= idle_d;
    end
  end

  assign rob_ds.tail_room = tail_room_q;
  assign thr.idle         = idle_q;

endmodule
