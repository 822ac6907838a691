// =============================================================================
// sf_rob_walk.sv : walker for killed entries and offline releases
// =============================================================================

module sf_rob_walk
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES,
    localparam int MAP_W   = $clog2(MAP_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // entry state and thread lists
    input logic  [    ENTRIES-1:0] ent_pend,
    input logic  [    ENTRIES-1:0] ent_undo,
    input logic  [    ENTRIES-1:0] ent_alloc,
    input logic  [    ENTRIES-1:0] ent_credit,
    input logic  [    ENTRIES-1:0] ent_load,
    input logic  [    ENTRIES-1:0] ent_store,
    input areg_t                   ent_adst  [ ENTRIES],
    input ptag_t                   ent_pdst  [ ENTRIES],
    input preg_t                   ent_pold  [ ENTRIES],
    input seg_t                    seg_next  [ROB_SEGS],
    input seg_t                    seg_prev  [ROB_SEGS],
    input seg_t  [NUM_THREADS-1:0] tail_seg,
    input seg_t  [NUM_THREADS-1:0] tail_seg_d,

    // killed ranges
    input logic [NUM_THREADS-1:0]          kill_valid,
    input logic [NUM_THREADS-1:0]          restore_pend,
    input logic [NUM_THREADS-1:0]          restored,
    input logic [NUM_THREADS-1:0]          region_valid,
    input seg_t [NUM_THREADS-1:0]          region_seg,
    input logic [NUM_THREADS-1:0][OFF_W:0] region_off,
    input seg_t [NUM_THREADS-1:0]          old_tail_seg,
    input logic [NUM_THREADS-1:0][OFF_W:0] old_tail_off,

    // offline release
    input  logic  [NUM_THREADS-1:0]                  release_req,
    input  logic  [NUM_THREADS-1:0]                  idle,
    input  preg_t [NUM_THREADS-1:0][MAP_ENTRIES-1:0] cm_map,
    output logic  [NUM_THREADS-1:0]                  release_done,

    // release lanes from lane_base up, undo writes
    input  logic  [ SLOT_W:0] lane_base,
    output logic  [WIDTH-1:0] rel_valid,
    output ptag_t [WIDTH-1:0] rel_tag,
    output logic  [WIDTH-1:0] occ_valid,
    output tid_t  [WIDTH-1:0] occ_tid,
    output logic  [WIDTH-1:0] occ_fp,
    output logic  [WIDTH-1:0] undo_valid,
    output tid_t              undo_tid,
    output areg_t [WIDTH-1:0] undo_areg,
    output preg_t [WIDTH-1:0] undo_preg,

    // entry clears, segment frees, committed table clears
    output logic    [WIDTH-1:0]            clr_valid,
    output rob_id_t [WIDTH-1:0]            clr_rob,
    output logic    [WIDTH-1:0]            ld_free,
    output logic    [WIDTH-1:0]            st_free,
    output logic    [      1:0]            free_valid,
    output seg_t    [      1:0]            free_seg,
    output tid_t                           free_tid,
    output logic    [WIDTH-1:0]            cm_clr_valid,
    output tid_t                           cm_clr_tid,
    output logic    [WIDTH-1:0][MAP_W-1:0] cm_clr_idx,

    // walk state
    output logic [NUM_THREADS-1:0]          walk_pend,
    output seg_t [NUM_THREADS-1:0]          walk_seg,
    output logic [NUM_THREADS-1:0][OFF_W:0] walk_off,
    output logic                            lane_reserve,
    output logic [NUM_THREADS-1:0]          walk_hold,
    output logic [NUM_THREADS-1:0]          walk_busy
);

  typedef logic [OFF_W:0] offs_t;
  typedef logic [OFF_W+1:0] span_t;
  typedef logic [MAP_W:0] map_pos_t;

  localparam span_t FAR = span_t'(2 * SEG_ENTRIES);
  localparam int OFFLINE_TURN = 4;
  localparam int TURN_W = $clog2(OFFLINE_TURN);

  typedef enum logic [1:0] {
    MODE_NONE    = 2'd0,
    MODE_UNDO    = 2'd1,
    MODE_FORWARD = 2'd2,
    MODE_OFFLINE = 2'd3
  } mode_e;

  function automatic logic writes_map(areg_t dst);
    return dst.valid && (dst.fp || dst.idx != '0);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic     [NUM_THREADS-1:0] walk_q;
  seg_t     [NUM_THREADS-1:0] walk_seg_q;
  offs_t    [NUM_THREADS-1:0] walk_off_q;
  seg_t     [NUM_THREADS-1:0] end_seg_q;
  offs_t    [NUM_THREADS-1:0] end_off_q;
  logic     [NUM_THREADS-1:0] back_q;
  seg_t     [NUM_THREADS-1:0] back_seg_q;
  offs_t    [NUM_THREADS-1:0] back_off_q;
  map_pos_t [NUM_THREADS-1:0] offline_idx_q;
  logic     [NUM_THREADS-1:0] offline_done_q;
  tid_t                       rotate_q;
  logic     [     TURN_W-1:0] turn_q;
  logic                       short_q;
  logic     [NUM_THREADS-1:0] release_q;
  logic                       lane_turn;

  logic     [NUM_THREADS-1:0] walk_d;
  seg_t     [NUM_THREADS-1:0] walk_seg_n;
  offs_t    [NUM_THREADS-1:0] walk_off_n;
  seg_t     [NUM_THREADS-1:0] end_seg_d;
  offs_t    [NUM_THREADS-1:0] end_off_d;
  logic     [NUM_THREADS-1:0] back_d;
  seg_t     [NUM_THREADS-1:0] back_seg_d;
  offs_t    [NUM_THREADS-1:0] back_off_d;
  map_pos_t [NUM_THREADS-1:0] offline_idx_d;
  logic     [NUM_THREADS-1:0] offline_done_d;

  // ---------------------------------------------------------------------------
  // Thread choice, backward walks first
  // ---------------------------------------------------------------------------
  // A pending offline release goes first in one cycle of every OFFLINE_TURN,
  // so that a stream of mispredictions on other threads cannot hold an
  // offline change past its bound. The request is taken from a register to
  // keep the pin off the walk path, which holds because a releasing thread
  // keeps its request up until the done flag answers it.
  logic     [NUM_THREADS-1:0] want_undo;
  logic     [NUM_THREADS-1:0] want_forward;
  logic     [NUM_THREADS-1:0] want_offline;
  logic     [NUM_THREADS-1:0] want;
  mode_e                      mode;
  tid_t                       chosen;

  // A thread is not walked in its kill cycle nor in the cycle after it,
  // because the ops dispatched in the kill cycle reach the banks only then.
  // The choice sees the kill one cycle late, from its own register, to keep
  // the kill off the choice and the column reads behind it. A thread chosen
  // in its kill cycle is therefore stopped after the reads instead.
  logic [NUM_THREADS-1:0] kill_after_q;

  always_ff @(posedge clk) begin
    if (!rst_n) kill_after_q <= '0;
    else kill_after_q <= kill_valid;
  end

  // The banks apply a clear in the cycle after the step that makes it. A
  // thread walked backward is therefore not walked forward in the next cycle,
  // because the forward pass would read the entries of that step again.
  logic [NUM_THREADS-1:0] undo_after_q;

  always_comb begin
    want_undo    = back_q & ~restore_pend & ~kill_after_q;
    want_forward = walk_q & ~back_q & ~kill_after_q & ~undo_after_q;
    want_offline = release_q & ~offline_done_q & idle;
    if (want_offline != '0 && turn_q == '0) begin
      want = want_offline;
      mode = MODE_OFFLINE;
    end else if (want_undo != '0) begin
      want = want_undo;
      mode = MODE_UNDO;
    end else if (want_forward != '0) begin
      want = want_forward;
      mode = MODE_FORWARD;
    end else if (want_offline != '0) begin
      want = want_offline;
      mode = MODE_OFFLINE;
    end else begin
      want = '0;
      mode = MODE_NONE;
    end
    chosen = '0;
    for (int k = NUM_THREADS - 1; k >= 0; k--) begin
      if (want[rotate_q+tid_t'(k)]) chosen = rotate_q + tid_t'(k);
    end
  end

  // One-hot choice for the column selects only. It keeps their fanout off
  // the nets of the binary choice, which reach every other part of the
  // walker.
  logic [NUM_THREADS-1:0] pick_forward;
  logic [NUM_THREADS-1:0] pick_back;

  always_comb begin
    logic seen;
    seen         = 1'b0;
    pick_forward = '0;
    pick_back    = '0;
    for (int k = 0; k < NUM_THREADS; k++) begin
      tid_t t;
      t = rotate_q + tid_t'(k);
      if (want[t] && !seen) begin
        pick_forward[t] = mode != MODE_UNDO;
        pick_back[t]    = mode == MODE_UNDO;
      end
      seen = seen || want[t];
    end
  end

  // Walk steps of the chosen thread, none in its kill cycle
  logic  killed_pick;
  mode_e step;

  always_comb begin
    killed_pick = (mode != MODE_OFFLINE) && ((pick_forward | pick_back) & kill_valid) != '0;
    step        = killed_pick ? MODE_NONE : mode;
  end

  // ---------------------------------------------------------------------------
  // Window of every thread
  // ---------------------------------------------------------------------------
  // Each thread's window, reach and columns are formed from registers beside
  // the thread choice, which then only selects among them. That keeps the
  // kill and the choice off the list reads in front of the column reads.
  seg_t  [NUM_THREADS-1:0]                  fwd_next;
  seg_t  [NUM_THREADS-1:0]                  back_prev;
  span_t [NUM_THREADS-1:0]                  fwd_remain;
  span_t [NUM_THREADS-1:0]                  back_remain;
  span_t [NUM_THREADS-1:0]                  off_remain;
  rob_id_t [NUM_THREADS-1:0][WIDTH-1:0]     fwd_spot;
  rob_id_t [NUM_THREADS-1:0][WIDTH-1:0]     back_spot;
  seg_t  [NUM_THREADS-1:0][SEG_ENTRIES-1:0] fwd_col;
  seg_t  [NUM_THREADS-1:0][SEG_ENTRIES-1:0] back_col;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      seg_t  s;
      offs_t o;
      span_t q;
      span_t r;
      s            = walk_seg_q[t];
      o            = walk_off_q[t];
      fwd_next[t]  = seg_next[s];
      back_prev[t] = seg_prev[back_seg_q[t]];

      if (s == end_seg_q[t]) begin
        fwd_remain[t] = span_t'(end_off_q[t]) - span_t'(o);
      end else if (fwd_next[t] == end_seg_q[t]) begin
        fwd_remain[t] = span_t'(SEG_ENTRIES) - span_t'(o) + span_t'(end_off_q[t]);
      end else begin
        fwd_remain[t] = FAR;
      end
      if (back_seg_q[t] == s) begin
        back_remain[t] = span_t'(back_off_q[t]) - span_t'(o);
      end else if (back_prev[t] == s) begin
        back_remain[t] = span_t'(back_off_q[t]) + span_t'(SEG_ENTRIES) - span_t'(o);
      end else begin
        back_remain[t] = FAR;
      end
      if (map_pos_t'(MAP_ENTRIES) - offline_idx_q[t] > map_pos_t'(FAR)) off_remain[t] = FAR;
      else off_remain[t] = span_t'(map_pos_t'(MAP_ENTRIES) - offline_idx_q[t]);

      for (int j = 0; j < WIDTH; j++) begin
        q = span_t'(o) + span_t'(j);
        if (q < span_t'(SEG_ENTRIES)) fwd_spot[t][j] = {s, q[OFF_W-1:0]};
        else fwd_spot[t][j] = {fwd_next[t], q[OFF_W-1:0]};
        r = span_t'(SEG_ENTRIES) + span_t'(back_off_q[t]) - span_t'(j + 1);
        if (r >= span_t'(SEG_ENTRIES)) back_spot[t][j] = {back_seg_q[t], r[OFF_W-1:0]};
        else back_spot[t][j] = {back_prev[t], r[OFF_W-1:0]};
      end
      for (int c = 0; c < SEG_ENTRIES; c++) begin
        fwd_col[t][c]  = (offs_t'(c) >= o) ? s : fwd_next[t];
        back_col[t][c] = (offs_t'(c) < back_off_q[t]) ? back_seg_q[t] : back_prev[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window of the chosen thread
  // ---------------------------------------------------------------------------
  span_t                budget;
  span_t                remain;
  rob_id_t  [WIDTH-1:0] spot;
  logic     [WIDTH-1:0] in_range;
  logic     [WIDTH-1:0] need;
  map_pos_t             map_base;

  always_comb begin
    budget   = span_t'(WIDTH) - span_t'(lane_base);
    remain   = '0;
    spot     = '0;
    map_base = offline_idx_q[chosen];

    unique case (mode)
      MODE_FORWARD: begin
        remain = fwd_remain[chosen];
        spot   = fwd_spot[chosen];
      end
      MODE_UNDO: begin
        remain = back_remain[chosen];
        spot   = back_spot[chosen];
      end
      default: ;
    endcase

    for (int j = 0; j < WIDTH; j++) begin
      in_range[j] = span_t'(j) < remain;
    end
  end

  // ---------------------------------------------------------------------------
  // Entries under the window
  // ---------------------------------------------------------------------------
  // The window slots sit at distinct offsets, so each offset column is read
  // once across the segments and every slot picks its column.
  typedef struct packed {
    logic  pend;
    logic  undo;
    logic  alloc;
    logic  credit;
    logic  load;
    logic  store;
    areg_t adst;
    ptag_t pdst;
    preg_t pold;
  } spot_word_t;

  localparam int SPOT_W = $bits(spot_word_t);

  // Every thread's columns are read from its own registers, beside the
  // thread choice, which then selects among the words read. A thread with a
  // backward walk pending is walked backward whenever it is chosen, so its
  // side is known from its registers.
  seg_t       [NUM_THREADS-1:0][SEG_ENTRIES-1:0]                 col_seg;
  logic       [NUM_THREADS-1:0][      WIDTH-1:0][     OFF_W-1:0] col_pick;
  logic       [SEG_ENTRIES-1:0][   ROB_SEGS-1:0][    SPOT_W-1:0] col_data;
  spot_word_t [NUM_THREADS-1:0][SEG_ENTRIES-1:0]                 col_word;
  spot_word_t [NUM_THREADS-1:0][      WIDTH-1:0]                 thread_word;
  spot_word_t [      WIDTH-1:0]                                  spot_word;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c < SEG_ENTRIES; c++) begin
        col_seg[t][c] = back_q[t] ? back_col[t][c] : fwd_col[t][c];
      end
      for (int j = 0; j < WIDTH; j++) begin
        col_pick[t][j] = back_q[t] ? back_spot[t][j][OFF_W-1:0] : fwd_spot[t][j][OFF_W-1:0];
      end
    end
  end

  always_comb begin
    for (int g = 0; g < ROB_SEGS; g++) begin
      for (int c = 0; c < SEG_ENTRIES; c++) begin
        rob_id_t e;
        e = {seg_t'(g), OFF_W'(c)};
        col_data[c][g] = spot_word_t'{
            pend: ent_pend[e],
            undo: ent_undo[e],
            alloc: ent_alloc[e],
            credit: ent_credit[e],
            load: ent_load[e],
            store: ent_store[e],
            adst: ent_adst[e],
            pdst: ent_pdst[e],
            pold: ent_pold[e]
        };
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar c = 0; c < SEG_ENTRIES; c++) begin : g_col
      sf_rob_read #(
          .DATA_W(SPOT_W),
          .DEPTH (ROB_SEGS)
      ) u_read (
          .data (col_data[c]),
          .index(col_seg[t][c]),
          .value(col_word[t][c])
      );
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < WIDTH; j++) begin
        thread_word[t][j] = col_word[t][col_pick[t][j]];
      end
    end
    for (int j = 0; j < WIDTH; j++) begin
      spot_word[j] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (pick_forward[t] || pick_back[t]) spot_word[j] = spot_word[j] | thread_word[t][j];
      end
    end
  end

  // Committed entries under every thread's offline window
  preg_t [NUM_THREADS-1:0][WIDTH-1:0] off_tag;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < WIDTH; j++) begin
        off_tag[t][j] = cm_map[t][MAP_W'(offline_idx_q[t]+map_pos_t'(j))];
      end
    end
  end

  logic [WIDTH-1:0] off_need;

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      need[j] = spot_word[j].pend && writes_map(spot_word[j].adst) &&
          spot_word[j].pdst.preg != '0;
      off_need[j] = off_tag[chosen][j] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Processed prefix and its lanes
  // ---------------------------------------------------------------------------
  // An offline step has a prefix of its own, so that the committed table
  // clears do not wait for the window and column reads of the other modes.
  span_t             taken;
  logic              walk_short;
  logic  [WIDTH-1:0] walk_rel_valid;
  ptag_t [WIDTH-1:0] walk_rel_tag;

  always_comb begin
    logic               stop;
    span_t              lanes;
    logic               go;
    logic  [SLOT_W-1:0] lane;
    stop           = 1'b0;
    lanes          = '0;
    go             = 1'b0;
    lane           = '0;
    taken          = '0;
    walk_short     = 1'b0;
    walk_rel_valid = '0;
    walk_rel_tag   = '0;
    occ_valid      = '0;
    occ_tid        = '0;
    occ_fp         = '0;
    undo_valid     = '0;
    undo_tid       = chosen;
    undo_areg      = '0;
    undo_preg      = '0;
    clr_valid      = '0;
    clr_rob        = spot;

    for (int j = 0; j < WIDTH; j++) begin
      go   = !stop && (step != MODE_NONE) && in_range[j] && (!need[j] || lanes < budget);
      lane = SLOT_W'(lane_base + (SLOT_W + 1)'(lanes));
      if (!stop && (step != MODE_NONE) && in_range[j] && need[j] && lanes >= budget) begin
        walk_short = 1'b1;
      end
      if (!go) stop = 1'b1;
      if (go) begin
        taken        = taken + 1'b1;
        clr_valid[j] = 1'b1;
        if (need[j]) begin
          walk_rel_valid[lane] = 1'b1;
          walk_rel_tag[lane]   = spot_word[j].pdst;
          occ_valid[lane]      = spot_word[j].alloc;
          occ_tid[lane]        = chosen;
          occ_fp[lane]         = spot_word[j].pdst.fp;
        end
        if (mode == MODE_UNDO && spot_word[j].pend && spot_word[j].undo && writes_map(
                spot_word[j].adst
            )) begin
          undo_valid[j] = 1'b1;
          undo_areg[j]  = spot_word[j].adst;
          undo_preg[j]  = spot_word[j].pold;
        end
        if (need[j]) lanes = lanes + 1'b1;
      end
    end
  end

  // Offline step
  span_t             off_span;
  span_t             off_taken;
  logic              off_short;
  logic              short_lanes;
  logic  [WIDTH-1:0] off_rel_valid;
  ptag_t [WIDTH-1:0] off_rel_tag;

  always_comb begin
    logic               stop;
    span_t              lanes;
    logic               go;
    logic  [SLOT_W-1:0] lane;
    stop          = 1'b0;
    lanes         = '0;
    go            = 1'b0;
    lane          = '0;
    off_span      = off_remain[chosen];
    off_taken     = '0;
    off_short     = 1'b0;
    off_rel_valid = '0;
    off_rel_tag   = '0;
    cm_clr_valid  = '0;
    cm_clr_tid    = chosen;
    cm_clr_idx    = '0;

    for (int j = 0; j < WIDTH; j++) begin
      go   = !stop && (mode == MODE_OFFLINE) && span_t'(j) < off_span &&
             (!off_need[j] || lanes < budget);
      lane = SLOT_W'(lane_base + (SLOT_W + 1)'(lanes));
      if (!stop && (mode == MODE_OFFLINE) && span_t'(j) < off_span && off_need[j] &&
          lanes >= budget) begin
        off_short = 1'b1;
      end
      if (!go) stop = 1'b1;
      if (go) begin
        off_taken       = off_taken + 1'b1;
        cm_clr_valid[j] = 1'b1;
        cm_clr_idx[j]   = MAP_W'(map_base + map_pos_t'(j));
        if (off_need[j]) begin
          off_rel_valid[lane] = 1'b1;
          off_rel_tag[lane]   = '{fp: cm_clr_idx[j][MAP_W-1], preg: off_tag[chosen][j]};
          lanes               = lanes + 1'b1;
        end
      end
    end
  end

  // At most one of the two prefixes is taken in a cycle.
  assign rel_valid   = walk_rel_valid | off_rel_valid;
  assign rel_tag     = walk_rel_tag | off_rel_tag;
  assign short_lanes = walk_short || off_short;

  // Credits given back by the cleared entries, an atomic as a load
  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      ld_free[j] = clr_valid[j] && spot_word[j].credit && spot_word[j].load;
      st_free[j] = clr_valid[j] && spot_word[j].credit && spot_word[j].store && !spot_word[j].load;
    end
  end

  // ---------------------------------------------------------------------------
  // Next walk state
  // ---------------------------------------------------------------------------
  always_comb begin
    seg_t  s;
    seg_t  last;
    span_t q;
    span_t r;
    logic  grows;
    walk_d         = walk_q;
    walk_seg_n     = walk_seg_q;
    walk_off_n     = walk_off_q;
    end_seg_d      = end_seg_q;
    end_off_d      = end_off_q;
    back_d         = back_q;
    back_seg_d     = back_seg_q;
    back_off_d     = back_off_q;
    offline_idx_d  = offline_idx_q;
    offline_done_d = offline_done_q;
    free_valid     = '0;
    free_seg       = '0;
    free_tid       = chosen;
    s              = walk_seg_q[chosen];
    last           = end_seg_q[chosen];
    q              = span_t'(walk_off_q[chosen]) + taken;
    r              = span_t'(SEG_ENTRIES) + span_t'(back_off_q[chosen]) - taken;
    grows          = 1'b0;

    // Progress of the chosen thread
    unique case (step)
      MODE_FORWARD: begin
        if (taken == remain) begin
          walk_d[chosen] = 1'b0;
          free_valid[0]  = s != tail_seg[chosen];
          free_seg[0]    = s;
          free_valid[1]  = (last != s) && (last != tail_seg[chosen]);
          free_seg[1]    = last;
        end else if (q >= span_t'(SEG_ENTRIES)) begin
          walk_seg_n[chosen] = fwd_next[chosen];
          walk_off_n[chosen] = offs_t'(q - span_t'(SEG_ENTRIES));
          free_valid[0]      = s != tail_seg[chosen];
          free_seg[0]        = s;
        end else begin
          walk_off_n[chosen] = offs_t'(q);
        end
      end
      MODE_UNDO: begin
        if (taken == remain) back_d[chosen] = 1'b0;
        if (r >= span_t'(SEG_ENTRIES)) begin
          back_off_d[chosen] = offs_t'(r - span_t'(SEG_ENTRIES));
        end else begin
          back_seg_d[chosen] = back_prev[chosen];
          back_off_d[chosen] = offs_t'(r);
        end
      end
      MODE_OFFLINE: begin
        offline_idx_d[chosen] = offline_idx_q[chosen] + map_pos_t'(off_taken);
        if (off_taken == off_span) offline_done_d[chosen] = 1'b1;
      end
      default: ;
    endcase

    // A new kill restarts the walk at its flush point and keeps the far end
    // of a pending walk. The undo position is kept as well, because the table
    // holds the effects of every killed op below it until a restore is served.
    for (int t = 0; t < NUM_THREADS; t++) begin
      grows = (region_seg[t] != old_tail_seg[t]) || (region_off[t] != old_tail_off[t]);
      if (kill_valid[t] && region_valid[t]) begin
        walk_d[t]     = walk_q[t] || grows;
        walk_seg_n[t] = region_seg[t];
        walk_off_n[t] = region_off[t];
        back_d[t]     = back_q[t] || grows;
        if (!walk_q[t]) begin
          end_seg_d[t] = old_tail_seg[t];
          end_off_d[t] = old_tail_off[t];
        end
        if (!back_q[t]) begin
          back_seg_d[t] = old_tail_seg[t];
          back_off_d[t] = old_tail_off[t];
        end
      end
      if (restored[t]) back_d[t] = 1'b0;
      if (!release_req[t]) begin
        offline_idx_d[t]  = '0;
        offline_done_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_q         <= '0;
      back_q         <= '0;
      offline_idx_q  <= '0;
      offline_done_q <= '0;
      rotate_q       <= '0;
      turn_q         <= '0;
      short_q        <= 1'b0;
      release_q      <= '0;
      undo_after_q   <= '0;
      walk_seg_q     <= '0;
      walk_off_q     <= '0;
      end_seg_q      <= '0;
      end_off_q      <= '0;
      back_seg_q     <= '0;
      back_off_q     <= '0;
    end else begin
      walk_q         <= walk_d;
      back_q         <= back_d;
      offline_idx_q  <= offline_idx_d;
      offline_done_q <= offline_done_d;
      turn_q         <= turn_q + 1'b1;
      short_q        <= short_lanes || (short_q && !lane_turn);
      release_q      <= release_req;
      for (int t = 0; t < NUM_THREADS; t++) begin
        undo_after_q[t] <= step == MODE_UNDO && chosen == tid_t'(t);
      end
      if (mode != MODE_NONE) rotate_q <= chosen + 1'b1;
      walk_seg_q <= walk_seg_n;
      walk_off_q <= walk_off_n;
      end_seg_q  <= end_seg_d;
      end_off_q  <= end_off_d;
      back_seg_q <= back_seg_d;
      back_off_q <= back_off_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The busy flag takes the walk flags from before this cycle's step, which
  // the next flags equal for every thread that the step leaves alone, so
  // that the flag does not wait for the step's prefix.
  always_comb begin
    logic active;
    logic grows;
    for (int t = 0; t < NUM_THREADS; t++) begin
      active = (mode != MODE_NONE) && (chosen == tid_t'(t));
      grows  = (region_seg[t] != old_tail_seg[t]) || (region_off[t] != old_tail_off[t]);
      walk_hold[t] = back_d[t] || (active && mode == MODE_UNDO) ||
                     (walk_d[t] && walk_seg_n[t] == tail_seg_d[t]);
      walk_busy[t] = walk_q[t] || (back_q[t] && !restored[t]) ||
                     (kill_valid[t] && region_valid[t] && grows) ||
                     (active && mode != MODE_OFFLINE);
    end
  end

  assign walk_pend    = walk_q;
  assign walk_seg     = walk_seg_q;
  assign walk_off     = walk_off_q;

  // Retire leaves two lanes free only in the offline turn, and only when the
  // walker ran short of lanes since the previous offer or an offline release
  // waits. Threads that no walk names keep the full width otherwise. A
  // shortage in the offer cycle itself counts toward the next offer.
  assign lane_turn    = turn_q == TURN_W'(OFFLINE_TURN - 1);
  assign lane_reserve = lane_turn && (short_q || want_offline != '0);

  // The done flag clears one cycle after the request drops, so it is gated
  // by the request to answer only while one is pending
  assign release_done = offline_done_q & release_req;

endmodule
