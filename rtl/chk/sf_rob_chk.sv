// =============================================================================
// sf_rob_chk.sv : reorder buffer assertions
// =============================================================================

module sf_rob_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int ENTRIES   = ROB_SEGS * SEG_ENTRIES,
    localparam int MAP_POS_W = $clog2(MAP_ENTRIES) + 1
) (
    input logic clk,
    input logic rst_n,

    // dispatch
    input logic    [      WIDTH-1:0] ds_valid,
    input tid_t    [      WIDTH-1:0] ds_tid,
    input seq_t    [      WIDTH-1:0] ds_seq,
    input rob_id_t [      WIDTH-1:0] ds_rob,
    input logic    [      WIDTH-1:0] ds_killed,
    input cnt_t    [NUM_THREADS-1:0] seg_occ,
    input cnt_t    [NUM_THREADS-1:0] ld_occ,
    input cnt_t    [NUM_THREADS-1:0] st_occ,
    input cnt_t                      seg_free,
    input logic    [       SLOT_W:0] pops,
    input seg_t                      pool     [ROB_SEGS],
    input seg_t                      pool_rd,
    input tid_t                      seg_owner[ROB_SEGS],
    input seq_t    [NUM_THREADS-1:0] tail_seq,

    // segment lists
    input seg_t                      seg_next [ROB_SEGS],
    input logic    [NUM_THREADS-1:0] has_seg,
    input seg_t    [NUM_THREADS-1:0] head_seg,
    input seg_t    [NUM_THREADS-1:0] head_next,
    input logic    [NUM_THREADS-1:0][OFF_W:0] head_off,
    input logic    [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols,
    input seg_t    [NUM_THREADS-1:0] tail_seg,

    // entries
    input logic [ENTRIES-1:0] ent_live,
    input logic [ENTRIES-1:0] ent_pend,
    input logic [ENTRIES-1:0] ent_undo,

    // kill bus, recovery and walker
    input logic    [NUM_THREADS-1:0] kill_valid,
    input seq_t    [NUM_THREADS-1:0] kill_seq,
    input seq_t    [NUM_THREADS-1:0] next_seq,
    input logic    [NUM_THREADS-1:0] hold,
    input logic                      req_valid,
    input tid_t                      req_tid,
    input logic    [      WIDTH-1:0] undo_valid,
    input tid_t                      undo_tid,
    input logic    [NUM_THREADS-1:0] walk_pend,
    input logic    [NUM_THREADS-1:0] undo_pend,
    input logic    [      WIDTH-1:0] rt2_valid,
    input tid_t    [      WIDTH-1:0] rt2_tid,
    input rob_id_t [      WIDTH-1:0] rt2_rob,
    input seq_t                      ent_seq   [ENTRIES],

    // RT1 picks and branch resolutions
    input logic [       WIDTH-1:0] pick_valid,
    input tid_t [       WIDTH-1:0] pick_tid,
    input seq_t [       WIDTH-1:0] pick_seq,
    input logic [NUM_BR_PORTS-1:0] res_valid,
    input tid_t [NUM_BR_PORTS-1:0] res_tid,
    input seq_t [NUM_BR_PORTS-1:0] res_seq,
    input logic [NUM_BR_PORTS-1:0] res_mispredict,

    // outputs
    input logic    [      WIDTH-1:0] rel_valid,
    input ptag_t   [      WIDTH-1:0] rel_tag,
    input logic    [      WIDTH-1:0] rt_valid,
    input retire_t [      WIDTH-1:0] rt,
    input logic    [NUM_THREADS-1:0] trap_valid,
    input logic    [NUM_THREADS-1:0] flush_req,
    input logic    [NUM_THREADS-1:0] flush_ack,
    input logic    [NUM_THREADS-1:0] irq_req,
    input logic    [NUM_THREADS-1:0] irq_ack,

    // thread isolation
    input logic    [NUM_THREADS-1:0]                  init,
    input logic    [NUM_THREADS-1:0]                  release_req,
    input logic    [NUM_THREADS-1:0]                  restored,
    input logic    [      WIDTH-1:0]                  rt_clr_valid,
    input rob_id_t [      WIDTH-1:0]                  rt_clr_rob,
    input logic    [      WIDTH-1:0]                  wk_clr_valid,
    input rob_id_t [      WIDTH-1:0]                  wk_clr_rob,
    input logic    [            1:0]                  wk_mode,
    input tid_t                                       wk_chosen,
    input logic    [NUM_THREADS-1:0]                  wk_walk,
    input logic    [NUM_THREADS-1:0]                  wk_back,
    input seg_t    [NUM_THREADS-1:0]                  wk_walk_seg,
    input logic    [NUM_THREADS-1:0][        OFF_W:0] wk_walk_off,
    input seg_t    [NUM_THREADS-1:0]                  wk_end_seg,
    input logic    [NUM_THREADS-1:0][        OFF_W:0] wk_end_off,
    input seg_t    [NUM_THREADS-1:0]                  wk_back_seg,
    input logic    [NUM_THREADS-1:0][        OFF_W:0] wk_back_off,
    input logic    [NUM_THREADS-1:0][  MAP_POS_W-1:0] wk_offline,
    input logic    [      WIDTH-1:0]                  cw_valid,
    input tid_t    [      WIDTH-1:0]                  cw_tid,
    input logic    [      WIDTH-1:0]                  cm_clr_valid,
    input tid_t                                       cm_clr_tid,
    input preg_t   [NUM_THREADS-1:0][MAP_ENTRIES-1:0] cm_map,

    // tags of ops ahead of dispatch
    input seq_t [NUM_THREADS-1:0] accept_seq,
    input int                     tag_depth,

    // offline releases waiting for the walker
    input logic [NUM_THREADS-1:0] wk_want_offline,
    input int                     offline_turn,

    // release lanes shared by retire and the walker
    input logic            lane_reserve,
    input logic [SLOT_W:0] lane_base,
    input logic            wk_short
);

  // ---------------------------------------------------------------------------
  // Offline releases get the walker at least once per turn
  // ---------------------------------------------------------------------------
  int unsigned offline_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) offline_wait <= 0;
    else if (wk_want_offline == '0 || wk_mode == 2'd3) offline_wait <= 0;
    else offline_wait <= offline_wait + 1;
  end

  a_offline_turn :
  assert property (@(posedge clk) disable iff (!rst_n) offline_wait < offline_turn)
  else $error("an offline release waited %0d cycles for the walker", offline_wait);

  // ---------------------------------------------------------------------------
  // Walker lanes
  // ---------------------------------------------------------------------------
  logic        reserve_q;
  int unsigned short_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_q  <= 1'b0;
      short_wait <= 0;
    end else begin
      reserve_q <= lane_reserve;
      if (int'(lane_base) <= WIDTH - 2) short_wait <= 0;
      else if (wk_short || short_wait != 0) short_wait <= short_wait + 1;
    end
  end

  a_lane_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_q |-> int'(lane_base) <= WIDTH - 2)
  else $error("retire took a lane reserved for the walker");

  // A walker refused a lane sees two free within one turn and one cycle.
  a_lane_wait :
  assert property (@(posedge clk) disable iff (!rst_n) short_wait <= offline_turn + 1)
  else $error("the walker waited %0d cycles for two release lanes", short_wait);

  // ---------------------------------------------------------------------------
  // Tag table holds every op ahead of dispatch
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_tags
    a_tags_cover :
    assert property (@(posedge clk) disable iff (!rst_n)
      !kill_valid[t] && !init[t] |-> int'(seq_t'(accept_seq[t] - tail_seq[t])) < tag_depth)
    else $error("thread %0d has more ops ahead of dispatch than the tag table holds", t);
  end

  // ---------------------------------------------------------------------------
  // Segment accounting
  // ---------------------------------------------------------------------------
  logic        [ROB_SEGS-1:0] in_pool;
  int unsigned                pool_count;
  int unsigned                owned;
  logic                       pool_dirty;

  always_comb begin
    int unsigned idx;
    idx        = 0;
    owned      = 0;
    in_pool    = '0;
    pool_count = 0;
    pool_dirty = 1'b0;
    for (int k = 0; k < ROB_SEGS; k++) begin
      if (k < int'(seg_free)) begin
        idx = int'(pool_rd) + k;
        if (idx >= ROB_SEGS) idx = idx - ROB_SEGS;
        if (!in_pool[pool[idx]]) pool_count = pool_count + 1;
        in_pool[pool[idx]] = 1'b1;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (in_pool[e>>OFF_W] && (ent_live[e] || ent_pend[e])) pool_dirty = 1'b1;
    end
    for (int t = 0; t < NUM_THREADS; t++) owned = owned + int'(seg_occ[t]);
  end

  a_seg_total :
  assert property (@(posedge clk) disable iff (!rst_n) owned + int'(seg_free) == ROB_SEGS)
  else $error("segments held plus free is not the pool size");

  a_pool_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) pool_count == int'(seg_free))
  else $error("a segment is twice in the pool");

  a_pool_clean :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_dirty)
  else $error("a free segment holds a live or unwalked entry");

  a_pool_pops :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_t'(pops) <= seg_free)
  else $error("dispatch took more new segments than are free");

  // Retire reads the segment after the head and the columns in the head
  // segment from registers of their own
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_head
    logic [SEG_ENTRIES-1:0] cols;

    always_comb begin
      for (int c = 0; c < SEG_ENTRIES; c++) cols[c] = c >= int'(head_off[t]);
    end

    a_head_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      has_seg[t] && head_seg[t] != tail_seg[t] |-> head_next[t] == seg_next[head_seg[t]])
    else $error("thread %0d holds a stale successor of its head segment", t);

    a_head_cols :
    assert property (@(posedge clk) disable iff (!rst_n) has_seg[t] |-> head_cols[t] == cols)
    else $error("thread %0d holds stale head columns", t);
  end

  // ---------------------------------------------------------------------------
  // Dispatch writes
  // ---------------------------------------------------------------------------
  logic ds_overwrite;
  logic ds_kill_miss;
  logic ds_seq_bad;

  always_comb begin
    seq_t [NUM_THREADS-1:0] expect_seq;
    ds_overwrite = 1'b0;
    ds_kill_miss = 1'b0;
    ds_seq_bad   = 1'b0;
    expect_seq   = tail_seq;
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_valid[i]) begin
        if (ent_live[ds_rob[i]] || ent_pend[ds_rob[i]]) ds_overwrite = 1'b1;
        if (kill_valid[ds_tid[i]] && !ds_killed[i]) ds_kill_miss = 1'b1;
        if (ds_seq[i] != expect_seq[ds_tid[i]]) ds_seq_bad = 1'b1;
        expect_seq[ds_tid[i]] = expect_seq[ds_tid[i]] + 1'b1;
      end
    end
  end

  a_ds_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) !ds_overwrite)
  else $error("dispatch wrote over a live or unwalked entry");

  a_ds_killed_all :
  assert property (@(posedge clk) disable iff (!rst_n) !ds_kill_miss)
  else $error("an op of a killed thread was written live in the kill cycle");

  a_ds_seq :
  assert property (@(posedge clk) disable iff (!rst_n) !ds_seq_bad)
  else $error("dispatch sequence numbers are not consecutive per thread");

  // ---------------------------------------------------------------------------
  // Walker bookkeeping
  // ---------------------------------------------------------------------------
  // The banks apply a walker clear in the cycle after its step, so an entry
  // whose clear lands in this cycle may outlive the walk that owed it.
  logic [ENTRIES-1:0] walk_step;
  logic [ENTRIES-1:0] walk_land;
  logic               stray_pend;
  logic               stray_undo;

  always_comb begin
    walk_step = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (wk_clr_valid[i]) walk_step[wk_clr_rob[i]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) walk_land <= '0;
    else walk_land <= walk_step;
  end

  always_comb begin
    stray_pend = 1'b0;
    stray_undo = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_pend[e] && !walk_land[e] && !walk_pend[seg_owner[e>>OFF_W]]) stray_pend = 1'b1;
      if (ent_undo[e] && !walk_land[e] && !(ent_pend[e] && undo_pend[seg_owner[e>>OFF_W]])) begin
        stray_undo = 1'b1;
      end
    end
  end

  a_pend_walked :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_pend)
  else $error("a killed entry has no walk pending");

  a_undo_walked :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_undo)
  else $error("an undo is owed outside a backward walk");

  a_undo_held :
  assert property (@(posedge clk) disable iff (!rst_n) (undo_valid != '0) |-> hold[undo_tid])
  else $error("undo writes for a thread that is not held");

  // ---------------------------------------------------------------------------
  // Recovery
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(ld_occ[t]) <= ENTRIES && int'(st_occ[t]) <= ENTRIES)
    else $error("load or store count out of range");

    a_kill_held :
    assert property (@(posedge clk) disable iff (!rst_n) kill_valid[t] |-> hold[t])
    else $error("thread not held in its kill cycle");

    a_kill_point :
    assert property (@(posedge clk) disable iff (!rst_n) kill_valid[t] |-> seq_at_or_after(
        kill_seq[t], next_seq[t]
    ))
    else $error("kill point is older than the next unretired op");

    a_trap_kill :
    assert property (@(posedge clk) disable iff (!rst_n) trap_valid[t] |-> kill_valid[t])
    else $error("trap report without a kill");

    a_flush_drop :
    assert property (@(posedge clk) disable iff (!rst_n) flush_ack[t] |-> ##2 !flush_req[t])
    else $error("flush request still raised two cycles after its acknowledge");

    a_irq_ack_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !irq_req[t] |-> ##2 !irq_ack[t])
    else $error("interrupt acknowledge outlived its request");
  end

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> hold[req_tid])
  else $error("restore request for a thread that is not held");

  // ---------------------------------------------------------------------------
  // Retire
  // ---------------------------------------------------------------------------
  logic rt2_killed;
  logic rt_gap;
  logic rt_order;
  logic rel_zero;

  always_comb begin
    rt2_killed = 1'b0;
    rt_gap     = 1'b0;
    rt_order   = 1'b0;
    rel_zero   = 1'b0;
    for (int s = 0; s < WIDTH; s++) begin
      if (rt2_valid[s] && kill_valid[rt2_tid[s]] && seq_at_or_after(
              ent_seq[rt2_rob[s]], kill_seq[rt2_tid[s]]
          )) begin
        rt2_killed = 1'b1;
      end
      if (rel_valid[s] && rel_tag[s].preg == '0) rel_zero = 1'b1;
      if (s > 0) begin
        if (rt_valid[s] && !rt_valid[s-1]) rt_gap = 1'b1;
        if (rt_valid[s] && rt[s].tid == rt[s-1].tid && rt[s].seq != rt[s-1].seq + 1'b1) begin
          rt_order = 1'b1;
        end
      end
    end
  end

  a_rt2_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) !rt2_killed)
  else $error("a kill hit an op already in RT2");

  a_rt_packed :
  assert property (@(posedge clk) disable iff (!rst_n) !rt_gap)
  else $error("retire report lanes are not packed");

  a_rt_order :
  assert property (@(posedge clk) disable iff (!rst_n) !rt_order)
  else $error("retire report of one thread out of order");

  a_rel_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !rel_zero)
  else $error("release of register zero");

  // ---------------------------------------------------------------------------
  // No pick behind a mispredicted branch before its kill
  // ---------------------------------------------------------------------------
  // A resolution that recovery keeps raises the branch's kill for the next
  // cycle, so the ops behind the branch may not be picked in the resolution
  // cycle or the kill cycle. From the kill on, the ops behind it are of the
  // new path.
  logic [NUM_BR_PORTS-1:0] wrong_q;
  tid_t [NUM_BR_PORTS-1:0] wrong_tid_q;
  seq_t [NUM_BR_PORTS-1:0] wrong_seq_q;
  logic                    pick_wrong;

  always_ff @(posedge clk) begin
    if (!rst_n) wrong_q <= '0;
    else wrong_q <= res_valid & res_mispredict;
    wrong_tid_q <= res_tid;
    wrong_seq_q <= res_seq;
  end

  always_comb begin
    pick_wrong = 1'b0;
    for (int s = 0; s < WIDTH; s++) begin
      for (int p = 0; p < NUM_BR_PORTS; p++) begin
        if (pick_valid[s] && res_valid[p] && res_mispredict[p] && res_tid[p] == pick_tid[s] &&
            seq_at_or_after(pick_seq[s], res_seq[p] + 1'b1)) begin
          pick_wrong = 1'b1;
        end
        if (pick_valid[s] && wrong_q[p] && wrong_tid_q[p] == pick_tid[s] &&
            seq_at_or_after(pick_seq[s], wrong_seq_q[p] + 1'b1)) begin
          pick_wrong = 1'b1;
        end
      end
    end
  end

  a_pick_before_branch_kill :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_wrong)
  else $error("retire picked an op that the kill of a mispredicted branch removes");

  // ---------------------------------------------------------------------------
  // Program order of each thread on the retire report
  // ---------------------------------------------------------------------------
  // A kill never reaches below the next unretired op (a_kill_point), so the
  // numbers a thread retires stay consecutive across kills as well. They
  // restart at zero after reset and when the thread comes online.
  seq_t [NUM_THREADS-1:0] rt_expect_q;
  seq_t [NUM_THREADS-1:0] rt_expect_d;
  logic                   rt_skip;

  always_comb begin
    rt_expect_d = rt_expect_q;
    rt_skip     = 1'b0;
    for (int s = 0; s < WIDTH; s++) begin
      if (rt_valid[s]) begin
        if (rt[s].seq != rt_expect_d[rt[s].tid]) rt_skip = 1'b1;
        rt_expect_d[rt[s].tid] = rt[s].seq + 1'b1;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (init[t]) rt_expect_d[t] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rt_expect_q <= '0;
    else rt_expect_q <= rt_expect_d;
  end

  a_rt_program_order :
  assert property (@(posedge clk) disable iff (!rst_n) !rt_skip)
  else $error("a thread retired out of program order or skipped an op");

  // ---------------------------------------------------------------------------
  // Entries change only for their own thread
  // ---------------------------------------------------------------------------
  // The checks below compare with the cycle before, so they wait one cycle
  // after reset.
  logic armed_q;

  always_ff @(posedge clk) armed_q <= rst_n;

  logic    [ENTRIES-1:0] live_q;
  logic    [ENTRIES-1:0] pend_q;
  logic    [ENTRIES-1:0] undo_q;
  logic    [ENTRIES-1:0] hit_kill_q;
  logic    [ENTRIES-1:0] hit_retire_q;
  logic    [ENTRIES-1:0] hit_walk_q;
  logic    [ENTRIES-1:0] hit_restore_q;
  logic    [ENTRIES-1:0] hit_write_q;
  logic    [ENTRIES-1:0] hit_kill;
  logic    [ENTRIES-1:0] hit_retire;
  logic    [ENTRIES-1:0] hit_walk;
  logic    [ENTRIES-1:0] hit_restore;
  logic    [ENTRIES-1:0] hit_write;
  logic    [  WIDTH-1:0] ds_valid_q;
  tid_t    [  WIDTH-1:0] ds_tid_q;
  rob_id_t [  WIDTH-1:0] ds_rob_q;
  logic                  walk_foreign;
  logic                  walk_live;
  logic                  live_lost;
  logic                  pend_stray;
  logic                  undo_stray;
  logic                  ds_foreign;

  always_comb begin
    hit_kill     = '0;
    hit_retire   = '0;
    hit_walk     = walk_land;
    hit_restore  = '0;
    hit_write    = '0;
    walk_foreign = 1'b0;
    walk_live    = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      hit_kill[e]    = kill_valid[seg_owner[e>>OFF_W]];
      hit_restore[e] = restored[seg_owner[e>>OFF_W]];
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (rt_clr_valid[i]) hit_retire[rt_clr_rob[i]] = 1'b1;
      // the banks write a dispatch group a cycle after dispatch
      if (ds_valid_q[i]) hit_write[ds_rob_q[i]] = 1'b1;
      if (wk_clr_valid[i]) begin
        if (seg_owner[wk_clr_rob[i][ROB_ID_W-1:OFF_W]] != wk_chosen) walk_foreign = 1'b1;
        if (ent_live[wk_clr_rob[i]]) walk_live = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    live_q        <= ent_live;
    pend_q        <= ent_pend;
    undo_q        <= ent_undo;
    hit_kill_q    <= hit_kill;
    hit_retire_q  <= hit_retire;
    hit_walk_q    <= hit_walk;
    hit_restore_q <= hit_restore;
    hit_write_q   <= hit_write;
    ds_valid_q    <= rst_n ? ds_valid : '0;
    ds_tid_q      <= ds_tid;
    ds_rob_q      <= ds_rob;
  end

  always_comb begin
    live_lost  = 1'b0;
    pend_stray = 1'b0;
    undo_stray = 1'b0;
    ds_foreign = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (live_q[e] && !ent_live[e] && !hit_kill_q[e] && !hit_retire_q[e]) live_lost = 1'b1;
      if (!pend_q[e] && ent_pend[e] && !hit_kill_q[e] && !hit_write_q[e]) pend_stray = 1'b1;
      if (pend_q[e] && !ent_pend[e] && !hit_walk_q[e]) pend_stray = 1'b1;
      if (!undo_q[e] && ent_undo[e] && !hit_kill_q[e] && !hit_write_q[e]) undo_stray = 1'b1;
      if (undo_q[e] && !ent_undo[e] && !hit_walk_q[e] && !hit_restore_q[e]) undo_stray = 1'b1;
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_valid_q[i] && seg_owner[ds_rob_q[i][ROB_ID_W-1:OFF_W]] != ds_tid_q[i]) ds_foreign = 1'b1;
    end
  end

  a_walk_own_thread :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_foreign)
  else $error("the walker cleared an entry of a thread it was not walking");

  a_walk_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_live)
  else $error("the walker cleared a live entry");

  a_live_own_events :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) !live_lost)
  else $error("a live entry was lost without a kill or retire of its own thread");

  a_pend_own_events :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) !pend_stray)
  else $error("a killed mark changed without a kill or walk of its own thread");

  a_undo_own_events :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) !undo_stray)
  else $error("an owed undo changed without a kill, walk or restore of its own thread");

  a_ds_own_segment :
  assert property (@(posedge clk) disable iff (!rst_n) !ds_foreign)
  else $error("dispatch wrote into a segment of another thread");

  // ---------------------------------------------------------------------------
  // Walker state changes only for its own thread
  // ---------------------------------------------------------------------------
  localparam logic [1:0] WK_NONE = 2'd0;
  localparam logic [1:0] WK_OFFLINE = 2'd3;

  localparam int WALK_W = 3 * SEG_W + 3 * (OFF_W + 1) + 2;

  logic [NUM_THREADS-1:0][   WALK_W-1:0] wk_state;
  logic [NUM_THREADS-1:0][   WALK_W-1:0] wk_state_q;
  logic [NUM_THREADS-1:0][MAP_POS_W-1:0] wk_offline_q;
  logic [NUM_THREADS-1:0]                wk_moved_q;
  logic [NUM_THREADS-1:0]                wk_offline_moved_q;
  logic [NUM_THREADS-1:0]                wk_moved;
  logic [NUM_THREADS-1:0]                wk_offline_moved;
  logic                                  wk_stray;

  always_comb begin
    wk_stray = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      wk_state[t] = {
        wk_walk[t],
        wk_back[t],
        wk_walk_seg[t],
        wk_walk_off[t],
        wk_end_seg[t],
        wk_end_off[t],
        wk_back_seg[t],
        wk_back_off[t]
      };
      wk_moved[t] = (wk_mode != WK_NONE && wk_mode != WK_OFFLINE && wk_chosen == tid_t'(t)) ||
                    kill_valid[t] || restored[t];
      wk_offline_moved[t] = (wk_mode == WK_OFFLINE && wk_chosen == tid_t'(t)) || !release_req[t];
      if (wk_state[t] != wk_state_q[t] && !wk_moved_q[t]) wk_stray = 1'b1;
      if (wk_offline[t] != wk_offline_q[t] && !wk_offline_moved_q[t]) wk_stray = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    wk_state_q         <= wk_state;
    wk_offline_q       <= wk_offline;
    wk_moved_q         <= wk_moved;
    wk_offline_moved_q <= wk_offline_moved;
  end

  a_walk_state_own :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) !wk_stray)
  else $error("walk state of a thread changed without a kill, restore or walk of that thread");

  a_offline_only_releasing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (wk_mode == WK_OFFLINE) |-> release_req[wk_chosen])
  else $error("offline release of a thread that is not releasing");

  // ---------------------------------------------------------------------------
  // Committed tables change only for their own thread
  // ---------------------------------------------------------------------------
  preg_t [NUM_THREADS-1:0][MAP_ENTRIES-1:0] cm_map_q;
  logic  [NUM_THREADS-1:0]                  cm_touch_q;
  logic  [NUM_THREADS-1:0]                  cm_touch;
  logic                                     cm_stray;

  always_comb begin
    cm_touch = init;
    for (int i = 0; i < WIDTH; i++) begin
      if (cw_valid[i]) cm_touch[cw_tid[i]] = 1'b1;
      if (cm_clr_valid[i]) cm_touch[cm_clr_tid] = 1'b1;
    end
    cm_stray = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (cm_map[t] != cm_map_q[t] && !cm_touch_q[t]) cm_stray = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    cm_map_q   <= cm_map;
    cm_touch_q <= cm_touch;
  end

  a_cmt_own_thread :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) !cm_stray)
  else $error("a committed table changed without a retire, release or init of its thread");

  a_cmt_clear_releasing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (cm_clr_valid != '0) |-> release_req[cm_clr_tid])
  else $error("committed table cleared for a thread that is not releasing");

endmodule
