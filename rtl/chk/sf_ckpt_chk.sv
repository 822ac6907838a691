// =============================================================================
// sf_ckpt_chk.sv : checkpoint store assertions
// =============================================================================

module sf_ckpt_chk
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RN1 group
    input logic [WIDTH-1:0] ts_valid,
    input logic [WIDTH-1:0] ts_ckpt,
    input logic [WIDTH-1:0] take,

    // store state
    input logic [CKPTS-1:0] used,
    input tid_t [CKPTS-1:0] owner,
    input seq_t [CKPTS-1:0] branch_seq,
    input logic [CKPTS-1:0] alloc,
    input logic [CKPTS-1:0] release_mask,
    input logic [CKPTS-1:0] release_q,
    input preg_t [CKPTS-1:0][MAP_ENTRIES-1:0] map,

    // checkpoint interface
    input logic     [      WIDTH-1:0] rn2_valid,
    input ckpt_id_t [      WIDTH-1:0] rn2_id,
    input logic     [            1:0] snap_valid,
    input tid_t     [            1:0] snap_tid,
    input seq_t     [            1:0] snap_seq,
    input ckpt_id_t [            1:0] snap_id,
    input logic                       rs_valid,
    input tid_t                       rs_tid,
    input cnt_t     [NUM_THREADS-1:0] occ,
    input cnt_t                       free_cnt,

    // recovery
    input logic                        req_valid,
    input tid_t                        req_tid,
    input logic                        req_commit,
    input ckpt_id_t                    req_ckpt,
    input logic     [NUM_BR_PORTS-1:0] res_valid,
    input tid_t     [NUM_BR_PORTS-1:0] res_tid,
    input seq_t     [NUM_BR_PORTS-1:0] res_seq,
    input logic     [NUM_BR_PORTS-1:0] res_mispredict,
    input logic     [NUM_BR_PORTS-1:0] res_ckpt_valid,
    input ckpt_id_t [NUM_BR_PORTS-1:0] res_ckpt,

    // kill bus
    input logic [NUM_THREADS-1:0] kill_valid,
    input seq_t [NUM_THREADS-1:0] kill_seq
);

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  int unsigned       free_ids;
  int unsigned       occ_sum;
  int unsigned       owned      [NUM_THREADS];
  int unsigned       freeing;
  logic              rn2_unique;
  logic              rn2_live;
  logic        [1:0] snap_known;

  always_comb begin
    free_ids = 0;
    occ_sum  = 0;
    freeing  = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      owned[t] = 0;
      occ_sum  = occ_sum + int'(occ[t]);
    end
    // an id freed last cycle still counts for its owner
    for (int c = 0; c < CKPTS; c++) begin
      if (!used[c]) free_ids = free_ids + 1;
      else owned[owner[c]] = owned[owner[c]] + 1;
      if (release_q[c]) begin
        owned[owner[c]] = owned[owner[c]] + 1;
        freeing         = freeing + 1;
      end
    end
  end

  always_comb begin
    rn2_unique = 1'b1;
    rn2_live   = 1'b1;
    for (int i = 0; i < WIDTH; i++) begin
      if (rn2_valid[i] && !used[rn2_id[i]]) rn2_live = 1'b0;
      for (int j = i + 1; j < WIDTH; j++) begin
        if (rn2_valid[i] && rn2_valid[j] && rn2_id[i] == rn2_id[j]) rn2_unique = 1'b0;
      end
    end
    // A snapshot arrives in DS, when its id is in use and still names its
    // branch. An id freed by a kill in RN2 has its snapshot dropped by then.
    for (int k = 0; k < 2; k++) begin
      snap_known[k] = used[snap_id[k]] && owner[snap_id[k]] == snap_tid[k] &&
                      branch_seq[snap_id[k]] == snap_seq[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Inputs from thread select, rename and recovery
  // ---------------------------------------------------------------------------
  a_two_per_group :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ts_valid & ts_ckpt) <= 2);

  a_enough_free :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(take) <= free_ids);

  a_snap_known_0 :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid[0] |-> snap_known[0]);

  a_snap_known_1 :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid[1] |-> snap_known[1]);

  a_snap_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) &snap_valid |-> snap_id[0] != snap_id[1]);

  a_restore_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_commit |-> used[req_ckpt] && owner[req_ckpt] == req_tid);

  for (genvar p = 0; p < NUM_BR_PORTS; p++) begin : g_res
    a_resolution_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      res_valid[p] && res_ckpt_valid[p] |->
        used[res_ckpt[p]] && owner[res_ckpt[p]] == res_tid[p] &&
        branch_seq[res_ckpt[p]] == res_seq[p]);
  end

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc & used) == '0);

  a_alloc_every_taker :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(alloc) == $countones(take));

  a_release_used :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & ~used) == '0);

  a_rn2_unique :
  assert property (@(posedge clk) disable iff (!rst_n) rn2_unique);

  a_rn2_live :
  assert property (@(posedge clk) disable iff (!rst_n) rn2_live);

  a_rn2_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> $countones(
      rn2_valid
  ) == $countones(
      $past(take)
  ));

  // ---------------------------------------------------------------------------
  // Thread isolation
  // ---------------------------------------------------------------------------
  // A checkpoint is freed only by an event of its own thread: a kill at or
  // before its branch, a restore of that thread, or a correct resolution of
  // its own branch. Its map changes only through a snapshot port that names
  // it, so a restore of one thread never writes another thread's checkpoint.
  logic [CKPTS-1:0] own_event;
  logic [CKPTS-1:0] snap_hit;

  always_comb begin
    for (int c = 0; c < CKPTS; c++) begin
      tid_t t;
      t            = owner[c];
      own_event[c] = kill_valid[t] && seq_at_or_after(branch_seq[c], kill_seq[t]);
      if (req_valid && req_tid == t && (req_commit || req_ckpt == ckpt_id_t'(c))) begin
        own_event[c] = 1'b1;
      end
      for (int p = 0; p < NUM_BR_PORTS; p++) begin
        if (res_valid[p] && !res_mispredict[p] && res_ckpt_valid[p] &&
            res_ckpt[p] == ckpt_id_t'(c) && res_tid[p] == t && res_seq[p] == branch_seq[c]) begin
          own_event[c] = 1'b1;
        end
      end
      snap_hit[c] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (snap_valid[k] && snap_id[k] == ckpt_id_t'(c)) snap_hit[c] = 1'b1;
      end
    end
  end

  a_release_own_thread :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & ~own_event) == '0);

  a_release_every_event :
  assert property (@(posedge clk) disable iff (!rst_n) (used & own_event & ~release_mask) == '0);

  preg_t [CKPTS-1:0][MAP_ENTRIES-1:0] map_prev;
  logic  [CKPTS-1:0]                  snap_hit_q;
  logic                               map_past;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_hit_q <= '0;
      map_past   <= 1'b0;
    end else begin
      snap_hit_q <= snap_hit;
      map_past   <= 1'b1;
    end
    map_prev <= map;
  end

  logic maps_kept;

  always_comb begin
    maps_kept = 1'b1;
    for (int c = 0; c < CKPTS; c++) begin
      if (map_past && !snap_hit_q[c] && map[c] != map_prev[c]) maps_kept = 1'b0;
    end
  end

  a_map_snapshot_only :
  assert property (@(posedge clk) disable iff (!rst_n) maps_kept);

  // ---------------------------------------------------------------------------
  // Occupancy and restore timing
  // ---------------------------------------------------------------------------
  a_occ_total :
  assert property (@(posedge clk) disable iff (!rst_n) occ_sum + int'(free_cnt) == CKPTS);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_cnt) + freeing == free_ids);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_occ
    a_occ_thread :
    assert property (@(posedge clk) disable iff (!rst_n) int'(occ[t]) == owned[t]);
  end

  a_restore_timing :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> rs_valid == $past(
      req_valid
  ) && (!rs_valid || rs_tid == $past(
      req_tid
  )));

endmodule
