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

    // load and store credits given back by retire and the walker
    input logic [NUM_THREADS-1:0][WIDTH-1:0] rt_ld_free,
    input logic [NUM_THREADS-1:0][WIDTH-1:0] rt_st_free,
    input logic [      WIDTH-1:0]            wk_ld_free,
    input logic [      WIDTH-1:0]            wk_st_free,
    input tid_t                              wk_free_tid,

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

    // entry state
    output logic    [ENTRIES-1:0] ent_live,
    output logic    [ENTRIES-1:0] ent_pend,
    output logic    [ENTRIES-1:0] ent_undo,
    output logic    [ENTRIES-1:0] ent_done,
    output logic    [ENTRIES-1:0] ent_exc,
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
    output logic    [ENTRIES-1:0] ent_credit,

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
  // Dispatch group held for the bank writes
  // ---------------------------------------------------------------------------
  // The banks write the group a cycle after dispatch. Each group of
  // GROUP_BANKS banks has its own copy, loaded only by the lanes that write
  // into it, so that no dispatch pin or held flop drives every entry. The
  // different load enables also keep synthesis from merging the copies.
  localparam int GROUP_BANKS = 4;
  localparam int GROUPS      = (ROB_SEGS + GROUP_BANKS - 1) / GROUP_BANKS;

  typedef struct packed {
    rob_id_t   rob;
    seq_t      seq;
    op_class_e cls;
    areg_t     adst;
    ptag_t     pdst;
    preg_t     pold;
    logic      alloc;
    logic      done;
    logic      two_halves;
    brtag_t    br_tag;
    logic      serial;
    tid_t      tid;
    logic      killed;
    logic      undo;
  } held_t;

  logic  [ GROUPS-1:0][WIDTH-1:0] group_valid_q;
  held_t [ GROUPS-1:0][WIDTH-1:0] group_word_q;
  logic  [GROUPS-1:0][WIDTH-1:0]  group_load;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < WIDTH; i++) begin
        group_load[g][i] = ds_valid[i] && (int'(ds_rob[i][ROB_ID_W-1:OFF_W]) / GROUP_BANKS == g);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= '0;
    end else begin
      group_valid_q <= group_load;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (group_load[g][i]) begin
          group_word_q[g][i] <= '{
              rob: ds_rob[i],
              seq: ds_seq[i],
              cls: ds_cls[i],
              adst: ds_adst[i],
              pdst: ds_pdst[i],
              pold: ds_pold[i],
              alloc: ds_alloc[i],
              done: ds_done[i],
              two_halves: ds_two_halves[i],
              br_tag: ds_br_tag[i],
              serial: ds_serial[i],
              tid: ds_tid[i],
              killed: ds_killed[i],
              undo: ds_undo[i]
          };
        end
      end
    end
  end

  rob_id_t   [GROUPS-1:0][WIDTH-1:0] group_rob;
  seq_t      [GROUPS-1:0][WIDTH-1:0] group_seq;
  op_class_e [GROUPS-1:0][WIDTH-1:0] group_cls;
  areg_t     [GROUPS-1:0][WIDTH-1:0] group_adst;
  ptag_t     [GROUPS-1:0][WIDTH-1:0] group_pdst;
  preg_t     [GROUPS-1:0][WIDTH-1:0] group_pold;
  logic      [GROUPS-1:0][WIDTH-1:0] group_alloc;
  logic      [GROUPS-1:0][WIDTH-1:0] group_done;
  logic      [GROUPS-1:0][WIDTH-1:0] group_two_halves;
  brtag_t    [GROUPS-1:0][WIDTH-1:0] group_br_tag;
  logic      [GROUPS-1:0][WIDTH-1:0] group_serial;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < WIDTH; i++) begin
        group_rob[g][i]        = group_word_q[g][i].rob;
        group_seq[g][i]        = group_word_q[g][i].seq;
        group_cls[g][i]        = group_word_q[g][i].cls;
        group_adst[g][i]       = group_word_q[g][i].adst;
        group_pdst[g][i]       = group_word_q[g][i].pdst;
        group_pold[g][i]       = group_word_q[g][i].pold;
        group_alloc[g][i]      = group_word_q[g][i].alloc;
        group_done[g][i]       = group_word_q[g][i].done;
        group_two_halves[g][i] = group_word_q[g][i].two_halves;
        group_br_tag[g][i]     = group_word_q[g][i].br_tag;
        group_serial[g][i]     = group_word_q[g][i].serial;
      end
    end
  end

  // A kill in the write cycle also reaches the held ops. They are written
  // killed and keep their credit, which the walker gives back as for any
  // entry killed live. An op killed already in its DS cycle keeps the undo
  // decided there, because a restore in that cycle has already put back its
  // alias-table write and no later walk covers it again. The late kill is
  // compared in every group copy, so no flop drives the lanes of every bank.
  logic [GROUPS-1:0][WIDTH-1:0] group_credit;
  logic [GROUPS-1:0][WIDTH-1:0] group_killed;
  logic [GROUPS-1:0][WIDTH-1:0] group_undo;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < WIDTH; i++) begin
        tid_t t;
        logic late;
        t    = group_word_q[g][i].tid;
        late = !group_word_q[g][i].killed && kill_valid[t] &&
            seq_at_or_after(group_word_q[g][i].seq, kill_seq[t]);
        group_credit[g][i] = !group_word_q[g][i].killed;
        group_killed[g][i] = group_word_q[g][i].killed || late;
        group_undo[g][i]   = (group_word_q[g][i].undo || late) && !restored[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walker clears held for the banks
  // ---------------------------------------------------------------------------
  // The banks apply a walker clear a cycle after its step, from a copy per
  // group of banks that only the lanes into that group load. That keeps the
  // walker's thread choice and prefix off the entry number's fanout into
  // every bank.
  logic    [GROUPS-1:0][WIDTH-1:0] walk_load;
  logic    [GROUPS-1:0][WIDTH-1:0] walk_valid_q;
  rob_id_t [GROUPS-1:0][WIDTH-1:0] walk_rob_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < WIDTH; i++) begin
        walk_load[g][i] = wk_clr_valid[i] &&
            (int'(wk_clr_rob[i][ROB_ID_W-1:OFF_W]) / GROUP_BANKS == g);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_q <= '0;
    end else begin
      walk_valid_q <= walk_load;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (walk_load[g][i]) walk_rob_q[g][i] <= wk_clr_rob[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Segment banks
  // ---------------------------------------------------------------------------
  // Each segment is its own instance of one module, so that synthesis maps
  // the entry logic in small pieces.
  logic    [ ENTRIES-1:0]            live;
  logic    [ ENTRIES-1:0]            pend;
  logic    [ ENTRIES-1:0]            undo;
  logic    [ ENTRIES-1:0]            done;
  logic    [ ENTRIES-1:0]            exc;
  logic    [ ENTRIES-1:0]            serial;
  logic    [ ENTRIES-1:0]            alloc;
  logic    [ ENTRIES-1:0]            store;
  logic    [ ENTRIES-1:0]            load;
  logic    [ ENTRIES-1:0]            credit;
  cause_t  [ ENTRIES-1:0]            cause;
  seq_t    [ ENTRIES-1:0]            seq;
  areg_t   [ ENTRIES-1:0]            adst;
  ptag_t   [ ENTRIES-1:0]            pdst;
  preg_t   [ ENTRIES-1:0]            pold;
  brtag_t  [ ENTRIES-1:0]            br_tag;
  fflags_t [ ENTRIES-1:0]            fflags;

  for (genvar s = 0; s < ROB_SEGS; s++) begin : g_bank
    sf_rob_bank u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .seg              (seg_t'(s)),
        .owner            (seg_owner[s]),
        .ds_valid         (group_valid_q[s/GROUP_BANKS]),
        .ds_rob           (group_rob[s/GROUP_BANKS]),
        .ds_seq           (group_seq[s/GROUP_BANKS]),
        .ds_cls           (group_cls[s/GROUP_BANKS]),
        .ds_adst          (group_adst[s/GROUP_BANKS]),
        .ds_pdst          (group_pdst[s/GROUP_BANKS]),
        .ds_pold          (group_pold[s/GROUP_BANKS]),
        .ds_alloc         (group_alloc[s/GROUP_BANKS]),
        .ds_done          (group_done[s/GROUP_BANKS]),
        .ds_two_halves    (group_two_halves[s/GROUP_BANKS]),
        .ds_br_tag        (group_br_tag[s/GROUP_BANKS]),
        .ds_serial        (group_serial[s/GROUP_BANKS]),
        .ds_credit        (group_credit[s/GROUP_BANKS]),
        .ds_killed        (group_killed[s/GROUP_BANKS]),
        .ds_undo          (group_undo[s/GROUP_BANKS]),
        .kill_valid       (kill_valid),
        .kill_seq         (kill_seq),
        .restored         (restored),
        .rt_clr_valid     (rt_clr_valid),
        .rt_clr_rob       (rt_clr_rob),
        .wk_clr_valid     (walk_valid_q[s/GROUP_BANKS]),
        .wk_clr_rob       (walk_rob_q[s/GROUP_BANKS]),
        .wb_valid         (wb_valid_q),
        .wb_tid           (wb_tid_q),
        .wb_rob           (wb_rob_q),
        .wb_exc           (wb_exc_q),
        .wb_cause         (wb_cause_q),
        .wb_fflags        (wb_fflags_q),
        .hit_valid        (hit_valid_q),
        .hit_tid          (hit_tid_q),
        .hit_rob          (hit_rob_q),
        .hit_exc          (hit_exc_q),
        .hit_cause        (hit_cause_q),
        .refill_valid     (refill_valid_q),
        .refill_tid       (refill_tid_q),
        .refill_rob       (refill_rob_q),
        .refill_exc       (refill_exc_q),
        .refill_cause     (refill_cause_q),
        .br_cpl_valid     (br_cpl_valid),
        .br_cpl_rob       (br_cpl_rob),
        .ent_live         (live[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_pend         (pend[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_undo         (undo[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_done         (done[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_exc          (exc[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_serial       (serial[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_alloc        (alloc[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_store        (store[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_load         (load[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_cause        (cause[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_seq          (seq[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_adst         (adst[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_pdst         (pdst[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_pold         (pold[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_br_tag       (br_tag[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_fflags       (fflags[s*SEG_ENTRIES+:SEG_ENTRIES]),
        .ent_credit       (credit[s*SEG_ENTRIES+:SEG_ENTRIES])
    );
  end

  // ---------------------------------------------------------------------------
  // Load and store counts
  // ---------------------------------------------------------------------------
  cnt_t [NUM_THREADS-1:0] ld_occ_q;
  cnt_t [NUM_THREADS-1:0] st_occ_q;
  cnt_t [NUM_THREADS-1:0] ld_occ_d;
  cnt_t [NUM_THREADS-1:0] st_occ_d;

  // The per-slot free flags of retire and the walker are registered as they
  // leave their units and summed only in the next cycle, so each count stays
  // high for that cycle. That errs on the safe side and keeps the RT1 fill,
  // the walker and the sum of the frees in separate cycles.
  typedef logic [SLOT_W+1:0] step_t;

  logic [NUM_THREADS-1:0][WIDTH-1:0] rt_ld_free_q;
  logic [NUM_THREADS-1:0][WIDTH-1:0] rt_st_free_q;
  logic [NUM_THREADS-1:0][WIDTH-1:0] wk_ld_free_q;
  logic [NUM_THREADS-1:0][WIDTH-1:0] wk_st_free_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rt_ld_free_q <= '0;
      rt_st_free_q <= '0;
      wk_ld_free_q <= '0;
      wk_st_free_q <= '0;
    end else begin
      rt_ld_free_q <= rt_ld_free;
      rt_st_free_q <= rt_st_free;
      for (int t = 0; t < NUM_THREADS; t++) begin
        wk_ld_free_q[t] <= (wk_free_tid == tid_t'(t)) ? wk_ld_free : '0;
        wk_st_free_q[t] <= (wk_free_tid == tid_t'(t)) ? wk_st_free : '0;
      end
    end
  end

  // Each count moves by the number of its increments less its decrements,
  // so that no lane waits for the lane before it.

  always_comb begin
    logic is_load;
    logic is_store;
    for (int t = 0; t < NUM_THREADS; t++) begin
      step_t ld_up;
      step_t st_up;
      step_t ld_down;
      step_t st_down;
      ld_up   = '0;
      st_up   = '0;
      ld_down = step_t'($countones({rt_ld_free_q[t], wk_ld_free_q[t]}));
      st_down = step_t'($countones({rt_st_free_q[t], wk_st_free_q[t]}));
      // An atomic takes a load credit only, and keeps its store bit for the
      // retire report.
      for (int i = 0; i < WIDTH; i++) begin
        is_load  = ds_cls[i] inside {OC_LOAD, OC_AMO};
        is_store = ds_cls[i] inside {OC_STORE, OC_STA, OC_STD};
        if (ds_valid[i] && !ds_killed[i] && ds_tid[i] == tid_t'(t)) begin
          ld_up = ld_up + step_t'(is_load);
          st_up = st_up + step_t'(is_store);
        end
      end
      ld_occ_d[t] = ld_occ_q[t] + cnt_t'(ld_up) - cnt_t'(ld_down);
      st_occ_d[t] = st_occ_q[t] + cnt_t'(st_up) - cnt_t'(st_down);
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
  assign ent_live       = live;
  assign ent_pend       = pend;
  assign ent_undo       = undo;
  assign ent_done       = done;
  assign ent_exc        = exc;
  assign ent_serial     = serial;
  assign ent_alloc      = alloc;
  assign ent_store      = store;
  assign ent_load       = load;
  assign ent_credit     = credit;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ent_cause[e]  = cause[e];
      ent_seq[e]    = seq[e];
      ent_adst[e]   = adst[e];
      ent_pdst[e]   = pdst[e];
      ent_pold[e]   = pold[e];
      ent_br_tag[e] = br_tag[e];
      ent_fflags[e] = fflags[e];
    end
  end

endmodule
