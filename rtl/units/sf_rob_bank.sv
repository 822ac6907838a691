// =============================================================================
// sf_rob_bank.sv : entries of one reorder buffer segment
// =============================================================================

module sf_rob_bank
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // segment number and owner
    input seg_t seg,
    input tid_t owner,

    // dispatch writes
    input logic      [WIDTH-1:0] ds_valid,
    input rob_id_t   [WIDTH-1:0] ds_rob,
    input seq_t      [WIDTH-1:0] ds_seq,
    input op_class_e [WIDTH-1:0] ds_cls,
    input areg_t     [WIDTH-1:0] ds_adst,
    input ptag_t     [WIDTH-1:0] ds_pdst,
    input preg_t     [WIDTH-1:0] ds_pold,
    input logic      [WIDTH-1:0] ds_alloc,
    input logic      [WIDTH-1:0] ds_done,
    input logic      [WIDTH-1:0] ds_two_halves,
    input brtag_t    [WIDTH-1:0] ds_br_tag,
    input logic      [WIDTH-1:0] ds_serial,
    input logic      [WIDTH-1:0] ds_credit,
    input logic      [WIDTH-1:0] ds_killed,
    input logic      [WIDTH-1:0] ds_undo,

    // kill marking, retire and walker clears
    input logic    [NUM_THREADS-1:0] kill_valid,
    input seq_t    [NUM_THREADS-1:0] kill_seq,
    input logic    [NUM_THREADS-1:0] restored,
    input logic    [      WIDTH-1:0] rt_clr_valid,
    input rob_id_t [      WIDTH-1:0] rt_clr_rob,
    input logic    [      WIDTH-1:0] wk_clr_valid,
    input rob_id_t [      WIDTH-1:0] wk_clr_rob,

    // registered completions
    input logic    [   NUM_PORTS-1:0] wb_valid,
    input tid_t    [   NUM_PORTS-1:0] wb_tid,
    input rob_id_t [   NUM_PORTS-1:0] wb_rob,
    input logic    [   NUM_PORTS-1:0] wb_exc,
    input cause_t  [   NUM_PORTS-1:0] wb_cause,
    input fflags_t [   NUM_PORTS-1:0] wb_fflags,
    input logic    [NUM_LD_PORTS-1:0] hit_valid,
    input tid_t    [NUM_LD_PORTS-1:0] hit_tid,
    input rob_id_t [NUM_LD_PORTS-1:0] hit_rob,
    input logic    [NUM_LD_PORTS-1:0] hit_exc,
    input cause_t  [NUM_LD_PORTS-1:0] hit_cause,
    input logic    [NUM_LD_PORTS-1:0] refill_valid,
    input tid_t    [NUM_LD_PORTS-1:0] refill_tid,
    input rob_id_t [NUM_LD_PORTS-1:0] refill_rob,
    input logic    [NUM_LD_PORTS-1:0] refill_exc,
    input cause_t  [NUM_LD_PORTS-1:0] refill_cause,
    input logic    [NUM_BR_PORTS-1:0] br_cpl_valid,
    input rob_id_t [NUM_BR_PORTS-1:0] br_cpl_rob,

    // entry state
    output logic    [SEG_ENTRIES-1:0] ent_live,
    output logic    [SEG_ENTRIES-1:0] ent_pend,
    output logic    [SEG_ENTRIES-1:0] ent_undo,
    output logic    [SEG_ENTRIES-1:0] ent_done,
    output logic    [SEG_ENTRIES-1:0] ent_exc,
    output logic    [SEG_ENTRIES-1:0] ent_serial,
    output logic    [SEG_ENTRIES-1:0] ent_alloc,
    output logic    [SEG_ENTRIES-1:0] ent_store,
    output logic    [SEG_ENTRIES-1:0] ent_load,
    output cause_t  [SEG_ENTRIES-1:0] ent_cause,
    output seq_t    [SEG_ENTRIES-1:0] ent_seq,
    output areg_t   [SEG_ENTRIES-1:0] ent_adst,
    output ptag_t   [SEG_ENTRIES-1:0] ent_pdst,
    output preg_t   [SEG_ENTRIES-1:0] ent_pold,
    output brtag_t  [SEG_ENTRIES-1:0] ent_br_tag,
    output fflags_t [SEG_ENTRIES-1:0] ent_fflags,
    output logic    [SEG_ENTRIES-1:0] ent_credit
);

  typedef logic [SEG_ENTRIES-1:0] vec_t;

  function automatic vec_t pick(logic valid, rob_id_t id, seg_t here);
    return (valid && id[ROB_ID_W-1:OFF_W] == here) ? vec_t'(1) << id[OFF_W-1:0] : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  vec_t                      live_q;
  vec_t                      pend_q;
  vec_t                      undo_q;
  vec_t                      done_q;
  vec_t                      half_q;
  vec_t                      need2_q;
  vec_t                      exc_q;
  vec_t                      branch_q;
  vec_t                      serial_q;
  vec_t                      alloc_q;
  vec_t                      store_q;
  vec_t                      load_q;
  vec_t                      credit_q;
  cause_t  [SEG_ENTRIES-1:0] cause_q;
  seq_t    [SEG_ENTRIES-1:0] seq_q;
  areg_t   [SEG_ENTRIES-1:0] adst_q;
  ptag_t   [SEG_ENTRIES-1:0] pdst_q;
  preg_t   [SEG_ENTRIES-1:0] pold_q;
  brtag_t  [SEG_ENTRIES-1:0] br_tag_q;
  fflags_t [SEG_ENTRIES-1:0] fflags_q;

  // ---------------------------------------------------------------------------
  // Completions, counted for two-half ops
  // ---------------------------------------------------------------------------
  vec_t                      wb_hit              [   NUM_PORTS];
  vec_t                      hit_hit             [NUM_LD_PORTS];
  vec_t                      refill_hit          [NUM_LD_PORTS];
  vec_t                      wb_one;
  vec_t                      wb_two;
  vec_t                      arrived;
  vec_t                      fault;
  vec_t                      resolved;
  vec_t                      complete;

  always_comb begin
    vec_t hit;
    wb_one              = '0;
    wb_two              = '0;
    arrived             = '0;
    fault               = '0;
    resolved            = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      wb_hit[p] = (wb_tid[p] == owner) ? pick(wb_valid[p], wb_rob[p], seg) : '0;
      wb_two    = wb_two | (wb_one & wb_hit[p]);
      wb_one    = wb_one | wb_hit[p];
      if (wb_exc[p]) fault = fault | wb_hit[p];
    end
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      hit_hit[p]    = (hit_tid[p] == owner) ? pick(hit_valid[p], hit_rob[p], seg) : '0;
      refill_hit[p] = (refill_tid[p] == owner) ? pick(refill_valid[p], refill_rob[p], seg) : '0;
      arrived       = arrived | hit_hit[p] | refill_hit[p];
      if (hit_exc[p]) fault = fault | hit_hit[p];
      if (refill_exc[p]) fault = fault | refill_hit[p];
    end
    for (int p = 0; p < NUM_BR_PORTS; p++) begin
      hit      = pick(br_cpl_valid[p], br_cpl_rob[p], seg);
      resolved = resolved | hit;
    end
    // A branch completes only through its resolution.
    complete = (branch_q & resolved) |
               (~branch_q & need2_q & (arrived | wb_two | (half_q & wb_one))) |
               (~branch_q & ~need2_q & (arrived | wb_one));
  end

  // ---------------------------------------------------------------------------
  // Kill marking
  // ---------------------------------------------------------------------------
  // Every killed op owes its old mapping until a restore of the thread is
  // served, because an older kill without a checkpoint can still cancel it.
  vec_t killed;
  logic undo_drop;

  always_comb begin
    undo_drop = restored[owner];
    for (int j = 0; j < SEG_ENTRIES; j++) begin
      killed[j] = live_q[j] && kill_valid[owner] && seq_at_or_after(seq_q[j], kill_seq[owner]);
    end
  end

  // ---------------------------------------------------------------------------
  // Retire, walker and dispatch
  // ---------------------------------------------------------------------------
  vec_t rt_hit[WIDTH];
  vec_t wk_hit[WIDTH];
  vec_t ds_hit[WIDTH];
  vec_t retired;
  vec_t walked;
  vec_t written;
  vec_t written_live;
  vec_t written_pend;
  vec_t written_undo;
  vec_t written_done;
  vec_t written_credit;

  always_comb begin
    retired      = '0;
    walked       = '0;
    written      = '0;
    written_live = '0;
    written_pend = '0;
    written_undo = '0;
    written_done = '0;
    written_credit = '0;
    for (int i = 0; i < WIDTH; i++) begin
      rt_hit[i] = pick(rt_clr_valid[i], rt_clr_rob[i], seg);
      wk_hit[i] = pick(wk_clr_valid[i], wk_clr_rob[i], seg);
      ds_hit[i] = pick(ds_valid[i], ds_rob[i], seg);
      retired   = retired | rt_hit[i];
      walked    = walked | wk_hit[i];
      written   = written | ds_hit[i];
      if (!ds_killed[i]) written_live = written_live | ds_hit[i];
      if (ds_killed[i]) written_pend = written_pend | ds_hit[i];
      if (ds_undo[i]) written_undo = written_undo | ds_hit[i];
      if (ds_done[i]) written_done = written_done | ds_hit[i];
      if (ds_credit[i]) written_credit = written_credit | ds_hit[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q       <= '0;
      pend_q       <= '0;
      undo_q       <= '0;
      done_q       <= '0;
      half_q       <= '0;
      exc_q        <= '0;
      credit_q     <= '0;
    end else begin
      live_q <= (live_q & ~killed & ~retired & ~written) | written_live;
      credit_q <= (credit_q & ~retired & ~walked & ~written) | written_credit;
      pend_q <= ((pend_q | killed) & ~walked & ~written) | written_pend;
      undo_q <= ((undo_q | killed) & ~walked & ~written & ~{SEG_ENTRIES{undo_drop}}) | written_undo;
      done_q <= ((done_q | (live_q & complete)) & ~written) | written_done;
      half_q <= (half_q | (live_q & need2_q & wb_one)) & ~written;
      exc_q <= (exc_q | (live_q & fault)) & ~written;
    end
  end

  // ---------------------------------------------------------------------------
  // Contents
  // ---------------------------------------------------------------------------
  // A cause is taken as in one ordered pass over the ports: load ports win
  // over writeback, lower ports over higher ones, and a refill over the hit
  // of its own port.
  cause_t  [SEG_ENTRIES-1:0] cause_d;
  fflags_t [SEG_ENTRIES-1:0] fflags_d;

  always_comb begin
    cause_d  = cause_q;
    fflags_d = fflags_q;
    for (int j = 0; j < SEG_ENTRIES; j++) begin
      for (int p = NUM_PORTS - 1; p >= 0; p--) begin
        if (wb_hit[p][j] && live_q[j]) begin
          fflags_d[j] = fflags_d[j] | wb_fflags[p];
          if (wb_exc[p] && !exc_q[j]) cause_d[j] = wb_cause[p];
        end
      end
      for (int p = NUM_LD_PORTS - 1; p >= 0; p--) begin
        if (hit_hit[p][j] && hit_exc[p] && live_q[j] && !exc_q[j]) cause_d[j] = hit_cause[p];
        if (refill_hit[p][j] && refill_exc[p] && live_q[j] && !exc_q[j]) begin
          cause_d[j] = refill_cause[p];
        end
      end
      if (written[j]) begin
        cause_d[j]  = '0;
        fflags_d[j] = '0;
      end
    end
  end

  // Dispatch words, one lane per entry at most
  typedef struct packed {
    seq_t   seq;
    areg_t  adst;
    ptag_t  pdst;
    preg_t  pold;
    brtag_t br_tag;
    logic   alloc;
    logic   need2;
    logic   branch;
    logic   serial;
    logic   store;
    logic   load;
  } word_t;

  word_t [      WIDTH-1:0] lane_word;
  word_t [SEG_ENTRIES-1:0] write_word;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      lane_word[i] = '{
          seq: ds_seq[i],
          adst: ds_adst[i],
          pdst: ds_pdst[i],
          pold: ds_pold[i],
          br_tag: ds_br_tag[i],
          alloc: ds_alloc[i],
          need2: ds_two_halves[i] && !ds_done[i],
          branch: ds_cls[i] == OC_BRANCH,
          serial: ds_serial[i],
          store: ds_cls[i] inside {OC_STORE, OC_STA, OC_STD, OC_AMO},
          load: ds_cls[i] inside {OC_LOAD, OC_AMO}
      };
    end
    for (int j = 0; j < SEG_ENTRIES; j++) begin
      write_word[j] = '0;
      for (int i = 0; i < WIDTH; i++) begin
        if (ds_hit[i][j]) write_word[j] = write_word[j] | lane_word[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    cause_q  <= cause_d;
    fflags_q <= fflags_d;
    for (int j = 0; j < SEG_ENTRIES; j++) begin
      if (written[j]) begin
        seq_q[j]    <= write_word[j].seq;
        adst_q[j]   <= write_word[j].adst;
        pdst_q[j]   <= write_word[j].pdst;
        pold_q[j]   <= write_word[j].pold;
        br_tag_q[j] <= write_word[j].br_tag;
        alloc_q[j]  <= write_word[j].alloc;
        need2_q[j]  <= write_word[j].need2;
        branch_q[j] <= write_word[j].branch;
        serial_q[j] <= write_word[j].serial;
        store_q[j]  <= write_word[j].store;
        load_q[j]   <= write_word[j].load;
      end
    end
  end

  assign ent_live       = live_q;
  assign ent_pend       = pend_q;
  assign ent_undo       = undo_q;
  assign ent_done       = done_q;
  assign ent_exc        = exc_q;
  assign ent_serial     = serial_q;
  assign ent_alloc      = alloc_q;
  assign ent_store      = store_q;
  assign ent_load       = load_q;
  assign ent_cause      = cause_q;
  assign ent_seq        = seq_q;
  assign ent_adst       = adst_q;
  assign ent_pdst       = pdst_q;
  assign ent_pold       = pold_q;
  assign ent_br_tag     = br_tag_q;
  assign ent_fflags     = fflags_q;
  assign ent_credit     = credit_q;

endmodule
