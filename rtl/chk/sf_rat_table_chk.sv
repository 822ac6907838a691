// =============================================================================
// sf_rat_table_chk.sv : alias-table thread isolation checks
// =============================================================================

module sf_rat_table_chk
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRY_W = $clog2(MAP_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // table state and next state
    input preg_t map_q[NUM_THREADS][MAP_ENTRIES],
    input preg_t map_d[NUM_THREADS][MAP_ENTRIES],

    // write sources
    input logic [      WIDTH-1:0]              wr_valid,
    input tid_t [      WIDTH-1:0]              wr_tid,
    input logic [      WIDTH-1:0][ENTRY_W-1:0] wr_entry,
    input logic [      WIDTH-1:0]              undo_valid,
    input tid_t                                undo_tid,
    input logic [      WIDTH-1:0][ENTRY_W-1:0] undo_entry,
    input logic                                rs_valid,
    input tid_t                                rs_tid,
    input logic [NUM_THREADS-1:0]              init
);

  // ---------------------------------------------------------------------------
  // Entries each thread may change
  // ---------------------------------------------------------------------------
  // A rename lane or undo lane names one entry of its own thread, while a
  // restore or an init names every entry of one thread. Any other change of
  // an entry is a write that leaked across threads or entries.
  logic [NUM_THREADS-1:0][MAP_ENTRIES-1:0] named;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      named[t] = (init[t] || (rs_valid && rs_tid == tid_t'(t))) ? '1 : '0;
      for (int k = 0; k < WIDTH; k++) begin
        if (wr_valid[k] && wr_tid[k] == tid_t'(t)) named[t][wr_entry[k]] = 1'b1;
        if (undo_valid[k] && undo_tid == tid_t'(t)) named[t][undo_entry[k]] = 1'b1;
      end
    end
  end

  logic isolated;
  int   bad_tid;
  int   bad_entry;

  always_comb begin
    isolated  = 1'b1;
    bad_tid   = 0;
    bad_entry = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < MAP_ENTRIES; e++) begin
        if (map_d[t][e] != map_q[t][e] && !named[t][e]) begin
          isolated  = 1'b0;
          bad_tid   = t;
          bad_entry = e;
        end
      end
    end
  end

  a_thread_isolation :
  assert property (@(posedge clk) disable iff (!rst_n) isolated)
  else $error("entry %0d of thread %0d changes with no write of its own", bad_entry, bad_tid);

  // ---------------------------------------------------------------------------
  // Zero register
  // ---------------------------------------------------------------------------
  logic zero_kept;

  always_comb begin
    zero_kept = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (map_q[t][0] != '0) zero_kept = 1'b0;
    end
  end

  a_x0_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) zero_kept);

endmodule
