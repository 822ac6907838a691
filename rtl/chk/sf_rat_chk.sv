// =============================================================================
// sf_rat_chk.sv : rename handshake and mapping checks
// =============================================================================

module sf_rat_chk
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RN2
    input logic  [WIDTH-1:0]      rn2_live,
    input logic  [WIDTH-1:0]      wr_valid,
    input tid_t  [WIDTH-1:0]      wr_tid,
    input logic  [WIDTH-1:0]      rn2_marked,
    input logic  [WIDTH-1:0]      alloc_valid,
    input logic  [WIDTH-1:0]      alloc_fp,
    input logic  [ SLOT_W:0]      int_avail,
    input logic  [ SLOT_W:0]      fp_avail,
    input logic  [WIDTH-1:0]      inc_valid,
    input ptag_t [WIDTH-1:0]      inc_tag,
    input logic  [WIDTH-1:0]      ahead_valid,
    input ptag_t [WIDTH-1:0]      ahead_tag,
    input ptag_t [WIDTH-1:0]      rc_tag,
    input logic  [WIDTH-1:0][2:0] rc_extra,

    // snapshots
    input logic  [1:0]                  snap_valid,
    input tid_t  [1:0]                  snap_tid,
    input seq_t  [1:0]                  snap_seq,
    input preg_t [1:0][MAP_ENTRIES-1:0] snap_map,

    // table writes from outside rename
    input logic                   rs_valid,
    input tid_t                   rs_tid,
    input logic [      WIDTH-1:0] undo_valid,
    input tid_t                   undo_tid,
    input logic [NUM_THREADS-1:0] init,

    // kill bus
    input logic [NUM_THREADS-1:0] kill_valid,
    input seq_t [NUM_THREADS-1:0] kill_seq,

    // DS outputs
    input logic  [WIDTH-1:0] ds_valid,
    input tid_t  [WIDTH-1:0] ds_tid,
    input seq_t  [WIDTH-1:0] ds_seq,
    input uop_t  [WIDTH-1:0] ds_uop,
    input psrc_t [WIDTH-1:0] ds_src1,
    input psrc_t [WIDTH-1:0] ds_src2,
    input psrc_t [WIDTH-1:0] ds_src3,
    input psrc_t [WIDTH-1:0] ds_dst,
    input logic  [WIDTH-1:0] ds_alloc,
    input logic  [WIDTH-1:0] ds_elim,
    input logic  [WIDTH-1:0] ds_zero
);

  localparam int RC_MAX = 7;

  // ---------------------------------------------------------------------------
  // Free list requests
  // ---------------------------------------------------------------------------
  a_int_avail :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      alloc_valid & ~alloc_fp
  ) <= int'(int_avail));

  a_fp_avail :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      alloc_valid & alloc_fp
  ) <= int'(fp_avail));

  a_alloc_live :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_valid & ~wr_valid) == '0);

  a_inc_live :
  assert property (@(posedge clk) disable iff (!rst_n) (inc_valid & ~rn2_live) == '0);

  // An increment on a register read from before the group must keep its count
  // at seven or below with every lower increment of the cycle added, and the
  // increments of the group ahead, which reach the free list only in DS.
  logic incs_ok;

  always_comb begin
    incs_ok = 1'b1;
    for (int j = 0; j < WIDTH; j++) begin
      int total;
      total = int'(rc_extra[j]) + 1;
      for (int m = 0; m <= j; m++) begin
        if (inc_valid[m] && inc_tag[m] == inc_tag[j]) total++;
      end
      for (int m = 0; m < WIDTH; m++) begin
        if (ahead_valid[m] && ahead_tag[m] == inc_tag[j]) total++;
      end
      if (inc_valid[j] && inc_tag[j].preg == '0) incs_ok = 1'b0;
      if (inc_valid[j] && rc_tag[j] == inc_tag[j] && total > RC_MAX) incs_ok = 1'b0;
    end
  end

  a_inc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) incs_ok);

  // ---------------------------------------------------------------------------
  // Snapshots
  // ---------------------------------------------------------------------------
  a_marked_two :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(rn2_marked & rn2_live) <= 2);

  // Snapshots leave from a register in DS, so the count of live marked
  // branches in RN2 is carried one cycle to compare against them.
  logic [1:0] marked_live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_live_q <= '0;
    end else begin
      marked_live_q <= 2'($countones(rn2_marked & rn2_live));
    end
  end

  a_snap_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    &snap_valid |-> snap_tid[0] != snap_tid[1] || seq_older(
      snap_seq[0], snap_seq[1]
  ));

  a_snap_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      snap_valid
  ) == int'(marked_live_q));

  a_snap_x0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!snap_valid[0] || snap_map[0][0] == '0) && (!snap_valid[1] || snap_map[1][0] == '0));

  // ---------------------------------------------------------------------------
  // Table write sources
  // ---------------------------------------------------------------------------
  // Recovery holds a thread's picks while its table is rebuilt, so rename
  // never writes a thread in the cycle a restore, undo or init writes it.
  logic table_clash;

  always_comb begin
    table_clash = 1'b0;
    for (int j = 0; j < WIDTH; j++) begin
      if (wr_valid[j]) begin
        if (rs_valid && rs_tid == wr_tid[j]) table_clash = 1'b1;
        if (undo_valid != '0 && undo_tid == wr_tid[j]) table_clash = 1'b1;
        if (init[wr_tid[j]]) table_clash = 1'b1;
      end
    end
  end

  a_table_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !table_clash);

  // ---------------------------------------------------------------------------
  // DS outputs
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0] kill_valid_q;
  seq_t [NUM_THREADS-1:0] kill_seq_q;
  logic                   past_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_q <= '0;
      kill_seq_q   <= '0;
      past_valid   <= 1'b0;
    end else begin
      kill_valid_q <= kill_valid;
      kill_seq_q   <= kill_seq;
      past_valid   <= 1'b1;
    end
  end

  logic ds_ok;
  int   ds_bad_slot;

  function automatic logic x0_ok(areg_t a, psrc_t s);
    return !(a.valid && !a.fp && a.idx == '0) || (s.valid && s.tag == TAG_ZERO);
  endfunction

  always_comb begin
    ds_ok       = 1'b1;
    ds_bad_slot = 0;
    for (int j = WIDTH - 1; j >= 0; j--) begin
      logic bad;
      bad = 1'b0;
      if (ds_valid[j]) begin
        if (past_valid && kill_valid_q[ds_tid[j]] && seq_at_or_after(
                ds_seq[j], kill_seq_q[ds_tid[j]]
            )) begin
          bad = 1'b1;
        end
        if ($countones({ds_alloc[j], ds_elim[j], ds_zero[j]}) > 1) bad = 1'b1;
        if (!x0_ok(ds_uop[j].src1, ds_src1[j])) bad = 1'b1;
        if (!x0_ok(ds_uop[j].src2, ds_src2[j])) bad = 1'b1;
        if (!x0_ok(ds_uop[j].src3, ds_src3[j])) bad = 1'b1;
        if (ds_elim[j] && (!ds_dst[j].valid || ds_dst[j].tag != ds_src1[j].tag)) bad = 1'b1;
        if (ds_zero[j] && ds_dst[j].valid && ds_dst[j].tag.preg != '0) bad = 1'b1;
        if (ds_alloc[j] && (!ds_dst[j].valid || ds_dst[j].tag.preg == '0)) bad = 1'b1;
      end
      if (bad) begin
        ds_ok       = 1'b0;
        ds_bad_slot = j;
      end
    end
  end

  a_ds_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ds_ok)
  else $error("renamed op in DS slot %0d is inconsistent", ds_bad_slot);

endmodule
