// =============================================================================
// sf_cfg_limits.sv : shadow and live partitions with apply checks
// =============================================================================

module sf_cfg_limits
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // shadow writes
    input logic                        wr_valid,
    input logic [            1:0]      wr_thread,
    input logic                        wr_reserve,
    input logic [            3:0]      wr_res,
    input cnt_t                        wr_value,
    input logic                        wr_weight_valid,
    input logic [NUM_THREADS-1:0][3:0] wr_weight,
    input logic                        wr_starve_valid,
    input logic [            5:0]      wr_starve,
    input logic                        apply,

    // checks against the current mode, and per proposed mode
    input  logic [          2:0] mode,
    output logic [          4:0] apply_fail,
    output logic [NUM_THREADS:0] mode_reserve_fail,
    output logic [NUM_THREADS:0] mode_limit_fail,

    // register reads
    input  logic                        rd_live,
    input  logic [            1:0]      rd_thread,
    input  logic                        rd_reserve,
    input  logic [            3:0]      rd_res,
    output cnt_t                        rd_value,
    output logic [NUM_THREADS-1:0][3:0] shadow_weight,
    output logic [            5:0]      shadow_starve,

    // live values
    output cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] limit,
    output cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve,
    output logic [NUM_THREADS-1:0][        3:0] weight,
    output logic [            5:0]              starve_bound
);

  localparam int SUM_W = CNT_W + 3;

  // apply_fail bits
  // verilog_format: off
  localparam int FAIL_RESERVE_LIMIT = 0;
  localparam int FAIL_RESERVE_POOL  = 1;
  localparam int FAIL_FLOOR         = 2;
  localparam int FAIL_LIMIT_POOL    = 3;
  localparam int FAIL_RANGE         = 4;
  // verilog_format: on

  // A bound below the thread count cannot hold while every thread fills a
  // group in turn, so a write from 1 up to it is raised to it. Zero is kept
  // and refused at the apply.
  localparam logic [5:0] STARVE_FLOOR = 6'(NUM_THREADS);

  typedef logic [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Capacities and floors
  // ---------------------------------------------------------------------------
  function automatic cnt_t pool_of(int r);
    unique case (r)
      RES_ROB:  return cnt_t'(ROB_SEGS);
      RES_IREG: return cnt_t'(INT_SPEC_POOL);
      RES_FREG: return cnt_t'(FP_SPEC_POOL);
      RES_CKPT: return cnt_t'(CKPTS);
      RES_LDC:  return cnt_t'(LD_CREDITS);
      RES_STC:  return cnt_t'(ST_CREDITS);
      default:  return cnt_t'(Q_ENTRIES[r-RES_Q0]);
    endcase
  endfunction

  function automatic cnt_t floor_of(int r);
    unique case (r)
      RES_ROB:  return cnt_t'(2);
      RES_IREG: return cnt_t'(6);
      RES_FREG: return cnt_t'(6);
      RES_CKPT: return cnt_t'(0);
      default:  return cnt_t'(1);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] shadow_limit_q;
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] shadow_reserve_q;
  logic [NUM_THREADS-1:0][        3:0] shadow_weight_q;
  logic [            5:0]              shadow_starve_q;
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] limit_q;
  cnt_t [NUM_THREADS-1:0][NUM_RES-1:0] reserve_q;
  logic [NUM_THREADS-1:0][        3:0] weight_q;
  logic [            5:0]              starve_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int r = 0; r < NUM_RES; r++) begin
          shadow_limit_q[t][r]   <= pool_of(r);
          shadow_reserve_q[t][r] <= floor_of(r);
          limit_q[t][r]          <= pool_of(r);
          reserve_q[t][r]        <= floor_of(r);
        end
        shadow_weight_q[t] <= 4'd1;
        weight_q[t]        <= 4'd1;
      end
      shadow_starve_q <= 6'(STARVE_BOUND_RESET);
      starve_q        <= 6'(STARVE_BOUND_RESET);
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int r = 0; r < NUM_RES; r++) begin
          if (wr_valid && wr_thread == 2'(t) && wr_res == 4'(r)) begin
            if (wr_reserve) shadow_reserve_q[t][r] <= wr_value;
            else shadow_limit_q[t][r] <= wr_value;
          end
        end
      end
      if (wr_weight_valid) shadow_weight_q <= wr_weight;
      if (wr_starve_valid) begin
        shadow_starve_q <= (wr_starve != '0 && wr_starve < STARVE_FLOOR) ? STARVE_FLOOR : wr_starve;
      end
      if (apply) begin
        limit_q   <= shadow_limit_q;
        reserve_q <= shadow_reserve_q;
        weight_q  <= shadow_weight_q;
        starve_q  <= shadow_starve_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Apply checks
  // ---------------------------------------------------------------------------
  always_comb begin
    apply_fail = '0;
    for (int r = 0; r < NUM_RES; r++) begin
      sum_t reserve_sum;
      sum_t limit_sum;
      reserve_sum = '0;
      limit_sum   = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (shadow_reserve_q[t][r] > shadow_limit_q[t][r]) apply_fail[FAIL_RESERVE_LIMIT] = 1'b1;
        if (shadow_reserve_q[t][r] < floor_of(r)) apply_fail[FAIL_FLOOR] = 1'b1;
        if (shadow_limit_q[t][r] > pool_of(r)) apply_fail[FAIL_LIMIT_POOL] = 1'b1;
        if (3'(t) < mode) begin
          reserve_sum = reserve_sum + sum_t'(shadow_reserve_q[t][r]);
          limit_sum   = limit_sum + sum_t'(shadow_limit_q[t][r]);
        end
      end
      if (reserve_sum > sum_t'(pool_of(r))) apply_fail[FAIL_RESERVE_POOL] = 1'b1;
      if (limit_sum > sum_t'(pool_of(r))) apply_fail[FAIL_LIMIT_POOL] = 1'b1;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (shadow_weight_q[t] == '0) apply_fail[FAIL_RANGE] = 1'b1;
    end
    if (shadow_starve_q == '0 || shadow_starve_q > 6'(STARVE_BOUND_MAX)) begin
      apply_fail[FAIL_RANGE] = 1'b1;
    end
  end

  // Reserves and limits in force must still fit when a mode change brings
  // threads online. Bit m answers for mode m, and mode 0 never fits.
  always_comb begin
    sum_t reserve_sum[NUM_RES];
    sum_t limit_sum  [NUM_RES];
    mode_reserve_fail    = '0;
    mode_limit_fail      = '0;
    mode_reserve_fail[0] = 1'b1;
    for (int r = 0; r < NUM_RES; r++) begin
      reserve_sum[r] = '0;
      limit_sum[r]   = '0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        reserve_sum[r] = reserve_sum[r] + sum_t'(reserve_q[t][r]);
        limit_sum[r]   = limit_sum[r] + sum_t'(limit_q[t][r]);
        if (reserve_sum[r] > sum_t'(pool_of(r))) mode_reserve_fail[t+1] = 1'b1;
        if (limit_sum[r] > sum_t'(pool_of(r))) mode_limit_fail[t+1] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads and live outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    rd_value = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        if (rd_thread == 2'(t) && rd_res == 4'(r)) begin
          unique case ({
            rd_live, rd_reserve
          })
            2'b00:   rd_value = shadow_limit_q[t][r];
            2'b01:   rd_value = shadow_reserve_q[t][r];
            2'b10:   rd_value = limit_q[t][r];
            default: rd_value = reserve_q[t][r];
          endcase
        end
      end
    end
  end

  assign shadow_weight = shadow_weight_q;
  assign shadow_starve = shadow_starve_q;
  assign limit         = limit_q;
  assign reserve       = reserve_q;
  assign weight        = weight_q;
  assign starve_bound  = starve_q;

endmodule
