// =============================================================================
// tb_cfg.sv : configuration unit testbench
// =============================================================================

module tb_cfg;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int RANDOM_OPS = 4000;
  localparam int POLL_LIMIT = 3000;

  // register offsets and error bits, as the register map gives them
  localparam int A_ID = 'h000;
  localparam int A_VERSION = 'h004;
  localparam int A_MODE = 'h008;
  localparam int A_CTRL = 'h00C;
  localparam int A_DRAIN_BOUND = 'h010;
  localparam int A_STATUS = 'h014;
  localparam int A_ERROR = 'h018;
  localparam int A_IRQ_STATUS = 'h01C;
  localparam int A_IRQ_ENABLE = 'h020;
  localparam int A_THREAD_STATE = 'h024;
  localparam int A_APPLY = 'h028;
  localparam int A_FENCE = 'h02C;
  localparam int A_FENCE_STATE = 'h030;
  localparam int A_REPLAY_THRESH = 'h034;
  localparam int A_WEIGHT = 'h038;
  localparam int A_STARVE_BOUND = 'h03C;
  localparam int A_WEIGHT_LIVE = 'h040;
  localparam int A_STARVE_LIVE = 'h044;
  localparam int A_THREAD_REQ = 'h048;
  localparam int A_FREE_IREG = 'h04C;
  localparam int A_FREE_FREG = 'h050;
  localparam int A_SHADOW = 'h200;
  localparam int A_LIVE = 'h400;
  localparam int A_OCC = 'h600;
  localparam int A_COUNTER = 'h800;

  localparam int E_ADDR = 0;
  localparam int E_READ_ONLY = 1;
  localparam int E_MODE = 2;
  localparam int E_BUSY = 3;
  localparam int E_FENCE = 4;
  localparam int E_RESERVE_LIMIT = 5;
  localparam int E_RESERVE_POOL = 6;
  localparam int E_FLOOR = 7;
  localparam int E_LIMIT_POOL = 8;
  localparam int E_RANGE = 9;

  // ---------------------------------------------------------------------------
  // Unit and its environment
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  sf_ctl_if ctl ();
  sf_stat_if stat ();
  sf_thr_if thr ();

  logic [NUM_THREADS-1:0] park_req;
  logic [NUM_THREADS-1:0] park_ack;
  logic [NUM_THREADS-1:0] offline_req;
  logic [NUM_THREADS-1:0] offline_ack;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [           11:0] paddr;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   cfg_irq;

  sf_cfg u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl        (ctl.cfg),
      .stat       (stat.cfg),
      .thr        (thr.cfg),
      .park_req   (park_req),
      .park_ack   (park_ack),
      .offline_req(offline_req),
      .offline_ack(offline_ack),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .cfg_irq    (cfg_irq)
  );

  tb_cfg_model u_model (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .park_req     (park_req),
      .offline_req  (offline_req),
      .idle         (thr.idle),
      .flush_ack    (thr.flush_ack),
      .release_done (thr.release_done),
      .renamed      (stat.renamed),
      .retired      (stat.retired),
      .replayed     (stat.replayed),
      .stall        (stat.stall),
      .ckpt_fallback(stat.ckpt_fallback),
      .occ          (stat.occ),
      .int_free     (stat.int_free),
      .fp_free      (stat.fp_free),
      .port_busy    (stat.port_busy),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .cfg_irq      (cfg_irq),
      .park_ack     (park_ack),
      .offline_ack  (offline_ack),
      .state        (ctl.state),
      .init         (ctl.init),
      .weight       (ctl.weight),
      .starve_bound (ctl.starve_bound),
      .limit        (ctl.limit),
      .reserve      (ctl.reserve),
      .fence        (ctl.fence),
      .replay_thresh(ctl.replay_thresh),
      .flush_req    (thr.flush_req),
      .flush_report (thr.flush_report),
      .release_req  (thr.release_req)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reorder-buffer side of the thread handshakes
  // ---------------------------------------------------------------------------
  int inflight     [NUM_THREADS];
  int walk         [NUM_THREADS];
  int ack_timer    [NUM_THREADS];
  int release_timer[NUM_THREADS];
  bit stuck        [NUM_THREADS];
  bit ops_on;

  always @(negedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thr.flush_ack[t]    = 1'b0;
      thr.release_done[t] = 1'b0;
      if (!rst_n) begin
        inflight[t]      = 0;
        walk[t]          = 0;
        ack_timer[t]     = -1;
        release_timer[t] = -1;
      end else begin
        // ops enter while the thread renames and retire unless held
        if (ctl.state[t] == TS_ACTIVE && ops_on) inflight[t] += int'($urandom_range(2));
        if (!stuck[t] && inflight[t] > 0 && $urandom_range(2) == 0) inflight[t]--;

        // flush: acknowledged after a few cycles, then a walk empties the thread
        if (thr.flush_req[t]) begin
          if (ack_timer[t] < 0) begin
            ack_timer[t] = int'($urandom_range(1, 6));
          end else if (ack_timer[t] == 0) begin
            thr.flush_ack[t] = 1'b1;
            inflight[t]      = 0;
            walk[t]          = int'($urandom_range(12));
            ack_timer[t]     = -1;
          end else begin
            ack_timer[t]--;
          end
        end else begin
          ack_timer[t] = -1;
        end
        if (walk[t] > 0) walk[t]--;

        // committed registers go back in a few dozen cycles
        if (thr.release_req[t]) begin
          if (release_timer[t] < 0) begin
            release_timer[t] = int'($urandom_range(2, 30));
          end else if (release_timer[t] == 0) begin
            thr.release_done[t] = 1'b1;
            release_timer[t]    = -1;
          end else begin
            release_timer[t]--;
          end
        end else begin
          release_timer[t] = -1;
        end
      end
      thr.idle[t] = inflight[t] == 0 && walk[t] == 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Status events, with totals kept here for the counter test
  // ---------------------------------------------------------------------------
  bit              events_on;
  bit              port_busy_random;
  longint unsigned total            [NUM_THREADS][32];

  always @(negedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      stat.renamed[t]       = '0;
      stat.retired[t]       = '0;
      stat.replayed[t]      = '0;
      stat.stall[t]         = STALL_NONE;
      stat.ckpt_fallback[t] = 1'b0;
      if (rst_n && events_on) begin
        stat.renamed[t]       = (SLOT_W + 1)'($urandom_range(WIDTH));
        stat.retired[t]       = (SLOT_W + 1)'($urandom_range(WIDTH));
        stat.replayed[t]      = REPLAY_W'($urandom_range(NUM_PORTS + NUM_LD_PORTS));
        stat.stall[t]         = stall_e'($urandom_range(int'(STALL_STATE)));
        stat.ckpt_fallback[t] = 1'($urandom_range(1));
        total[t][0] += 64'(stat.renamed[t]);
        total[t][1] += 64'(stat.retired[t]);
        total[t][2] += 64'(stat.replayed[t]);
        total[t][3] += 64'(stat.ckpt_fallback[t]);
        if (stat.stall[t] != STALL_NONE) total[t][16+int'(stat.stall[t])] += 1;
      end
    end
    if (port_busy_random) stat.port_busy = NUM_PORTS'($urandom);
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  int errors;
  int waits_seen;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endtask

  // One transfer starting at the next falling edge. The bus is left in its
  // access phase, so the caller either starts the next transfer at once or
  // calls apb_idle.
  task automatic apb(input bit write, input int addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(addr);
    pwdata  = write ? data : '0;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      waits++;
      if (waits > 4) begin
        fail($sformatf("no pready at 0x%03x", addr));
        break;
      end
    end
    waits_seen = waits;
    rdata      = prdata;
    err        = pslverr;
  endtask

  task automatic apb_idle();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input int addr, input logic [31:0] data, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    apb_idle();
    if (err != expect_err)
      fail($sformatf("write 0x%08x to 0x%03x: pslverr %b, expected %b", data, addr, err, expect_err
           ));
    if (waits_seen != 0) fail($sformatf("write to 0x%03x took %0d wait states", addr, waits_seen));
  endtask

  task automatic rd(input int addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    apb_idle();
    if (err != expect_err)
      fail($sformatf("read of 0x%03x: pslverr %b, expected %b", addr, err, expect_err));
    if (waits_seen != 0) fail($sformatf("read of 0x%03x took %0d wait states", addr, waits_seen));
  endtask

  // Even shares of every pool, so that every mode passes its limit check
  task automatic share_limits();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) wr(limit_addr(t, r, 1'b0), 32'(pool(r) / NUM_THREADS));
    end
    wr(A_APPLY, 32'd1);
    wr(A_IRQ_STATUS, 32'd1);
  endtask

  task automatic expect_reg(input int addr, input logic [31:0] value);
    logic [31:0] data;
    rd(addr, data);
    if (data !== value) fail($sformatf("0x%03x reads 0x%08x, expected 0x%08x", addr, data, value));
  endtask

  // the error bits set since the last clear, then cleared
  task automatic expect_errors(input logic [31:0] bits);
    expect_reg(A_ERROR, bits);
    wr(A_ERROR, 32'hFFFF_FFFF);
  endtask

  task automatic wait_not_busy();
    logic [31:0] status;
    for (int i = 0; i < POLL_LIMIT; i++) begin
      rd(A_STATUS, status);
      if (status[0] == 1'b0) return;
    end
    fail("change still in progress after the poll limit");
  endtask

  // ---------------------------------------------------------------------------
  // Expected values from the register map
  // ---------------------------------------------------------------------------
  function automatic int pool(int r);
    case (r)
      RES_ROB:  return ROB_SEGS;
      RES_IREG: return INT_SPEC_POOL;
      RES_FREG: return FP_SPEC_POOL;
      RES_CKPT: return CKPTS;
      RES_LDC:  return LD_CREDITS;
      RES_STC:  return ST_CREDITS;
      default:  return Q_ENTRIES[r-RES_Q0];
    endcase
  endfunction

  function automatic int floor_value(int r);
    case (r)
      RES_ROB:  return 2;
      RES_IREG: return 6;
      RES_FREG: return 6;
      RES_CKPT: return 0;
      default:  return 1;
    endcase
  endfunction

  function automatic int limit_addr(int t, int r, bit reserve, bit live = 1'b0);
    return (live ? A_LIVE : A_SHADOW) + t * 'h80 + (reserve ? 'h40 : 0) + r * 4;
  endfunction

  function automatic logic [31:0] weights(int value);
    logic [31:0] packed_weights;
    packed_weights = '0;
    for (int t = 0; t < NUM_THREADS; t++) packed_weights[4*t+:4] = 4'(value);
    return packed_weights;
  endfunction

  function automatic int first_fenceable();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (PORT_SIBLING[p] >= 0 && (PORT_CLASSES[p] & ~PORT_CLASSES[PORT_SIBLING[p]]) == '0)
        return p;
    end
    return -1;
  endfunction

  function automatic int lone_port();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (PORT_SIBLING[p] < 0) return p;
    end
    return -1;
  endfunction

  function automatic int partial_port();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (PORT_SIBLING[p] >= 0 && (PORT_CLASSES[p] & ~PORT_CLASSES[PORT_SIBLING[p]]) != '0)
        return p;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------
  task automatic reset_unit(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic test_reset_values();
    logic [31:0] version;
    version = {7'd0, EDGE_BUILD, 8'(NUM_PORTS), 8'(CKPTS), 4'(WIDTH), 4'(NUM_THREADS)};
    expect_reg(A_ID, 32'h5346_534D);
    expect_reg(A_VERSION, version);
    expect_reg(A_MODE, 32'd1);
    expect_reg(A_CTRL, 32'd0);
    expect_reg(A_DRAIN_BOUND, 32'd1024);
    expect_reg(A_STATUS, 32'd0);
    expect_reg(A_ERROR, 32'd0);
    expect_reg(A_IRQ_STATUS, 32'd0);
    expect_reg(A_IRQ_ENABLE, 32'd0);
    expect_reg(A_THREAD_STATE, 32'(TS_ACTIVE));
    expect_reg(A_APPLY, 32'd0);
    expect_reg(A_FENCE, 32'd0);
    expect_reg(A_REPLAY_THRESH, 32'd64);
    expect_reg(A_WEIGHT, weights(1));
    expect_reg(A_STARVE_BOUND, 32'd16);
    expect_reg(A_WEIGHT_LIVE, weights(1));
    expect_reg(A_STARVE_LIVE, 32'd16);
    expect_reg(A_THREAD_REQ, 32'd0);
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        expect_reg(limit_addr(t, r, 1'b0), 32'(pool(r)));
        expect_reg(limit_addr(t, r, 1'b1), 32'(floor_value(r)));
        expect_reg(limit_addr(t, r, 1'b0, 1'b1), 32'(pool(r)));
        expect_reg(limit_addr(t, r, 1'b1, 1'b1), 32'(floor_value(r)));
      end
    end
  endtask

  task automatic test_first_cycle_access();
    logic [31:0] data;
    bit          err;

    // setup phase in the first cycle after reset
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'(A_ID);
    rst_n   = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    if (!pready || prdata !== 32'h5346_534D || pslverr)
      fail("access in the first cycle after reset");
    apb_idle();

    // setup phase inside reset, access in the first cycle after it
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = 12'(A_MODE);
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    if (pready) fail("a transfer set up in reset completed with no wait state");
    @(negedge clk);
    if (!pready || prdata !== 32'd1 || pslverr)
      fail("a transfer set up in reset did not complete after one wait state");
    apb_idle();

    // setup phase in the last cycle before reset, access in the first reset cycle
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'(A_ID);
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #1;
    if (pready || pslverr) fail("APB response in the first reset cycle");
    @(negedge clk);
    apb_idle();
    rst_n = 1'b1;

    // back-to-back transfers
    apb(1'b0, A_ID, '0, 4'h0, data, err);
    apb(1'b0, A_MODE, '0, 4'h0, data, err);
    if (data !== 32'd1 || waits_seen != 0) fail("back-to-back read");
    apb_idle();
  endtask

  task automatic test_address_errors();
    int          unmapped  [$];
    int          read_only [$];
    logic [31:0] old_value;
    logic [31:0] new_value;

    unmapped = '{
        'h001,
        'h00A,
        'h054,
        'h0FC,
        'h100,
        'h1FC,
        'h200 + 4 * NUM_RES,
        'h240 + 'h3C,
        'h640,
        'h600 + 4 * NUM_RES,
        'h810,
        'h83C,
        'h874,
        'h87C,
        'hA00,
        'hC04,
        'hFFC
    };
    if (NUM_THREADS < 4) unmapped.push_back('h300);
    if (NUM_THREADS < 4) unmapped.push_back('h980);
    foreach (unmapped[i]) begin
      rd(unmapped[i], old_value, 1'b1);
      if (old_value !== '0) fail($sformatf("unmapped 0x%03x reads 0x%08x", unmapped[i], old_value));
      wr(unmapped[i], 32'h1, 1'b1);
    end
    expect_errors(32'(1 << E_ADDR));

    read_only = '{
        A_ID,
        A_VERSION,
        A_STATUS,
        A_THREAD_STATE,
        A_FENCE_STATE,
        A_WEIGHT_LIVE,
        A_STARVE_LIVE,
        A_THREAD_REQ,
        A_FREE_IREG,
        A_FREE_FREG,
        limit_addr(0, RES_IREG, 1'b0, 1'b1),
        limit_addr(NUM_THREADS - 1, RES_ROB, 1'b1, 1'b1),
        A_OCC,
        A_OCC + 'h80 + 4,
        A_COUNTER,
        A_COUNTER + 'h44,
        A_COUNTER + 'h70
    };
    foreach (read_only[i]) begin
      rd(read_only[i], old_value);
      wr(read_only[i], ~old_value, 1'b1);
      rd(read_only[i], new_value);
      if (read_only[i] < 'h600 && new_value !== old_value)
        fail($sformatf("read-only 0x%03x changed", read_only[i]));
    end
    expect_errors(32'(1 << E_READ_ONLY));
    expect_reg(A_ERROR, 32'd0);
  endtask

  task automatic test_strobes();
    logic [31:0] rdata;
    bit          err;
    apb(1'b1, A_DRAIN_BOUND, 32'h1234_5678, 4'b0001, rdata, err);
    apb_idle();
    expect_reg(A_DRAIN_BOUND, 32'h0000_0478);
    apb(1'b1, A_DRAIN_BOUND, 32'h0000_AB00, 4'b0010, rdata, err);
    apb_idle();
    expect_reg(A_DRAIN_BOUND, 32'h0000_AB78);
    wr(A_DRAIN_BOUND, 32'd1024);

    // an apply written without its byte lane is no apply
    wr(limit_addr(0, RES_ROB, 1'b0), 32'd30);
    apb(1'b1, A_APPLY, 32'h1, 4'b0010, rdata, err);
    apb_idle();
    expect_reg(limit_addr(0, RES_ROB, 1'b0, 1'b1), 32'(ROB_SEGS));
    wr(limit_addr(0, RES_ROB, 1'b0), 32'(ROB_SEGS));
  endtask

  task automatic test_interrupt();
    wr(A_IRQ_ENABLE, 32'd2);
    repeat (3) @(negedge clk);
    if (cfg_irq) fail("interrupt with no event");
    wr(A_MODE, 32'd5, 1'b1);
    repeat (2) @(negedge clk);
    if (!cfg_irq) fail("no interrupt for a recorded error");
    expect_reg(A_IRQ_STATUS, 32'd2);
    expect_errors(32'(1 << E_MODE));
    repeat (2) @(negedge clk);
    if (cfg_irq) fail("interrupt still up after the error was cleared");

    wr(A_IRQ_ENABLE, 32'd1);
    wr(A_MODE, 32'd1);
    wait_not_busy();
    repeat (2) @(negedge clk);
    if (!cfg_irq) fail("no interrupt for a completed change");
    expect_reg(A_IRQ_STATUS, 32'd1);
    wr(A_IRQ_STATUS, 32'd1);
    repeat (2) @(negedge clk);
    if (cfg_irq) fail("interrupt still up after done was cleared");
    wr(A_IRQ_ENABLE, 32'd0);
  endtask

  task automatic expect_states(input thread_state_e s0, input thread_state_e rest);
    logic [31:0] value;
    value = 32'(s0);
    for (int t = 1; t < NUM_THREADS; t++) value[4*t+:4] = 4'(rest);
    expect_reg(A_THREAD_STATE, value);
  endtask

  task automatic test_modes();
    logic [31:0] rdata;
    bit          err;

    // unsupported values
    for (int m = 0; m < 8; m++) begin
      if (m == 1 || m == 2 || (m == 4 && NUM_THREADS == 4)) continue;
      wr(A_MODE, 32'(m), 1'b1);
    end
    wr(A_MODE, 32'h0000_0101, 1'b1);
    expect_errors(32'(1 << E_MODE));
    expect_reg(A_MODE, 32'd1);

    // all threads online
    wr(A_MODE, 32'(NUM_THREADS));
    wait_not_busy();
    expect_states(TS_ACTIVE, TS_ACTIVE);

    // back down to one, with a second change refused while it runs
    apb(1'b1, A_MODE, 32'd1, 4'hF, rdata, err);
    apb(1'b1, A_MODE, 32'd2, 4'hF, rdata, err);
    apb_idle();
    if (!err) fail("a second change was accepted while the first was in progress");
    expect_reg(A_STATUS, 32'b011);
    wr(A_FENCE, 32'd0, 1'b1);
    wr(A_APPLY, 32'd1, 1'b1);
    wait_not_busy();
    expect_states(TS_ACTIVE, TS_OFFLINE);
    expect_errors(32'(1 << E_BUSY));
    expect_reg(A_MODE, 32'd1);

    // a mode change while the thread has ops that never retire by itself
    wr(A_MODE, 32'd2);
    wait_not_busy();
    wr(A_DRAIN_BOUND, 32'd40);
    stuck[1] = 1'b1;
    repeat (20) @(negedge clk);
    wr(A_MODE, 32'd1);
    wait_not_busy();
    stuck[1] = 1'b0;
    expect_states(TS_ACTIVE, TS_OFFLINE);
    wr(A_DRAIN_BOUND, 32'd1024);
  endtask

  // cycles from the first STOPPING cycle to the flush request
  task automatic measure_drain(input int t, input int bound);
    int start;
    int now;
    now   = 0;
    start = -1;
    for (int i = 0; i < bound + 100; i++) begin
      @(negedge clk);
      if (ctl.state[t] == TS_STOPPING && start < 0) start = i;
      if (thr.flush_req[t]) begin
        now = i;
        break;
      end
    end
    if (start < 0 || now - start != bound) begin
      fail($sformatf("flush requested %0d cycles into STOPPING, drain bound %0d", now - start, bound
           ));
    end
  endtask

  task automatic test_thread_pins();
    int waited;

    // park thread 0 with its ops held, so the drain bound ends the drain
    wr(A_DRAIN_BOUND, 32'd25);
    stuck[0] = 1'b1;
    repeat (10) @(negedge clk);
    park_req[0] = 1'b1;
    measure_drain(0, 25);
    if (!thr.flush_report[0]) fail("a park flush did not ask for the trap report");
    stuck[0] = 1'b0;
    waited   = 0;
    while (!park_ack[0] && waited < POLL_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!park_ack[0]) fail("park not acknowledged");
    expect_states(TS_PARKED, TS_OFFLINE);
    park_req[0] = 1'b0;
    repeat (4) @(negedge clk);
    if (park_ack[0]) fail("park acknowledge still up after the request dropped");
    expect_states(TS_ACTIVE, TS_OFFLINE);

    // take thread 1 offline by request, in flush mode
    wr(A_MODE, 32'd2);
    wait_not_busy();
    wr(A_CTRL, 32'd1);
    repeat (10) @(negedge clk);
    offline_req[1] = 1'b1;
    waited = 0;
    while (!offline_ack[1] && waited < POLL_LIMIT) begin
      @(negedge clk);
      if (thr.flush_req[1] && thr.flush_report[1]) fail("an offline flush asked for a trap report");
      waited++;
    end
    if (!offline_ack[1]) fail("offline not acknowledged");
    if (ctl.state[1] != TS_OFFLINE) fail("thread 1 not offline");

    // back online with park requested, parked without an active cycle
    park_req[1] = 1'b1;
    repeat (4) @(negedge clk);
    offline_req[1] = 1'b0;
    waited         = 0;
    while (!park_ack[1] && waited < POLL_LIMIT) begin
      @(negedge clk);
      if (ctl.state[1] == TS_ACTIVE) fail("thread 1 active between OFFLINE and PARKED");
      waited++;
    end
    if (ctl.state[1] != TS_PARKED || offline_ack[1]) fail("thread 1 not parked after coming online");
    repeat (4) @(negedge clk);
    if (ctl.state[1] != TS_PARKED) fail("thread 1 left PARKED with park requested");
    park_req[1] = 1'b0;
    repeat (4) @(negedge clk);
    if (ctl.state[1] != TS_ACTIVE || offline_ack[1]) fail("thread 1 did not come back online");

    // park and offline together, then the mode drops under a parked thread
    park_req[1] = 1'b1;
    repeat (200) @(negedge clk);
    if (!park_ack[1]) fail("thread 1 not parked in flush mode");
    wr(A_MODE, 32'd1);
    wait_not_busy();
    if (ctl.state[1] != TS_OFFLINE || park_ack[1])
      fail("parked thread 1 not taken offline by the mode");
    park_req[1] = 1'b0;
    wr(A_CTRL, 32'd0);
    wr(A_DRAIN_BOUND, 32'd1024);
  endtask

  task automatic test_limits();
    int r_reg;
    r_reg = RES_IREG;

    // a limit takes effect only on apply
    wr(A_IRQ_STATUS, 32'd1);
    expect_reg(A_IRQ_STATUS, 32'd0);
    wr(limit_addr(0, r_reg, 1'b0), 32'd100);
    expect_reg(limit_addr(0, r_reg, 1'b0), 32'd100);
    expect_reg(limit_addr(0, r_reg, 1'b0, 1'b1), 32'(pool(r_reg) / NUM_THREADS));
    wr(A_WEIGHT, weights(3));
    wr(A_STARVE_BOUND, 32'd20);
    wr(A_APPLY, 32'd1);
    expect_reg(limit_addr(0, r_reg, 1'b0, 1'b1), 32'd100);
    expect_reg(A_WEIGHT_LIVE, weights(3));
    expect_reg(A_STARVE_LIVE, 32'd20);
    expect_reg(A_IRQ_STATUS, 32'd1);
    wr(A_IRQ_STATUS, 32'd1);

    // each check on its own
    wr(limit_addr(0, r_reg, 1'b1), 32'd101);
    wr(A_APPLY, 32'd1, 1'b1);
    expect_errors(32'(1 << E_RESERVE_LIMIT));
    wr(limit_addr(0, r_reg, 1'b1), 32'd5);
    wr(A_APPLY, 32'd1, 1'b1);
    expect_errors(32'(1 << E_FLOOR));
    wr(limit_addr(0, r_reg, 1'b1), 32'd6);
    wr(limit_addr(1, RES_ROB, 1'b0), 32'(ROB_SEGS + 1));
    wr(A_APPLY, 32'd1, 1'b1);
    expect_errors(32'(1 << E_LIMIT_POOL));
    wr(limit_addr(1, RES_ROB, 1'b0), 32'(ROB_SEGS / NUM_THREADS));
    wr(A_WEIGHT, 32'd0);
    wr(A_APPLY, 32'd1, 1'b1);
    expect_errors(32'(1 << E_RANGE));
    wr(A_WEIGHT, weights(1));
    wr(A_STARVE_BOUND, 32'd33);
    wr(A_APPLY, 32'd1, 1'b1);
    wr(A_STARVE_BOUND, 32'd0);
    wr(A_APPLY, 32'd1, 1'b1);
    expect_errors(32'(1 << E_RANGE));
    wr(A_STARVE_BOUND, 32'd32);
    wr(A_APPLY, 32'd0);
    expect_reg(A_STARVE_LIVE, 32'd20);
    wr(A_APPLY, 32'd1);
    expect_reg(A_STARVE_LIVE, 32'd32);

    // a bound below the thread count is raised at the write
    wr(A_STARVE_BOUND, 32'd1);
    expect_reg(A_STARVE_BOUND, 32'(NUM_THREADS));
    wr(A_STARVE_BOUND, 32'(NUM_THREADS - 1));
    expect_reg(A_STARVE_BOUND, 32'(NUM_THREADS));
    wr(A_APPLY, 32'd1);
    expect_reg(A_STARVE_LIVE, 32'(NUM_THREADS));
    wr(A_STARVE_BOUND, 32'(NUM_THREADS + 1));
    expect_reg(A_STARVE_BOUND, 32'(NUM_THREADS + 1));
    wr(A_STARVE_BOUND, 32'd32);
    wr(A_APPLY, 32'd1);
    expect_reg(A_STARVE_LIVE, 32'd32);

    // a reserve that fits one thread refuses the mode that adds another
    wr(limit_addr(0, r_reg, 1'b0), 32'(pool(r_reg)));
    wr(limit_addr(0, r_reg, 1'b1), 32'(pool(r_reg) - 3));
    wr(A_APPLY, 32'd1);
    wr(A_MODE, 32'd2, 1'b1);
    expect_errors(32'((1 << E_RESERVE_POOL) | (1 << E_LIMIT_POOL)));
    expect_reg(A_MODE, 32'd1);

    // so does a limit in force that fills the pool alone
    wr(limit_addr(0, r_reg, 1'b1), 32'd6);
    wr(A_APPLY, 32'd1);
    wr(A_MODE, 32'd2, 1'b1);
    expect_errors(32'(1 << E_LIMIT_POOL));
    expect_reg(A_MODE, 32'd1);

    // in mode two the limits of both threads must fit the pool
    wr(limit_addr(0, r_reg, 1'b0), 32'(pool(r_reg) / NUM_THREADS));
    wr(A_APPLY, 32'd1);
    wr(A_MODE, 32'd2);
    wait_not_busy();
    wr(limit_addr(0, r_reg, 1'b0), 32'(pool(r_reg)));
    wr(A_APPLY, 32'd1, 1'b1);
    expect_errors(32'(1 << E_LIMIT_POOL));
    for (int t = 0; t < 2; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        wr(limit_addr(t, r, 1'b0), 32'(pool(r) / 2));
      end
    end
    wr(limit_addr(1, r_reg, 1'b1), 32'(pool(r_reg) / 2 - 1));
    wr(A_APPLY, 32'd1);
    expect_reg(limit_addr(1, r_reg, 1'b1, 1'b1), 32'(pool(r_reg) / 2 - 1));
    wr(limit_addr(0, r_reg, 1'b1), 32'(pool(r_reg) / 2 + 5));
    wr(limit_addr(0, r_reg, 1'b0), 32'(pool(r_reg)));
    wr(A_APPLY, 32'd1, 1'b1);
    expect_errors(32'((1 << E_RESERVE_POOL) | (1 << E_LIMIT_POOL)));

    // back to the reset partition in mode one
    wr(A_MODE, 32'd1);
    wait_not_busy();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        wr(limit_addr(t, r, 1'b0), 32'(pool(r)));
        wr(limit_addr(t, r, 1'b1), 32'(floor_value(r)));
      end
    end
    wr(A_STARVE_BOUND, 32'd16);
    wr(A_APPLY, 32'd1);
    wr(A_IRQ_STATUS, 32'd1);
    share_limits();
  endtask

  task automatic test_fence();
    int          p;
    int          q;
    logic [31:0] data;

    p = first_fenceable();
    stat.port_busy = '0;
    stat.port_busy[p] = 1'b1;
    wr(A_FENCE, 32'(1 << p));
    repeat (10) @(negedge clk);
    expect_reg(A_STATUS, 32'b101);
    rd(A_FENCE_STATE, data);
    if (data[p] || !data[16+p]) fail("fence state while the port is busy");
    wr(A_MODE, 32'd1, 1'b1);
    stat.port_busy[p] = 1'b0;
    wait_not_busy();
    rd(A_FENCE_STATE, data);
    if (!data[p]) fail("fence did not complete");
    expect_reg(A_IRQ_STATUS, 32'b11);
    expect_errors(32'(1 << E_BUSY));
    wr(A_IRQ_STATUS, 32'd1);

    // the sibling may not be fenced as well, nor a port without a full sibling
    wr(A_FENCE, 32'((1 << p) | (1 << PORT_SIBLING[p])), 1'b1);
    q = lone_port();
    if (q >= 0) wr(A_FENCE, 32'(1 << q), 1'b1);
    q = partial_port();
    if (q >= 0) wr(A_FENCE, 32'(1 << q), 1'b1);
    expect_errors(32'(1 << E_FENCE));
    expect_reg(A_FENCE, 32'(1 << p));
    wr(A_FENCE, 32'd0);
    wait_not_busy();
    expect_reg(A_FENCE_STATE, 32'd0);
    wr(A_IRQ_STATUS, 32'd1);
  endtask

  task automatic test_counters();
    logic [31:0] data;
    events_on = 1'b1;
    repeat (700) @(negedge clk);
    events_on = 1'b0;
    repeat (3) @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int c = 0; c < 32; c++) begin
        bit exists;
        exists = c <= 3 || (c >= 16 + int'(STALL_EMPTY) && c <= 16 + int'(STALL_STATE));
        rd(A_COUNTER + t * 'h80 + c * 4, data, !exists);
        if (exists && data !== 32'(total[t][c])) begin
          fail($sformatf(
               "counter %0d of thread %0d reads %0d, %0d events were sent", c, t, data, total[t][c]
               ));
        end
      end
    end
    expect_errors(32'(1 << E_ADDR));

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) stat.occ[t][r] = cnt_t'($urandom);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) expect_reg(A_OCC + t * 'h80 + r * 4, 32'(stat.occ[t][r]));
    end
    stat.occ = '0;

    stat.int_free = cnt_t'($urandom);
    stat.fp_free  = cnt_t'($urandom);
    expect_reg(A_FREE_IREG, 32'(stat.int_free));
    expect_reg(A_FREE_FREG, 32'(stat.fp_free));
    stat.int_free = '0;
    stat.fp_free  = '0;
  endtask

  // A thread comes online only once every thread is within its limits
  task automatic test_online_room();
    logic [31:0] rdata;
    stat.occ[0][RES_IREG] = cnt_t'(pool(RES_IREG) / NUM_THREADS + 1);
    wr(A_MODE, 32'd2);
    repeat (50) @(negedge clk);
    expect_reg(A_STATUS, 32'b011);
    expect_states(TS_ACTIVE, TS_OFFLINE);
    stat.occ[0][RES_IREG] = cnt_t'(pool(RES_IREG) / NUM_THREADS);
    wait_not_busy();
    rd(A_THREAD_STATE, rdata);
    if (rdata[7:0] != 8'h11) fail($sformatf("thread 1 not online once thread 0 fits its limit"));

    // an offline thread waits in the same way
    offline_req[1] = 1'b1;
    for (int i = 0; i < POLL_LIMIT && !offline_ack[1]; i++) @(negedge clk);
    if (!offline_ack[1]) fail("thread 1 not taken offline");
    stat.occ[0][RES_ROB] = cnt_t'(ROB_SEGS / NUM_THREADS + 2);
    offline_req[1] = 1'b0;
    repeat (30) @(negedge clk);
    if (ctl.state[1] != TS_OFFLINE) fail("thread 1 came online with thread 0 over a limit");
    stat.occ = '0;
    repeat (4) @(negedge clk);
    if (ctl.state[1] != TS_ACTIVE) fail("thread 1 did not come online once the limits were met");
    wr(A_MODE, 32'd1);
    wait_not_busy();
    expect_states(TS_ACTIVE, TS_OFFLINE);
    wr(A_IRQ_STATUS, 32'd1);
  endtask

  // Power-up reset of n cycles from the flop values drawn at start. The
  // registers must read their reset values, and a mode change must complete.
  task automatic test_powerup(input int cycles);
    reset_unit(cycles);
    test_reset_values();
    share_limits();
    wr(A_MODE, 32'(NUM_THREADS));
    wait_not_busy();
    wr(A_MODE, 32'd1);
    wait_not_busy();
    repeat (50) @(negedge clk);
    if (u_model.n_mode_done < 2) fail("mode changes after the power-up reset did not complete");
  endtask

  // reset in the middle of a change and of a transfer
  task automatic test_reset_mid_traffic();
    wr(A_IRQ_ENABLE, 32'd3);
    wr(A_MODE, 32'(NUM_THREADS));
    wait_not_busy();
    events_on   = 1'b1;
    park_req[0] = 1'b1;
    wr(A_MODE, 32'd1);
    repeat (3) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'(A_DRAIN_BOUND);
    pwdata  = 32'd7;
    pstrb   = 4'hF;
    if (!cfg_irq) fail("reset test setup: cfg_irq low before the reset");
    rst_n   = 1'b0;
    park_req[0] = 1'b0;
    #1;
    if (cfg_irq || park_ack != '0) fail("cfg_irq or park_ack high in the first reset cycle");
    @(negedge clk);
    psel = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    events_on = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) total[t] = '{default: 0};
    test_reset_values();
  endtask

  // ---------------------------------------------------------------------------
  // Random operations, checked by the model
  // ---------------------------------------------------------------------------
  task automatic random_ops(input int count);
    int addrs[$];
    addrs = '{
        A_MODE,
        A_MODE,
        A_MODE,
        A_CTRL,
        A_DRAIN_BOUND,
        A_ERROR,
        A_IRQ_STATUS,
        A_IRQ_ENABLE,
        A_APPLY,
        A_APPLY,
        A_FENCE,
        A_FENCE,
        A_REPLAY_THRESH,
        A_WEIGHT,
        A_STARVE_BOUND,
        A_STATUS,
        A_THREAD_STATE,
        A_FENCE_STATE,
        A_THREAD_REQ,
        A_VERSION,
        'h054,
        'hFFC
    };
    share_limits();
    events_on = 1'b1;
    port_busy_random = 1'b1;
    for (int i = 0; i < count; i++) begin
      int          addr;
      logic [31:0] data;
      logic [31:0] rdata;
      bit          err;
      bit          write;
      int          pick;

      pick = int'($urandom_range(99));
      if (pick < 45) begin
        addr = addrs[$urandom_range(addrs.size()-1)];
      end else if (pick < 75) begin
        int t;
        int r;
        t    = int'($urandom_range(NUM_THREADS - 1));
        r    = int'($urandom_range(NUM_RES - 1));
        addr = limit_addr(t, r, 1'($urandom_range(1)), 1'($urandom_range(1)));
      end else if (pick < 85) begin
        addr = A_OCC + int'($urandom_range(NUM_THREADS - 1)) * 'h80 + int'($urandom_range(15)) * 4;
      end else begin
        addr = A_COUNTER + int'($urandom_range(NUM_THREADS - 1)) * 'h80 +
            int'($urandom_range(31)) * 4;
      end
      write = $urandom_range(99) < 60;
      unique case (addr)
        A_MODE: data = 32'($urandom_range(5));
        A_DRAIN_BOUND: data = 32'($urandom_range(60));
        A_FENCE: begin
          unique case ($urandom_range(
              2
          ))
            0:       data = 32'(1 << $urandom_range(NUM_PORTS - 1));
            1:       data = 32'd0;
            default: data = 32'(NUM_PORTS'($urandom));
          endcase
        end
        A_APPLY: data = 32'($urandom_range(1));
        A_WEIGHT: data = $urandom_range(9) == 0 ? 32'd0 : weights(int'($urandom_range(1, 15)));
        A_STARVE_BOUND: data = 32'($urandom_range(34));
        default: begin
          if (addr >= A_SHADOW && addr < A_LIVE) begin
            int r;
            r    = (addr >> 2) & 15;
            data = 32'($urandom_range(pool(r) + 2));
            if ($urandom_range(3) != 0 && (addr & 'h40) != 0)
              data = 32'(floor_value(r) + $urandom_range(3));
            if ($urandom_range(3) != 0 && (addr & 'h40) == 0)
              data = 32'(pool(r) / NUM_THREADS - $urandom_range(1));
          end else begin
            data = $urandom;
          end
        end
      endcase
      apb(write, addr, data, $urandom_range(7) == 0 ? 4'($urandom) : 4'hF, rdata, err);

      // control-unit requests and retire stalls change now and then
      if ($urandom_range(99) < 4) park_req[$urandom_range(NUM_THREADS-1)] ^= 1'b1;
      if ($urandom_range(99) < 3) offline_req[$urandom_range(NUM_THREADS-1)] ^= 1'b1;
      if ($urandom_range(99) < 3) stuck[$urandom_range(NUM_THREADS-1)] ^= 1'b1;

      // the next transfer follows at once only when nothing waits in between
      if (i == count / 2) begin
        // reset under traffic, which resets the bus master as well
        rst_n   = 1'b0;
        psel    = 1'b0;
        penable = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        share_limits();
      end else if ($urandom_range(99) < 2) begin
        apb_idle();
        repeat ($urandom_range(400)) @(negedge clk);
      end else if ($urandom_range(3) != 0) begin
        apb_idle();
      end
    end
    apb_idle();
    events_on        = 1'b0;
    port_busy_random = 1'b0;
    stat.port_busy   = '0;
    park_req         = '0;
    offline_req      = '0;
    for (int t = 0; t < NUM_THREADS; t++) stuck[t] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int powerup_cycles;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_cycles=%d", powerup_cycles)) powerup_cycles = 0;
    void'($urandom(seed));
    errors           = 0;
    waits_seen       = 0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = 3'b010;
    park_req         = '0;
    offline_req      = '0;
    ops_on           = 1'b1;
    events_on        = 1'b0;
    port_busy_random = 1'b0;
    stat.port_busy   = '0;
    stat.occ         = '0;
    stat.int_free    = '0;
    stat.fp_free     = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      stuck[t]         = 1'b0;
      total[t]         = '{default: 0};
      inflight[t]      = 0;
      walk[t]          = 0;
      ack_timer[t]     = -1;
      release_timer[t] = -1;
    end

    if (powerup_cycles > 0) begin
      $display("power-up reset of %0d cycles", powerup_cycles);
      test_powerup(powerup_cycles);
    end
    test_first_cycle_access();
    reset_unit(3);
    test_reset_values();
    test_address_errors();
    test_strobes();
    share_limits();
    test_interrupt();
    test_modes();
    test_thread_pins();
    test_online_room();
    test_limits();
    test_fence();
    test_counters();
    test_reset_mid_traffic();
    random_ops(RANDOM_OPS);
    repeat (2000) @(negedge clk);

    $display("changes done: mode %0d, fence %0d, apply %0d; parked %0d, offline %0d, online %0d",
             u_model.n_mode_done, u_model.n_fence_done, u_model.n_apply, u_model.n_parked,
             u_model.n_offline, u_model.n_online);
    $display("drain timeouts %0d, reported flushes %0d, late captures %0d",
             u_model.n_drain_timeout, u_model.n_report_flush, u_model.n_late_capture);
    $display("refusals by error bit: %p", u_model.n_refused);
    for (int e = 0; e < 10; e++) begin
      if (u_model.n_refused[e] == 0) fail($sformatf("error bit %0d never set", e));
    end
    if (u_model.n_drain_timeout == 0 || u_model.n_report_flush == 0 || u_model.n_late_capture == 0 ||
        u_model.n_offline == 0 || u_model.n_online == 0 || u_model.n_fence_done == 0) begin
      fail("a case was never reached");
    end
    errors += u_model.errors;
    if (errors != 0) begin
      $display("FAIL tb_cfg: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_cfg");
    $finish;
  end

endmodule
