// =============================================================================
// sf_ckpt_thread_prop_chk.sv : checkpoints of one thread kept apart
// =============================================================================

module sf_ckpt_thread_prop_chk
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic     [      WIDTH-1:0]                    ts_valid,
    input tid_t     [      WIDTH-1:0]                    ts_tid,
    input logic     [      WIDTH-1:0]                    ts_ckpt,
    input logic     [NUM_THREADS-1:0]                    kill_valid,
    input logic                                          req_valid,
    input tid_t                                          req_tid,
    input logic     [NUM_BR_PORTS-1:0]                   res_valid,
    input tid_t     [NUM_BR_PORTS-1:0]                   res_tid,
    input logic     [            1:0]                    snap_valid,
    input tid_t     [            1:0]                    snap_tid,
    input ckpt_id_t [            1:0]                    snap_id,
    input logic     [      CKPTS-1:0]                    used,
    input tid_t     [      CKPTS-1:0]                    owner,
    input seq_t     [      CKPTS-1:0]                    branch_seq,
    input preg_t    [      CKPTS-1:0][MAP_ENTRIES-1:0]   map,
    input cnt_t     [NUM_THREADS-1:0]                    occ
);

  // ---------------------------------------------------------------------------
  // Events of each thread
  // ---------------------------------------------------------------------------
  // A thread's own events are its kill, its restore request and the
  // resolutions of its branches. Its takes are checkpoint requests of its own
  // ops in RN1, and its writes the snapshots of its own branches.
  logic [NUM_THREADS-1:0] own_event;
  logic [NUM_THREADS-1:0] takes;
  logic [      CKPTS-1:0] own_write;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      own_event[t] = kill_valid[t] || (req_valid && req_tid == tid_t'(t));
      takes[t]     = 1'b0;
      for (int p = 0; p < NUM_BR_PORTS; p++) begin
        if (res_valid[p] && res_tid[p] == tid_t'(t)) own_event[t] = 1'b1;
      end
      for (int i = 0; i < WIDTH; i++) begin
        if (ts_valid[i] && ts_ckpt[i] && ts_tid[i] == tid_t'(t)) takes[t] = 1'b1;
      end
    end
    for (int c = 0; c < CKPTS; c++) begin
      own_write[c] = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (snap_valid[p] && snap_id[p] == ckpt_id_t'(c) && snap_tid[p] == owner[c])
          own_write[c] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State one cycle back
  // ---------------------------------------------------------------------------
  logic  [      CKPTS-1:0]                  used_q;
  tid_t  [      CKPTS-1:0]                  owner_q;
  seq_t  [      CKPTS-1:0]                  branch_seq_q;
  preg_t [      CKPTS-1:0][MAP_ENTRIES-1:0] map_q;
  cnt_t  [NUM_THREADS-1:0]                  occ_q;
  logic  [NUM_THREADS-1:0]                  own_event_q;
  logic  [NUM_THREADS-1:0]                  own_event_qq;
  logic  [NUM_THREADS-1:0]                  takes_q;
  logic  [      CKPTS-1:0]                  own_write_q;
  logic  [            1:0]                  past_q;

  always_ff @(posedge clk) begin
    used_q       <= used;
    owner_q      <= owner;
    branch_seq_q <= branch_seq;
    map_q        <= map;
    occ_q        <= occ;
    own_event_q  <= own_event;
    own_event_qq <= own_event_q;
    takes_q      <= takes;
    own_write_q  <= own_write;
    if (!rst_n) past_q <= '0;
    else past_q <= {past_q[0], 1'b1};
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A checkpoint held by a thread without an event of its own stays held,
  // with its branch and its table, except for the snapshot of its own branch.
  // A thread takes a checkpoint only with a request of its own, and its count
  // moves only with its own takes and the frees of its own events.
  logic kept_ok;
  logic taken_ok;
  logic count_ok;

  always_comb begin
    kept_ok  = 1'b1;
    taken_ok = 1'b1;
    count_ok = 1'b1;
    for (int c = 0; c < CKPTS; c++) begin
      if (used_q[c] && !own_event_q[owner_q[c]]) begin
        if (!used[c] || owner[c] != owner_q[c] || branch_seq[c] != branch_seq_q[c]) kept_ok = 1'b0;
        if (!own_write_q[c] && map[c] != map_q[c]) kept_ok = 1'b0;
      end
      if (used[c] && !(used_q[c] && owner_q[c] == owner[c]) && !takes_q[owner[c]]) taken_ok = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!takes_q[t] && !own_event_qq[t] && occ[t] != occ_q[t]) count_ok = 1'b0;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n && past_q[0]) begin
      assert (kept_ok);
      assert (taken_ok);
    end
    if (rst_n && past_q[1]) assert (count_ok);
  end
`else
  a_ckpt_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !past_q[0]) kept_ok)
  else $error("a checkpoint changed without an event or snapshot of its own thread");

  a_ckpt_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !past_q[0]) taken_ok)
  else $error("a thread took a checkpoint without a request of its own");

  a_ckpt_count :
  assert property (@(posedge clk) disable iff (!rst_n || !past_q[1]) count_ok)
  else $error("a thread's checkpoint count moved without a take or event of its own");
`endif

endmodule
