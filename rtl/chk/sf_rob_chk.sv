// =============================================================================
// sf_rob_chk.sv : reorder buffer assertions
// =============================================================================

module sf_rob_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES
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

    // outputs
    input logic    [      WIDTH-1:0] rel_valid,
    input ptag_t   [      WIDTH-1:0] rel_tag,
    input logic    [      WIDTH-1:0] rt_valid,
    input retire_t [      WIDTH-1:0] rt,
    input logic    [NUM_THREADS-1:0] trap_valid,
    input logic    [NUM_THREADS-1:0] flush_req,
    input logic    [NUM_THREADS-1:0] flush_ack,
    input logic    [NUM_THREADS-1:0] irq_req,
    input logic    [NUM_THREADS-1:0] irq_ack
);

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
  logic stray_pend;
  logic stray_undo;

  always_comb begin
    stray_pend = 1'b0;
    stray_undo = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_pend[e] && !walk_pend[seg_owner[e>>OFF_W]]) stray_pend = 1'b1;
      if (ent_undo[e] && !(ent_pend[e] && undo_pend[seg_owner[e>>OFF_W]])) stray_undo = 1'b1;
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

endmodule
