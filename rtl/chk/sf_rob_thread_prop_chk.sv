// =============================================================================
// sf_rob_thread_prop_chk.sv : reorder buffer threads kept apart
// =============================================================================

module sf_rob_thread_prop_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int QUIET = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic      [      WIDTH-1:0]            ds_valid,
    input tid_t      [      WIDTH-1:0]            ds_tid,
    input seq_t      [      WIDTH-1:0]            ds_seq,
    input op_class_e [      WIDTH-1:0]            ds_cls,
    input areg_t     [      WIDTH-1:0]            ds_adst,
    input ptag_t     [      WIDTH-1:0]            ds_pdst,
    input brtag_t    [      WIDTH-1:0]            ds_br_tag,
    input rob_id_t   [      WIDTH-1:0]            ds_rob,
    input logic      [NUM_THREADS-1:0]            kill_valid,
    input seq_t      [NUM_THREADS-1:0]            kill_seq,
    input logic      [NUM_THREADS-1:0]            init,
    input logic      [NUM_THREADS-1:0]            hold,
    input logic      [NUM_THREADS-1:0]            release_req,
    input thread_state_e [NUM_THREADS-1:0]        state,
    input logic      [NUM_THREADS-1:0]            idle,
    input logic      [      WIDTH-1:0]            rt_valid,
    input retire_t   [      WIDTH-1:0]            rt,
    input cnt_t      [NUM_THREADS-1:0]            seg_occ,
    input logic      [NUM_THREADS-1:0][OFF_W:0]   tail_room,
    input cnt_t      [NUM_THREADS-1:0]            ld_occ,
    input cnt_t      [NUM_THREADS-1:0]            st_occ
);

  localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES;

  // ---------------------------------------------------------------------------
  // Shadow of the live entries
  // ---------------------------------------------------------------------------
  // Each entry keeps what dispatch wrote. An entry leaves on a kill or init
  // of its own thread, or when it retires.
  logic    [ENTRIES-1:0] live_q;
  tid_t    [ENTRIES-1:0] tid_q;
  seq_t    [ENTRIES-1:0] seq_q;
  areg_t   [ENTRIES-1:0] dst_q;
  preg_t   [ENTRIES-1:0] pdst_q;
  brtag_t  [ENTRIES-1:0] br_tag_q;
  logic    [ENTRIES-1:0] store_q;
  logic    [ENTRIES-1:0] load_q;

  logic    [ENTRIES-1:0] live_d;
  logic                  retire_ok;

  function automatic logic hit(tid_t t, seq_t s);
    return kill_valid[t] && seq_at_or_after(s, kill_seq[t]);
  endfunction

  logic [WIDTH-1:0] found;

  always_comb begin
    live_d    = live_q;
    retire_ok = 1'b1;
    found     = '0;

    // retired ops match a live entry of their own thread
    for (int i = 0; i < WIDTH; i++) begin
      if (rt_valid[i]) begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (live_q[e] && tid_q[e] == rt[i].tid && seq_q[e] == rt[i].seq) begin
            found[i]  = 1'b1;
            live_d[e] = 1'b0;
            if (rt[i].dst != dst_q[e] || rt[i].pdst != pdst_q[e] || rt[i].br_tag != br_tag_q[e] ||
                rt[i].store != store_q[e] || rt[i].load != load_q[e])
              retire_ok = 1'b0;
          end
        end
        if (!found[i]) retire_ok = 1'b0;
      end
    end

    // kills and init of the owning thread
    for (int e = 0; e < ENTRIES; e++) begin
      if (live_q[e] && (hit(tid_q[e], seq_q[e]) || init[tid_q[e]])) live_d[e] = 1'b0;
    end

    // dispatch, unless killed in its own cycle
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_valid[i] && !hit(ds_tid[i], ds_seq[i])) live_d[ds_rob[i]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= '0;
    else live_q <= live_d;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_valid[i]) begin
        tid_q[ds_rob[i]]    <= ds_tid[i];
        seq_q[ds_rob[i]]    <= ds_seq[i];
        dst_q[ds_rob[i]]    <= ds_adst[i];
        pdst_q[ds_rob[i]]   <= ds_pdst[i].preg;
        br_tag_q[ds_rob[i]] <= ds_br_tag[i];
        store_q[ds_rob[i]]  <= ds_cls[i] inside {OC_STORE, OC_STA, OC_STD, OC_AMO};
        load_q[ds_rob[i]]   <= ds_cls[i] inside {OC_LOAD, OC_AMO};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts of a quiet thread
  // ---------------------------------------------------------------------------
  // A thread that has been idle for QUIET cycles, with no dispatch, retire,
  // kill, hold, release, restart or change of state, keeps its counts,
  // whatever the others do. The window covers the register stages between an
  // event and the counts. The walker goes on releasing the killed entries of
  // a thread after its hold falls, which the ports do not show, so a thread
  // with ops left is not checked. A change of state counts because a parked
  // thread gives back its empty tail segment.
  logic [NUM_THREADS-1:0]            active;
  thread_state_e [NUM_THREADS-1:0]   state_q;
  logic [NUM_THREADS-1:0][QUIET-1:0] active_q;
  cnt_t [NUM_THREADS-1:0]            seg_occ_q;
  logic [NUM_THREADS-1:0][OFF_W:0]   tail_room_q;
  cnt_t [NUM_THREADS-1:0]            ld_occ_q;
  cnt_t [NUM_THREADS-1:0]            st_occ_q;
  logic                              counts_ok;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      active[t] = !idle[t] || kill_valid[t] || init[t] || hold[t] || release_req[t] ||
                  state[t] != state_q[t];
      for (int i = 0; i < WIDTH; i++) begin
        if (ds_valid[i] && ds_tid[i] == tid_t'(t)) active[t] = 1'b1;
        if (rt_valid[i] && rt[i].tid == tid_t'(t)) active[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) active_q <= '1;
    else begin
      for (int t = 0; t < NUM_THREADS; t++) active_q[t] <= {active_q[t][QUIET-2:0], active[t]};
    end
    state_q     <= state;
    seg_occ_q   <= seg_occ;
    tail_room_q <= tail_room;
    ld_occ_q    <= ld_occ;
    st_occ_q    <= st_occ;
  end

  always_comb begin
    counts_ok = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!active[t] && active_q[t] == '0) begin
        if (seg_occ[t] != seg_occ_q[t] || tail_room[t] != tail_room_q[t]) counts_ok = 1'b0;
        if (ld_occ[t] != ld_occ_q[t] || st_occ[t] != st_occ_q[t]) counts_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (retire_ok);
      assert (counts_ok);
    end
  end
`else
  a_retire_entry :
  assert property (@(posedge clk) disable iff (!rst_n) retire_ok)
  else $error("a retired op differs from what its own thread dispatched: %0p", rt);

  a_quiet_counts :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok)
  else $error("the counts of a quiet thread changed");
`endif

endmodule
