// =============================================================================
// sf_cfg_counters.sv : per-thread event and stall counters
// =============================================================================

module sf_cfg_counters
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   [NUM_THREADS-1:0][SLOT_W:0] renamed,
    input logic   [NUM_THREADS-1:0][SLOT_W:0] retired,
    input logic   [NUM_THREADS-1:0][REPLAY_W-1:0] replayed,
    input stall_e [NUM_THREADS-1:0]           stall,
    input logic   [NUM_THREADS-1:0]           ckpt_fallback,

    // counter index: 0 renamed, 1 retired, 2 replayed, 3 fallbacks,
    // 16 plus a stall code for that stall reason
    input  logic [ 1:0] rd_thread,
    input  logic [ 4:0] rd_index,
    output logic        rd_mapped,
    output logic [31:0] rd_value
);

  // verilog_format: off
  localparam int STALL_FIRST  = int'(STALL_EMPTY);
  localparam int STALL_LAST   = int'(STALL_STATE);
  localparam int C_RENAMED    = 0;
  localparam int C_RETIRED    = 1;
  localparam int C_REPLAYED   = 2;
  localparam int C_FALLBACK   = 3;
  localparam int C_STALL      = 4 - STALL_FIRST;
  localparam int NUM_COUNTERS = C_STALL + STALL_LAST + 1;
  // verilog_format: on

  // register index of each counter
  localparam int INDEX_STALL = 16;

  function automatic int index_of(int c);
    return (c >= C_STALL + STALL_FIRST) ? c - C_STALL + INDEX_STALL : c;
  endfunction

  // ---------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------
  // Events are registered once so the counter adds start from flops.
  logic   [NUM_THREADS-1:0][SLOT_W:0] renamed_q;
  logic   [NUM_THREADS-1:0][SLOT_W:0] retired_q;
  logic   [NUM_THREADS-1:0][REPLAY_W-1:0] replayed_q;
  stall_e [NUM_THREADS-1:0]           stall_q;
  logic   [NUM_THREADS-1:0]           fallback_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      renamed_q  <= '0;
      retired_q  <= '0;
      replayed_q <= '0;
      stall_q    <= {NUM_THREADS{STALL_NONE}};
      fallback_q <= '0;
    end else begin
      renamed_q  <= renamed;
      retired_q  <= retired;
      replayed_q <= replayed;
      stall_q    <= stall;
      fallback_q <= ckpt_fallback;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [NUM_THREADS-1:0][NUM_COUNTERS-1:0][31:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        count_q[t][C_RENAMED]  <= count_q[t][C_RENAMED] + 32'(renamed_q[t]);
        count_q[t][C_RETIRED]  <= count_q[t][C_RETIRED] + 32'(retired_q[t]);
        count_q[t][C_REPLAYED] <= count_q[t][C_REPLAYED] + 32'(replayed_q[t]);
        count_q[t][C_FALLBACK] <= count_q[t][C_FALLBACK] + 32'(fallback_q[t]);
        for (int s = STALL_FIRST; s <= STALL_LAST; s++) begin
          if (stall_q[t] == stall_e'(s)) begin
            count_q[t][C_STALL+s] <= count_q[t][C_STALL+s] + 32'd1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  always_comb begin
    rd_mapped = 1'b0;
    rd_value  = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (rd_thread == 2'(t) && rd_index == 5'(index_of(c))) begin
          rd_mapped = 1'b1;
          rd_value  = count_q[t][c];
        end
      end
    end
  end

endmodule
