// =============================================================================
// sf_rob_prop_chk.sv : retire order of each thread at the unit ports
// =============================================================================

module sf_rob_prop_chk
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic    [      WIDTH-1:0]    rt_valid,
    input retire_t [      WIDTH-1:0]    rt,
    input logic    [NUM_THREADS-1:0]    init,
    input logic    [NUM_THREADS-1:0]    kill_valid,
    input seq_t    [NUM_THREADS-1:0]    kill_seq
);

  // ---------------------------------------------------------------------------
  // Next sequence number to retire
  // ---------------------------------------------------------------------------
  // Kills renumber from the kill point and retire never passes it, so the
  // retired numbers of a thread run on without a gap from zero, which is
  // where a thread starts after reset and after it comes online.
  seq_t [NUM_THREADS-1:0] next_q;
  seq_t [NUM_THREADS-1:0] next_d;
  logic                   order_ok;
  logic                   prefix_ok;
  logic                   kill_ok;

  always_comb begin
    next_d    = next_q;
    order_ok  = 1'b1;
    prefix_ok = 1'b1;
    kill_ok   = 1'b1;
    for (int i = 0; i < WIDTH; i++) begin
      if (rt_valid[i]) begin
        if (rt[i].seq != next_d[rt[i].tid]) order_ok = 1'b0;
        if (kill_valid[rt[i].tid] && !seq_older(rt[i].seq, kill_seq[rt[i].tid])) kill_ok = 1'b0;
        next_d[rt[i].tid] = rt[i].seq + 1'b1;
      end
      if (i > 0 && rt_valid[i] && !rt_valid[i-1]) prefix_ok = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (init[t]) next_d[t] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) next_q <= '0;
    else next_q <= next_d;
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (order_ok);
      assert (prefix_ok);
      assert (kill_ok);
    end
  end
`else
  a_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("retire out of program order: %0p against next %0p", rt, next_q);

  a_retire_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) prefix_ok)
  else $error("retire lanes %b are not a prefix", rt_valid);

  a_retire_kill :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ok)
  else $error("an op retires at or after a kill point of its cycle");
`endif

endmodule
