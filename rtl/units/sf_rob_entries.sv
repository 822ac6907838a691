// =============================================================================
// sf_rob_entries.sv : reorder buffer entry storage and completion
// =============================================================================

module sf_rob_entries
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // dispatch writes
    input logic      [WIDTH-1:0] ds_valid,
    input tid_t      [WIDTH-1:0] ds_tid,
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
    input logic      [WIDTH-1:0] ds_killed,
    input logic      [WIDTH-1:0] ds_undo,

    // kill marking, retire and walker clears
    input logic    [NUM_THREADS-1:0] kill_valid,
    input seq_t    [NUM_THREADS-1:0] kill_seq,
    input logic    [NUM_THREADS-1:0] restored,
    input tid_t                      seg_owner   [ROB_SEGS],
    input logic    [      WIDTH-1:0] rt_clr_valid,
    input rob_id_t [      WIDTH-1:0] rt_clr_rob,
    input logic    [      WIDTH-1:0] wk_clr_valid,
    input rob_id_t [      WIDTH-1:0] wk_clr_rob,

    // completions
    input logic     [   NUM_PORTS-1:0] wb_valid,
    input tid_t     [   NUM_PORTS-1:0] wb_tid,
    input rob_id_t  [   NUM_PORTS-1:0] wb_rob,
    input logic     [   NUM_PORTS-1:0] wb_exc,
    input cause_t   [   NUM_PORTS-1:0] wb_cause,
    input fflags_t  [   NUM_PORTS-1:0] wb_fflags,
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
    input logic     [NUM_BR_PORTS-1:0] br_cpl_valid,
    input rob_id_t  [NUM_BR_PORTS-1:0] br_cpl_rob,
    input logic     [NUM_BR_PORTS-1:0] br_cpl_mispredict,

    // entry state
    output logic    [ENTRIES-1:0] ent_live,
    output logic    [ENTRIES-1:0] ent_pend,
    output logic    [ENTRIES-1:0] ent_undo,
    output logic    [ENTRIES-1:0] ent_done,
    output logic    [ENTRIES-1:0] ent_exc,
    output logic    [ENTRIES-1:0] ent_mispredict,
    output logic    [ENTRIES-1:0] ent_serial,
    output logic    [ENTRIES-1:0] ent_alloc,
    output logic    [ENTRIES-1:0] ent_store,
    output logic    [ENTRIES-1:0] ent_load,
    output cause_t                ent_cause     [ENTRIES],
    output seq_t                  ent_seq       [ENTRIES],
    output areg_t                 ent_adst      [ENTRIES],
    output ptag_t                 ent_pdst      [ENTRIES],
    output preg_t                 ent_pold      [ENTRIES],
    output brtag_t                ent_br_tag    [ENTRIES],
    output fflags_t               ent_fflags    [ENTRIES],

    // loads and stores written live and neither retired nor walked
    output cnt_t [NUM_THREADS-1:0] ld_occ,
    output cnt_t [NUM_THREADS-1:0] st_occ
);

  // ---------------------------------------------------------------------------
  // Pin registers
  // ---------------------------------------------------------------------------
  logic    [   NUM_PORTS-1:0] wb_valid_q;
  tid_t    [   NUM_PORTS-1:0] wb_tid_q;
  rob_id_t [   NUM_PORTS-1:0] wb_rob_q;
  logic    [   NUM_PORTS-1:0] wb_exc_q;
  cause_t  [   NUM_PORTS-1:0] wb_cause_q;
  fflags_t [   NUM_PORTS-1:0] wb_fflags_q;
  logic    [NUM_LD_PORTS-1:0] hit_valid_q;
  tid_t    [NUM_LD_PORTS-1:0] hit_tid_q;
  rob_id_t [NUM_LD_PORTS-1:0] hit_rob_q;
  logic    [NUM_LD_PORTS-1:0] hit_exc_q;
  cause_t  [NUM_LD_PORTS-1:0] hit_cause_q;
  logic    [NUM_LD_PORTS-1:0] refill_valid_q;
  tid_t    [NUM_LD_PORTS-1:0] refill_tid_q;
  rob_id_t [NUM_LD_PORTS-1:0] refill_rob_q;
  logic    [NUM_LD_PORTS-1:0] refill_exc_q;
  cause_t  [NUM_LD_PORTS-1:0] refill_cause_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q     <= '0;
      hit_valid_q    <= '0;
      refill_valid_q <= '0;
    end else begin
      wb_valid_q <= wb_valid;
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        hit_valid_q[p] <= ld_resp_valid[p] && (ld_resp_kind[p] == LR_HIT);
      end
      refill_valid_q <= refill_valid;
    end
  end

  always_ff @(posedge clk) begin
    wb_tid_q       <= wb_tid;
    wb_rob_q       <= wb_rob;
    wb_exc_q       <= wb_exc;
    wb_cause_q     <= wb_cause;
    wb_fflags_q    <= wb_fflags;
    hit_tid_q      <= ld_resp_tid;
    hit_rob_q      <= ld_resp_rob;
    hit_exc_q      <= ld_resp_exc;
    hit_cause_q    <= ld_resp_cause;
    refill_tid_q   <= refill_tid;
    refill_rob_q   <= refill_rob;
    refill_exc_q   <= refill_exc;
    refill_cause_q <= refill_cause;
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  typedef logic [ENTRIES-1:0] vec_t;

  function automatic vec_t pick(logic valid, rob_id_t id);
    return vec_t'(valid) << id;
  endfunction

  vec_t                      live_q;
  vec_t                      pend_q;
  vec_t                      undo_q;
  vec_t                      done_q;
  vec_t                      half_q;
  vec_t                      need2_q;
  vec_t                      exc_q;
  vec_t                      mispredict_q;
  vec_t                      branch_q;
  vec_t                      serial_q;
  vec_t                      alloc_q;
  vec_t                      store_q;
  vec_t                      load_q;
  vec_t                      credit_q;
  cause_t                    cause_q      [ENTRIES];
  seq_t                      seq_q        [ENTRIES];
  areg_t                     adst_q       [ENTRIES];
  ptag_t                     pdst_q       [ENTRIES];
  preg_t                     pold_q       [ENTRIES];
  brtag_t                    br_tag_q     [ENTRIES];
  fflags_t                   fflags_q     [ENTRIES];

  // ---------------------------------------------------------------------------
  // Entries of each thread
  // ---------------------------------------------------------------------------
  vec_t    [NUM_THREADS-1:0] own;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int s = 0; s < ROB_SEGS; s++) begin
        own[t][s*SEG_ENTRIES+:SEG_ENTRIES] = {SEG_ENTRIES{seg_owner[s] == tid_t'(t)}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completions, counted for two-half ops
  // ---------------------------------------------------------------------------
  vec_t wb_one;
  vec_t wb_two;
  vec_t arrived;
  vec_t fault;
  vec_t resolved;
  vec_t resolved_mispredict;
  vec_t complete;

  always_comb begin
    vec_t hit;
    wb_one   = '0;
    wb_two   = '0;
    arrived  = '0;
    fault    = '0;
    resolved = '0;
    resolved_mispredict = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      hit    = pick(wb_valid_q[p], wb_rob_q[p]) & own[wb_tid_q[p]];
      wb_two = wb_two | (wb_one & hit);
      wb_one = wb_one | hit;
      if (wb_exc_q[p]) fault = fault | hit;
    end
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      hit     = pick(hit_valid_q[p], hit_rob_q[p]) & own[hit_tid_q[p]];
      arrived = arrived | hit;
      if (hit_exc_q[p]) fault = fault | hit;
      hit     = pick(refill_valid_q[p], refill_rob_q[p]) & own[refill_tid_q[p]];
      arrived = arrived | hit;
      if (refill_exc_q[p]) fault = fault | hit;
    end
    for (int p = 0; p < NUM_BR_PORTS; p++) begin
      hit      = pick(br_cpl_valid[p], br_cpl_rob[p]);
      resolved = resolved | hit;
      if (br_cpl_mispredict[p]) resolved_mispredict = resolved_mispredict | hit;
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
  vec_t undo_drop;

  always_comb begin
    undo_drop = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (restored[t]) undo_drop = undo_drop | own[t];
    end
    for (int e = 0; e < ENTRIES; e++) begin
      tid_t owner;
      owner     = seg_owner[e>>OFF_W];
      killed[e] = live_q[e] && kill_valid[owner] && seq_at_or_after(seq_q[e], kill_seq[owner]);
    end
  end

  // ---------------------------------------------------------------------------
  // Retire, walker and dispatch
  // ---------------------------------------------------------------------------
  vec_t retired;
  vec_t walked;
  vec_t written;
  vec_t written_live;
  vec_t written_pend;
  vec_t written_undo;
  vec_t written_done;

  always_comb begin
    retired      = '0;
    walked       = '0;
    written      = '0;
    written_live = '0;
    written_pend = '0;
    written_undo = '0;
    written_done = '0;
    for (int i = 0; i < WIDTH; i++) begin
      retired      = retired | pick(rt_clr_valid[i], rt_clr_rob[i]);
      walked       = walked | pick(wk_clr_valid[i], wk_clr_rob[i]);
      written      = written | pick(ds_valid[i], ds_rob[i]);
      written_live = written_live | pick(ds_valid[i] && !ds_killed[i], ds_rob[i]);
      written_pend = written_pend | pick(ds_valid[i] && ds_killed[i], ds_rob[i]);
      written_undo = written_undo | pick(ds_valid[i] && ds_undo[i], ds_rob[i]);
      written_done = written_done | pick(ds_valid[i] && ds_done[i], ds_rob[i]);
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
      mispredict_q <= '0;
      credit_q     <= '0;
    end else begin
      live_q <= (live_q & ~killed & ~retired & ~written) | written_live;
      credit_q <= (credit_q & ~retired & ~walked & ~written) | written_live;
      pend_q <= ((pend_q | killed) & ~walked & ~written) | written_pend;
      undo_q <= (((undo_q | killed) & ~walked & ~written) & ~undo_drop) | written_undo;
      done_q <= ((done_q | (live_q & complete)) & ~written) | written_done;
      half_q <= (half_q | (live_q & need2_q & wb_one)) & ~written;
      exc_q <= (exc_q | (live_q & fault)) & ~written;
      mispredict_q <= ((mispredict_q & ~(live_q & resolved)) |
                       (live_q & resolved & resolved_mispredict)) & ~written;
    end
  end

  // ---------------------------------------------------------------------------
  // Contents
  // ---------------------------------------------------------------------------
  cause_t  cause_d [ENTRIES];
  fflags_t fflags_d[ENTRIES];

  always_comb begin
    rob_id_t e;
    cause_d  = cause_q;
    fflags_d = fflags_q;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      e = wb_rob_q[p];
      if (wb_valid_q[p] && live_q[e] && own[wb_tid_q[p]][e]) begin
        fflags_d[e] = fflags_d[e] | wb_fflags_q[p];
        if (wb_exc_q[p] && !exc_q[e]) cause_d[e] = wb_cause_q[p];
      end
    end
    for (int p = NUM_LD_PORTS - 1; p >= 0; p--) begin
      e = hit_rob_q[p];
      if (hit_valid_q[p] && hit_exc_q[p] && live_q[e] && !exc_q[e] && own[hit_tid_q[p]][e]) begin
        cause_d[e] = hit_cause_q[p];
      end
      e = refill_rob_q[p];
      if (refill_valid_q[p] && refill_exc_q[p] && live_q[e] && !exc_q[e] &&
          own[refill_tid_q[p]][e]) begin
        cause_d[e] = refill_cause_q[p];
      end
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_valid[i]) begin
        cause_d[ds_rob[i]]  = '0;
        fflags_d[ds_rob[i]] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    cause_q  <= cause_d;
    fflags_q <= fflags_d;
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_valid[i]) begin
        seq_q[ds_rob[i]]    <= ds_seq[i];
        adst_q[ds_rob[i]]   <= ds_adst[i];
        pdst_q[ds_rob[i]]   <= ds_pdst[i];
        pold_q[ds_rob[i]]   <= ds_pold[i];
        br_tag_q[ds_rob[i]] <= ds_br_tag[i];
        alloc_q[ds_rob[i]]  <= ds_alloc[i];
        need2_q[ds_rob[i]]  <= ds_two_halves[i] && !ds_done[i];
        branch_q[ds_rob[i]] <= ds_cls[i] == OC_BRANCH;
        serial_q[ds_rob[i]] <= ds_serial[i];
        store_q[ds_rob[i]]  <= ds_cls[i] inside {OC_STORE, OC_STA, OC_STD, OC_AMO};
        load_q[ds_rob[i]]   <= ds_cls[i] inside {OC_LOAD, OC_AMO};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load and store counts
  // ---------------------------------------------------------------------------
  cnt_t [NUM_THREADS-1:0] ld_occ_q;
  cnt_t [NUM_THREADS-1:0] st_occ_q;
  cnt_t [NUM_THREADS-1:0] ld_occ_d;
  cnt_t [NUM_THREADS-1:0] st_occ_d;

  always_comb begin
    rob_id_t e;
    tid_t    owner;
    logic    is_load;
    logic    is_store;
    ld_occ_d = ld_occ_q;
    st_occ_d = st_occ_q;
    // An atomic takes a load credit only, and keeps its store bit for the
    // retire report.
    for (int i = 0; i < WIDTH; i++) begin
      is_load  = ds_cls[i] inside {OC_LOAD, OC_AMO};
      is_store = ds_cls[i] inside {OC_STORE, OC_STA, OC_STD};
      if (ds_valid[i] && !ds_killed[i] && is_load) ld_occ_d[ds_tid[i]] = ld_occ_d[ds_tid[i]] + 1'b1;
      if (ds_valid[i] && !ds_killed[i] && is_store)
        st_occ_d[ds_tid[i]] = st_occ_d[ds_tid[i]] + 1'b1;
      e     = rt_clr_rob[i];
      owner = seg_owner[e[ROB_ID_W-1:OFF_W]];
      if (rt_clr_valid[i] && credit_q[e] && load_q[e]) ld_occ_d[owner] = ld_occ_d[owner] - 1'b1;
      if (rt_clr_valid[i] && credit_q[e] && store_q[e] && !load_q[e]) begin
        st_occ_d[owner] = st_occ_d[owner] - 1'b1;
      end
      e     = wk_clr_rob[i];
      owner = seg_owner[e[ROB_ID_W-1:OFF_W]];
      if (wk_clr_valid[i] && credit_q[e] && load_q[e]) ld_occ_d[owner] = ld_occ_d[owner] - 1'b1;
      if (wk_clr_valid[i] && credit_q[e] && store_q[e] && !load_q[e]) begin
        st_occ_d[owner] = st_occ_d[owner] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ld_occ_q <= '0;
      st_occ_q <= '0;
    end else begin
      ld_occ_q <= ld_occ_d;
      st_occ_q <= st_occ_d;
    end
  end

  assign ld_occ         = ld_occ_q;
  assign st_occ         = st_occ_q;
  assign ent_live       = live_q;
  assign ent_pend       = pend_q;
  assign ent_undo       = undo_q;
  assign ent_done       = done_q;
  assign ent_exc        = exc_q;
  assign ent_mispredict = mispredict_q;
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

endmodule
