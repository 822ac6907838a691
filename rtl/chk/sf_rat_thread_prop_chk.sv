// =============================================================================
// sf_rat_thread_prop_chk.sv : alias tables of one thread kept apart
// =============================================================================

module sf_rat_thread_prop_chk
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic   [      WIDTH-1:0]      ts_valid,
    input tid_t   [      WIDTH-1:0]      ts_tid,
    input seq_t   [      WIDTH-1:0]      ts_seq,
    input uop_t   [      WIDTH-1:0]      ts_uop,
    input logic   [NUM_THREADS-1:0]      kill_valid,
    input seq_t   [NUM_THREADS-1:0]      kill_seq,
    input logic   [NUM_THREADS-1:0]      init,
    input logic   [      WIDTH-1:0]      undo_valid,
    input tid_t                          undo_tid,
    input logic                          rs_valid,
    input tid_t                          rs_tid,
    input logic   [      WIDTH-1:0]      rn_valid,
    input tid_t   [      WIDTH-1:0]      rn_tid,
    input uop_t   [      WIDTH-1:0]      rn_uop,
    input psrc_t  [      WIDTH-1:0]      rn_dst,
    input preg_t                         map      [NUM_THREADS][MAP_ENTRIES]
);

  typedef logic [MAP_ENTRIES-1:0] mask_t;

  function automatic logic hit(tid_t t, seq_t s);
    return kill_valid[t] && seq_at_or_after(s, kill_seq[t]);
  endfunction

  function automatic logic writes(uop_t u);
    return uop_writes_int(u) || uop_writes_fp(u);
  endfunction

  function automatic int entry(uop_t u);
    return int'({u.dst.fp, u.dst.idx});
  endfunction

  // ---------------------------------------------------------------------------
  // RN2 group
  // ---------------------------------------------------------------------------
  // Every op of RN1 moves to RN2 in the next cycle unless a kill of its own
  // thread hits it on the way, and writes its thread's table in RN2 unless a
  // kill of its own thread hits it there.
  logic [WIDTH-1:0] rn2_valid_q;
  tid_t [WIDTH-1:0] rn2_tid_q;
  seq_t [WIDTH-1:0] rn2_seq_q;
  uop_t [WIDTH-1:0] rn2_uop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) rn2_valid_q <= '0;
    else begin
      for (int j = 0; j < WIDTH; j++) rn2_valid_q[j] <= ts_valid[j] && !hit(ts_tid[j], ts_seq[j]);
    end
    rn2_tid_q <= ts_tid;
    rn2_seq_q <= ts_seq;
    rn2_uop_q <= ts_uop;
  end

  // ---------------------------------------------------------------------------
  // Entries each thread may change this cycle
  // ---------------------------------------------------------------------------
  // Undo writes, a restore and an init belong to the recovery of their own
  // thread, which may then change any entry of its table.
  logic  [NUM_THREADS-1:0] own_recovery;
  mask_t [NUM_THREADS-1:0] may_change;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      own_recovery[t] = init[t] || (rs_valid && rs_tid == tid_t'(t)) ||
                        (undo_valid != '0 && undo_tid == tid_t'(t));
      may_change[t] = own_recovery[t] ? '1 : '0;
    end
    for (int j = 0; j < WIDTH; j++) begin
      if (rn2_valid_q[j] && !hit(rn2_tid_q[j], rn2_seq_q[j]) && writes(rn2_uop_q[j]))
        may_change[rn2_tid_q[j]][entry(rn2_uop_q[j])] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Table one cycle back
  // ---------------------------------------------------------------------------
  preg_t                   map_q       [NUM_THREADS][MAP_ENTRIES];
  mask_t [NUM_THREADS-1:0] may_change_q;
  logic  [NUM_THREADS-1:0] own_recovery_q;
  logic                    past_q;

  always_ff @(posedge clk) begin
    map_q          <= map;
    may_change_q   <= may_change;
    own_recovery_q <= own_recovery;
    if (!rst_n) past_q <= 1'b0;
    else past_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic kept_ok;
  logic written_ok;

  always_comb begin
    kept_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < MAP_ENTRIES; e++) begin
        if (!may_change_q[t][e] && map[t][e] != map_q[t][e]) kept_ok = 1'b0;
      end
    end
  end

  // The rename of a thread lands in its table whatever another thread does.
  // The mapping is read back in DS, where the op shows the register it wrote.
  always_comb begin
    written_ok = 1'b1;
    for (int j = 0; j < WIDTH; j++) begin
      logic later;
      later = 1'b0;
      for (int k = j + 1; k < WIDTH; k++) begin
        if (rn_valid[k] && rn_tid[k] == rn_tid[j] && writes(rn_uop[k]) &&
            entry(rn_uop[k]) == entry(rn_uop[j]))
          later = 1'b1;
      end
      if (rn_valid[j] && writes(rn_uop[j]) && !later && !own_recovery_q[rn_tid[j]] &&
          map[rn_tid[j]][entry(rn_uop[j])] != rn_dst[j].tag.preg)
        written_ok = 1'b0;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n && past_q) begin
      assert (kept_ok);
      assert (written_ok);
    end
  end
`else
  a_rat_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !past_q) kept_ok)
  else $error("an alias table entry changed without a rename or recovery of its own thread");

  a_rat_written :
  assert property (@(posedge clk) disable iff (!rst_n || !past_q) written_ok)
  else $error("a rename did not land in its own thread's alias table");
`endif

endmodule
