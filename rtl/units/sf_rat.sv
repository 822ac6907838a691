// =============================================================================
// sf_rat.sv : register rename, RN1 and RN2
// =============================================================================

module sf_rat
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          sf_ts_if.dst     ts,
          sf_rename_if.rat rename,
          sf_ckpt_if.rat   ckpt,
          sf_recov_if.rat  recov,
          sf_kill_if.dst   kill,
          sf_ctl_if.unit   ctl,
          sf_rn_if.rat     rn
);

  localparam int ENTRY_W = $clog2(MAP_ENTRIES);
  localparam int LOOKUPS = 4;
  localparam int LK_SRC1 = 0;
  localparam int LK_SRC2 = 1;
  localparam int LK_SRC3 = 2;
  localparam int LK_OLD = 3;
  localparam int SNAPS = 2;
  localparam int RC_MAX = 7;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W:0] rank_t;

  // one mapping lookup as it leaves RN1
  typedef struct packed {
    preg_t table_preg;
    logic  ahead_hit;
    slot_t ahead_slot;
    logic  group_hit;
    slot_t group_slot;
  } lookup_t;

  typedef struct packed {
    tid_t                  tid;
    seq_t                  seq;
    uop_t                  uop;
    logic                  move;
    logic                  zero;
    logic                  writes;
    logic                  dst_fp;
    entry_t                dst_entry;
    lookup_t [LOOKUPS-1:0] lookup;
  } rn2_op_t;

  function automatic entry_t areg_entry(logic fp, logic [AREG_W-1:0] idx);
    return {fp, idx};
  endfunction

  function automatic logic killed(tid_t tid, seq_t seq);
    return kill.valid[tid] && seq_at_or_after(seq, kill.seq[tid]);
  endfunction

  // ===========================================================================
  // RN1
  // ===========================================================================
  logic    [        WIDTH-1:0]              rn2_valid_q;
  rn2_op_t                                  rn2_q       [WIDTH];

  rn2_op_t                                  rn1_op      [WIDTH];
  lookup_t [        WIDTH-1:0][LOOKUPS-1:0] rn1_lookup;
  logic    [        WIDTH-1:0]              rn1_live;
  logic    [        WIDTH-1:0]              rn1_writes;
  logic    [        WIDTH-1:0][LOOKUPS-1:0] rn1_used;
  entry_t  [        WIDTH-1:0][LOOKUPS-1:0] rn1_entry;

  tid_t    [WIDTH*LOOKUPS-1:0]              rd_tid;
  entry_t  [WIDTH*LOOKUPS-1:0]              rd_entry;
  preg_t   [WIDTH*LOOKUPS-1:0]              rd_preg;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      rn1_writes[j] = uop_writes_int(ts.uop[j]) || uop_writes_fp(ts.uop[j]);

      rn1_entry[j][LK_SRC1] = areg_entry(ts.uop[j].src1.fp, ts.uop[j].src1.idx);
      rn1_entry[j][LK_SRC2] = areg_entry(ts.uop[j].src2.fp, ts.uop[j].src2.idx);
      rn1_entry[j][LK_SRC3] = areg_entry(ts.uop[j].src3.fp, ts.uop[j].src3.idx);
      rn1_entry[j][LK_OLD] = areg_entry(ts.uop[j].dst.fp, ts.uop[j].dst.idx);

      // x0 reads entry 0, which always holds p0
      rn1_used[j][LK_SRC1] = ts.uop[j].src1.valid && rn1_entry[j][LK_SRC1] != '0;
      rn1_used[j][LK_SRC2] = ts.uop[j].src2.valid && rn1_entry[j][LK_SRC2] != '0;
      rn1_used[j][LK_SRC3] = ts.uop[j].src3.valid && rn1_entry[j][LK_SRC3] != '0;
      rn1_used[j][LK_OLD] = rn1_writes[j];

      rn1_live[j] = ts.valid[j] && !killed(ts.tid[j], ts.seq[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Table reads
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      for (int k = 0; k < LOOKUPS; k++) begin
        rd_tid[j*LOOKUPS+k]   = ts.tid[j];
        rd_entry[j*LOOKUPS+k] = rn1_used[j][k] ? rn1_entry[j][k] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dependence check
  // ---------------------------------------------------------------------------
  // The group one cycle ahead writes the table only at the end of this cycle,
  // so its writers are matched here and their mappings picked up in RN2.
  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      for (int k = 0; k < LOOKUPS; k++) begin
        lookup_t lk;
        lk            = '0;
        lk.table_preg = rd_preg[j*LOOKUPS+k];

        for (int m = 0; m < WIDTH; m++) begin
          if (rn2_valid_q[m] && rn2_q[m].writes && rn2_q[m].tid == ts.tid[j] &&
              rn2_q[m].dst_entry == rn1_entry[j][k]) begin
            lk.ahead_hit  = 1'b1;
            lk.ahead_slot = slot_t'(m);
          end
        end

        for (int m = 0; m < j; m++) begin
          if (ts.valid[m] && rn1_writes[m] && ts.tid[m] == ts.tid[j] &&
              rn1_entry[m][LK_OLD] == rn1_entry[j][k]) begin
            lk.group_hit  = 1'b1;
            lk.group_slot = slot_t'(m);
          end
        end

        if (!rn1_used[j][k]) begin
          lk = '0;
        end
        rn1_lookup[j][k] = lk;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      rn1_op[j].tid       = ts.tid[j];
      rn1_op[j].seq       = ts.seq[j];
      rn1_op[j].uop       = ts.uop[j];
      rn1_op[j].writes    = rn1_writes[j];
      rn1_op[j].move      = uop_is_move(ts.uop[j]) && rn1_writes[j];
      rn1_op[j].zero      = uop_is_zero_idiom(ts.uop[j]);
      rn1_op[j].dst_fp    = ts.uop[j].dst.fp;
      rn1_op[j].dst_entry = rn1_entry[j][LK_OLD];
      rn1_op[j].lookup    = rn1_lookup[j];
    end
  end

  // ---------------------------------------------------------------------------
  // RN1 to RN2
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rn2_valid_q <= '0;
    end else begin
      rn2_valid_q <= rn1_live;
    end
  end

  always_ff @(posedge clk) begin
    rn2_q <= rn1_op;
  end

  // ===========================================================================
  // RN2
  // ===========================================================================
  logic  [WIDTH-1:0] ds_valid_q;
  preg_t [WIDTH-1:0] ds_dst_preg_q;

  logic  [WIDTH-1:0] rn2_live;
  preg_t             ext_preg      [WIDTH][LOOKUPS];
  preg_t             res_preg      [WIDTH][LOOKUPS];
  logic  [WIDTH-1:0] candidate;
  logic  [WIDTH-1:0] ext_candidate;
  logic  [WIDTH-1:0] elim;
  logic  [WIDTH-1:0] elim_inc;
  logic  [WIDTH-1:0] alloc;
  logic  [WIDTH-1:0] zero;
  preg_t [WIDTH-1:0] head_preg;
  preg_t [WIDTH-1:0] move_preg;
  preg_t [WIDTH-1:0] dst_preg;

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      rn2_live[j] = rn2_valid_q[j] && !killed(rn2_q[j].tid, rn2_q[j].seq);
      zero[j]     = rn2_live[j] && rn2_q[j].zero;
    end
  end

  // ---------------------------------------------------------------------------
  // Mappings from before this group
  // ---------------------------------------------------------------------------
  // The first source of the group in RN1 is resolved against the
  // destinations of this group and registered, so the count read of a move
  // source leaves from a flop. It carries the same mapping as the other
  // lookups, which take the group ahead from its DS register.
  preg_t [WIDTH-1:0] rn1_src1_preg;
  preg_t [WIDTH-1:0] rn2_src1_preg_q;

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      rn1_src1_preg[j] = rn1_lookup[j][LK_SRC1].ahead_hit ?
                         dst_preg[rn1_lookup[j][LK_SRC1].ahead_slot] :
                         rn1_lookup[j][LK_SRC1].table_preg;
    end
  end

  always_ff @(posedge clk) begin
    rn2_src1_preg_q <= rn1_src1_preg;
  end

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      for (int k = 0; k < LOOKUPS; k++) begin
        ext_preg[j][k] = rn2_q[j].lookup[k].ahead_hit ?
                         ds_dst_preg_q[rn2_q[j].lookup[k].ahead_slot] :
                         rn2_q[j].lookup[k].table_preg;
      end
      ext_preg[j][LK_SRC1] = rn2_src1_preg_q[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Move elimination
  // ---------------------------------------------------------------------------
  // A move whose source comes from an older move of the group runs as an
  // ordinary op, which keeps the count check free of a chain across slots.
  // Every older candidate on the same register is counted whether or not it
  // is eliminated, which gives the same answer because the first failure
  // stops every younger move on that register too. Killed candidates count
  // as well, which keeps the kill out of the count check. Threads share no
  // register but p0, so a killed match is of the same thread and the younger
  // move is killed with it. The elimination below is therefore only valid
  // for live slots. Increments leave for the
  // free list from a register in DS, so the counts read here still lack
  // those of the group ahead, and the check adds them.
  logic  [WIDTH-1:0] ds_inc_valid_q;
  ptag_t [WIDTH-1:0] ds_inc_tag_q;

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      candidate[j] = rn2_valid_q[j] && rn2_q[j].move;
      ext_candidate[j] = candidate[j] && !rn2_q[j].lookup[LK_SRC1].group_hit &&
                         ext_preg[j][LK_SRC1] != '0;
    end

    for (int j = 0; j < WIDTH; j++) begin
      logic  [WIDTH-1:0] older;
      logic  [WIDTH-1:0] ahead;
      logic  [      4:0] taken;
      logic  [      4:0] room;
      logic              fits;
      slot_t             producer;
      older = '0;
      for (int m = 0; m < j; m++) begin
        older[m] = ext_candidate[m] && rn2_q[m].dst_fp == rn2_q[j].dst_fp &&
                   ext_preg[m][LK_SRC1] == ext_preg[j][LK_SRC1];
      end
      for (int m = 0; m < WIDTH; m++) begin
        ahead[m] = ds_inc_valid_q[m] && ds_inc_tag_q[m].fp == rn2_q[j].dst_fp &&
                   ds_inc_tag_q[m].preg == ext_preg[j][LK_SRC1];
      end

      // The increments are summed from flops into the room left under the
      // limit, so the late count from the free list passes only a compare.
      // The free list reads the references beyond the first, hence the one
      // less of room.
      taken       = 5'($countones(older)) + 5'($countones(ahead));
      room        = (taken < 5'(RC_MAX - 1)) ? 5'(RC_MAX - 1) - taken : '0;
      fits        = 5'(rename.rc_extra[j]) < room;
      producer    = rn2_q[j].lookup[LK_SRC1].group_slot;

      elim[j]     = 1'b0;
      elim_inc[j] = 1'b0;
      if (candidate[j]) begin
        if (rn2_q[j].lookup[LK_SRC1].group_hit) begin
          elim[j]     = !rn2_q[producer].move;
          elim_inc[j] = !rn2_q[producer].move && !rn2_q[producer].zero;
        end else if (ext_preg[j][LK_SRC1] == '0) begin
          elim[j] = 1'b1;
        end else begin
          elim[j]     = fits;
          elim_inc[j] = fits;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation and resolution
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      alloc[j] = rn2_live[j] && rn2_q[j].writes && !rn2_q[j].zero && !elim[j];
    end
  end

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      logic  [WIDTH-1:0] same_file;
      rank_t             rank;
      same_file = '0;
      for (int m = 0; m < j; m++) begin
        same_file[m] = alloc[m] && rn2_q[m].dst_fp == rn2_q[j].dst_fp;
      end
      rank         = rank_t'($countones(same_file));
      head_preg[j] = rn2_q[j].dst_fp ? rename.fp_head[rank] : rename.int_head[rank];
    end
  end

  // An eliminated move's source is either from before the group or the new
  // register of an ordinary op of the group, never another move's result, so
  // no slot waits on the mapping of a lower slot.
  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      slot_t producer;
      producer = rn2_q[j].lookup[LK_SRC1].group_slot;
      if (!rn2_q[j].lookup[LK_SRC1].group_hit) begin
        move_preg[j] = ext_preg[j][LK_SRC1];
      end else if (rn2_q[producer].zero) begin
        move_preg[j] = '0;
      end else begin
        move_preg[j] = head_preg[producer];
      end

      if (rn2_q[j].zero) begin
        dst_preg[j] = '0;
      end else if (elim[j]) begin
        dst_preg[j] = move_preg[j];
      end else begin
        dst_preg[j] = head_preg[j];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      for (int k = 0; k < LOOKUPS; k++) begin
        res_preg[j][k] = rn2_q[j].lookup[k].group_hit ?
                         dst_preg[rn2_q[j].lookup[k].group_slot] : ext_preg[j][k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free list requests
  // ---------------------------------------------------------------------------
  // An increment goes out in DS even if its move is killed there, because
  // the walker will release the move's mapping like any other.
  logic  [WIDTH-1:0] inc_valid;
  ptag_t [WIDTH-1:0] inc_tag;

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      inc_valid[j] = elim_inc[j] && rn2_live[j];
      inc_tag[j]   = '{fp: rn2_q[j].dst_fp, preg: move_preg[j]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ds_inc_valid_q <= '0;
    end else begin
      ds_inc_valid_q <= inc_valid;
    end
  end

  always_ff @(posedge clk) begin
    ds_inc_tag_q <= inc_tag;
  end

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      rename.alloc_valid[j] = alloc[j];
      rename.alloc_fp[j]    = rn2_q[j].dst_fp;
      rename.alloc_tid[j]   = rn2_q[j].tid;
      rename.inc_valid[j]   = ds_inc_valid_q[j];
      rename.inc_tag[j]     = ds_inc_tag_q[j];
      rename.rc_tag[j]      = '{fp: rn2_q[j].uop.src1.fp, preg: ext_preg[j][LK_SRC1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Checkpoint snapshots
  // ---------------------------------------------------------------------------
  // Every branch that holds an id takes a snapshot port, killed or not, and
  // the snapshot leaves from a register in DS. A branch killed in RN2 is
  // dropped there against a registered copy of the kill, which keeps the
  // kill bus off the snapshot path. Its id is freed by the same kill.
  logic  [WIDTH-1:0]                  snap_take;
  logic  [WIDTH-1:0]                  snap_wr_valid;
  logic  [SNAPS-1:0]                  snap_valid;
  slot_t [SNAPS-1:0]                  snap_slot;
  tid_t  [SNAPS-1:0]                  snap_tid;
  logic  [SNAPS-1:0][      WIDTH-1:0] snap_lanes;
  preg_t [SNAPS-1:0][MAP_ENTRIES-1:0] snap_map;

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      snap_take[j]     = ckpt.rn2_valid[j] && rn2_valid_q[j];
      snap_wr_valid[j] = rn2_valid_q[j] && rn2_q[j].writes;
    end
  end

  always_comb begin
    snap_valid = '0;
    snap_slot  = '0;
    for (int j = WIDTH - 1; j >= 0; j--) begin
      if (snap_take[j]) begin
        snap_slot[1] = snap_slot[0];
        snap_slot[0] = slot_t'(j);
        snap_valid   = {snap_valid[0], 1'b1};
      end
    end

    for (int p = 0; p < SNAPS; p++) begin
      snap_tid[p] = rn2_q[snap_slot[p]].tid;
      for (int k = 0; k < WIDTH; k++) begin
        snap_lanes[p][k] = (slot_t'(k) <= snap_slot[p]) && rn2_q[k].tid == snap_tid[p];
      end
    end
  end

  logic     [NUM_THREADS-1:0]                  kill_valid_q;
  seq_t     [NUM_THREADS-1:0]                  kill_seq_q;
  logic     [      SNAPS-1:0]                  snap_valid_q;
  tid_t     [      SNAPS-1:0]                  snap_tid_q;
  seq_t     [      SNAPS-1:0]                  snap_seq_q;
  ckpt_id_t [      SNAPS-1:0]                  snap_id_q;
  preg_t    [      SNAPS-1:0][MAP_ENTRIES-1:0] snap_map_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_q <= '0;
      kill_seq_q   <= '0;
      snap_valid_q <= '0;
    end else begin
      kill_valid_q <= kill.valid;
      kill_seq_q   <= kill.seq;
      snap_valid_q <= snap_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < SNAPS; p++) begin
      snap_tid_q[p] <= snap_tid[p];
      snap_seq_q[p] <= rn2_q[snap_slot[p]].seq;
      snap_id_q[p]  <= ckpt.rn2_id[snap_slot[p]];
      snap_map_q[p] <= snap_map[p];
    end
  end

  always_comb begin
    for (int p = 0; p < SNAPS; p++) begin
      logic dropped;
      dropped = kill_valid_q[snap_tid_q[p]] &&
          seq_at_or_after(snap_seq_q[p], kill_seq_q[snap_tid_q[p]]);
      ckpt.snap_valid[p] = snap_valid_q[p] && !dropped;
      ckpt.snap_tid[p] = snap_tid_q[p];
      ckpt.snap_seq[p] = snap_seq_q[p];
      ckpt.snap_id[p] = snap_id_q[p];
      ckpt.snap_map[p] = snap_map_q[p];
    end
  end

  // ===========================================================================
  // Alias tables
  // ===========================================================================
  logic   [WIDTH-1:0] wr_valid;
  tid_t   [WIDTH-1:0] wr_tid;
  entry_t [WIDTH-1:0] wr_entry;
  logic   [WIDTH-1:0] undo_valid;
  entry_t [WIDTH-1:0] undo_entry;

  always_comb begin
    for (int j = 0; j < WIDTH; j++) begin
      wr_valid[j]   = rn2_live[j] && rn2_q[j].writes;
      wr_tid[j]     = rn2_q[j].tid;
      wr_entry[j]   = rn2_q[j].dst_entry;
      undo_entry[j] = areg_entry(recov.undo_areg[j].fp, recov.undo_areg[j].idx);
      undo_valid[j] = recov.undo_valid[j] && recov.undo_areg[j].valid && undo_entry[j] != '0;
    end
  end

  sf_rat_table #(
      .READS  (WIDTH * LOOKUPS),
      .SNAPS  (SNAPS),
      .ENTRY_W(ENTRY_W)
  ) u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_tid    (rd_tid),
      .rd_entry  (rd_entry),
      .rd_preg   (rd_preg),
      .wr_valid  (wr_valid),
      .wr_tid    (wr_tid),
      .wr_entry  (wr_entry),
      .wr_preg   (dst_preg),
      .snap_wr   (snap_wr_valid),
      .snap_tid  (snap_tid),
      .snap_lanes(snap_lanes),
      .snap_map  (snap_map),
      .undo_valid(undo_valid),
      .undo_tid  (recov.undo_tid),
      .undo_entry(undo_entry),
      .undo_preg (recov.undo_preg),
      .rs_valid  (ckpt.rs_valid),
      .rs_tid    (ckpt.rs_tid),
      .rs_map    (ckpt.rs_map),
      .init      (ctl.init)
  );

  // ===========================================================================
  // RN2 to DS
  // ===========================================================================
  tid_t  [WIDTH-1:0] ds_tid_q;
  seq_t  [WIDTH-1:0] ds_seq_q;
  uop_t  [WIDTH-1:0] ds_uop_q;
  psrc_t [WIDTH-1:0] ds_src1_q;
  psrc_t [WIDTH-1:0] ds_src2_q;
  psrc_t [WIDTH-1:0] ds_src3_q;
  psrc_t [WIDTH-1:0] ds_dst_q;
  preg_t [WIDTH-1:0] ds_old_q;
  logic  [WIDTH-1:0] ds_alloc_q;
  logic  [WIDTH-1:0] ds_elim_q;
  logic  [WIDTH-1:0] ds_zero_q;

  function automatic psrc_t source(logic valid, logic fp, preg_t preg);
    psrc_t s;
    s       = '0;
    s.valid = valid;
    if (valid) begin
      s.tag = '{fp: fp, preg: preg};
    end
    return s;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ds_valid_q <= '0;
      ds_alloc_q <= '0;
      ds_elim_q  <= '0;
      ds_zero_q  <= '0;
    end else begin
      ds_valid_q <= rn2_live;
      ds_alloc_q <= alloc;
      ds_elim_q  <= elim & rn2_live;
      ds_zero_q  <= zero;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < WIDTH; j++) begin
      ds_tid_q[j] <= rn2_q[j].tid;
      ds_seq_q[j] <= rn2_q[j].seq;
      ds_uop_q[j] <= rn2_q[j].uop;
      ds_src1_q[j] <= source(rn2_q[j].uop.src1.valid, rn2_q[j].uop.src1.fp, res_preg[j][LK_SRC1]);
      ds_src2_q[j] <= source(rn2_q[j].uop.src2.valid, rn2_q[j].uop.src2.fp, res_preg[j][LK_SRC2]);
      ds_src3_q[j] <= source(rn2_q[j].uop.src3.valid, rn2_q[j].uop.src3.fp, res_preg[j][LK_SRC3]);
      ds_dst_q[j] <= '{
          valid: rn2_q[j].writes,
          tag: '{fp: rn2_q[j].dst_fp, preg: rn2_q[j].writes ? dst_preg[j] : '0}
      };
      ds_dst_preg_q[j] <= dst_preg[j];
      ds_old_q[j] <= res_preg[j][LK_OLD];
    end
  end

  assign rn.valid = ds_valid_q;
  assign rn.tid   = ds_tid_q;
  assign rn.seq   = ds_seq_q;
  assign rn.uop   = ds_uop_q;
  assign rn.src1  = ds_src1_q;
  assign rn.src2  = ds_src2_q;
  assign rn.src3  = ds_src3_q;
  assign rn.dst   = ds_dst_q;
  assign rn.old   = ds_old_q;
  assign rn.alloc = ds_alloc_q;
  assign rn.elim  = ds_elim_q;
  assign rn.zero  = ds_zero_q;

endmodule
