// =============================================================================
// sf_regmap_chk.sv : mapped registers against the free-list state
// =============================================================================

module sf_regmap_chk
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // speculative alias tables, integer entries first
    input preg_t map[NUM_THREADS][MAP_ENTRIES],

    // registers in the mapped state, from the free-list checkers
    input logic [INT_PREGS-1:0] int_mapped,
    input logic [ FP_PREGS-1:0] fp_mapped,

    // thread state and recovery
    input thread_state_e [NUM_THREADS-1:0] state,
    input logic          [NUM_THREADS-1:0] init,
    input logic          [NUM_THREADS-1:0] hold
);

  localparam int FP_BASE = MAP_ENTRIES / 2;

  // ---------------------------------------------------------------------------
  // Tables that must be whole
  // ---------------------------------------------------------------------------
  // A table is skipped while its thread is offline or releasing, in the cycle
  // of an init and the one after, and while recovery holds the thread or held
  // it in the cycle before. In those cycles it can name killed or released
  // registers, and no pick reads it.
  logic [NUM_THREADS-1:0] hold_q;
  logic [NUM_THREADS-1:0] init_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
      init_q <= '0;
    end else begin
      hold_q <= hold;
      init_q <= init;
    end
  end

  logic [NUM_THREADS-1:0] whole;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      whole[t] = state[t] != TS_OFFLINE && state[t] != TS_RELEASING &&
                 !init[t] && !init_q[t] && !hold[t] && !hold_q[t];
    end
  end

  // ---------------------------------------------------------------------------
  // Every mapping is counted
  // ---------------------------------------------------------------------------
  // A register named by a whole table is in the mapped state. The free list
  // keeps no count for a register mapped once, so the state comes from the
  // free-list checker's own count. A register freed while a live mapping
  // still names it fails here even though the free list alone sees it in one
  // state.
  logic counted;
  int   bad_tid;
  int   bad_entry;

  always_comb begin
    counted   = 1'b1;
    bad_tid   = 0;
    bad_entry = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 1; e < MAP_ENTRIES; e++) begin
        int   preg;
        logic zero_count;
        preg = int'(map[t][e]);
        if (e < FP_BASE) zero_count = preg < INT_PREGS && !int_mapped[preg];
        else zero_count = preg < FP_PREGS && !fp_mapped[preg];
        if (whole[t] && preg != 0 && zero_count) begin
          counted   = 1'b0;
          bad_tid   = t;
          bad_entry = e;
        end
      end
    end
  end

  a_mapped_counted :
  assert property (@(posedge clk) disable iff (!rst_n) counted)
  else
    $error(
        "entry %0d of thread %0d names p%0d, whose count is zero",
        bad_entry,
        bad_tid,
        map[bad_tid][bad_entry]
    );

endmodule
