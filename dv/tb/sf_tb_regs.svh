// =============================================================================
// sf_tb_regs.svh : register map traffic and checks
// =============================================================================

// A read whose value is compared when its access phase ends
class sf_tb_regs_check;

  sf_tb_apb_xfer xfer;
  string         what;
  logic [31:0]   expect_value;
  logic [31:0]   mask;
  logic [31:0]   upper;
  bit            bounded;
  int            counter_kind;
  int            thread;

endclass

class sf_tb_regs;

  // Access types of the register header
  localparam int ACCESS_RW  = 0;
  localparam int ACCESS_RO  = 1;
  localparam int ACCESS_W1C = 2;
  localparam int ACCESS_WO  = 3;

  // Counter events of cycle c show in a read whose setup phase is c+2 or
  // later. The retire monitor counts in the cycle it sees rt_valid.
  localparam int COUNT_LAG  = 2;
  localparam int HISTORY    = 16;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_apb        apb;

  string           scenario = "";
  int              phase;
  bit              finished;
  longint          wait_until;
  sf_tb_apb_xfer   last;
  sf_tb_regs_check checks [$];
  int              transfers;
  int              compared;
  int              threads;
  int              num_res;
  bit              edge_build;

  // Register model in transfer order
  logic [31:0]     value   [int];
  logic [31:0]     live    [int];
  logic [31:0]     err;
  bit              irq_done;
  bit              done_unknown;
  bit              change_pending;
  int              mode;
  logic [31:0]     fence;

  // Register model in time, for cfg_irq
  logic [31:0]     timed_err;
  bit              timed_done;
  logic [31:0]     timed_enable;
  bit              irq_expect;
  bit              irq_known;
  int              irq_checks;
  int              irq_high_checks;
  sf_tb_apb_xfer   timed_xfer [$];
  logic [31:0]     timed_err_after [$];
  bit              timed_done_after [$];
  logic [31:0]     timed_enable_after [$];
  bit              timed_done_known [$];

  // Counter history per thread
  longint          retired_at [HISTORY][NUM_THREADS];
  longint          accepted_at [HISTORY][NUM_THREADS];
  logic [31:0]     counter_seen [int];
  bit              threads_idle;
  int              occ_bound [NUM_THREADS][16];
  bit              partition_changed;
  longint          reset_cycle;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_apb apb);
    this.vif = vif;
    this.cfg = cfg;
    this.apb = apb;
    void'($value$plusargs("regs=%s", scenario));
    edge_build = EDGE_BUILD;
    if (sfr_select(int'(edge_build)) != 0)
      tb_error("the register header places two registers at one address");
    if (scenario == "reset")
      fork
        reset_pins();
      join_none
  endfunction

  // ===========================================================================
  // APB pins around reset
  // ===========================================================================
  // The cycle loop drives random pins in reset. This process runs after it
  // in every cycle and, in the reset scenario, overrides them: a setup phase
  // of an ID read in every reset cycle, whose access phase is the first cycle
  // after reset and must wait one cycle, and a write whose access phase is
  // the first cycle of the mid-traffic reset, which must have no effect.
  bit          write_in_reset;
  logic [11:0] write_in_reset_addr;
  logic [31:0] write_in_reset_data;
  int          reset_waits_seen;
  int          reset_writes_held;

  task reset_pins();
    bit in_reset = 1'b0;

    forever begin
      @(negedge vif.clk);
      #2;
      if (!vif.rst_n) begin
        vif.psel    = 1'b1;
        vif.penable = 1'b0;
        vif.pwrite  = 1'b0;
        vif.paddr   = 12'(reg_addr("ID"));
        vif.pstrb   = '0;
        if (!in_reset && write_in_reset) begin
          vif.penable     = 1'b1;
          vif.pwrite      = 1'b1;
          vif.paddr       = write_in_reset_addr;
          vif.pwdata      = write_in_reset_data;
          vif.pstrb       = 4'hf;
          write_in_reset  = 1'b0;
          reset_writes_held++;
        end
        in_reset = 1'b1;
      end else if (in_reset) begin
        // The queued ID read of the cycle loop is in its setup phase here,
        // so its access phase in the next cycle completes this transfer.
        if (apb.active == null || apb.active.write || apb.active.addr != 12'(reg_addr("ID")))
          tb_error("the first transfer after reset is not the ID read");
        vif.psel    = 1'b1;
        vif.penable = 1'b1;
        vif.pwrite  = 1'b0;
        vif.paddr   = 12'(reg_addr("ID"));
        vif.pstrb   = '0;
        if (vif.pready)
          tb_error("pready high in the first cycle after reset, the setup phase was in reset");
        else
          reset_waits_seen++;
        in_reset = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Header access
  // ===========================================================================
  function int hdr(string name);
    return sfr_const(name);
  endfunction

  function int reg_addr(string name);
    return sfr_addr(name, -1, -1);
  endfunction

  function int thread_addr(string block, int t, int i);
    return sfr_thread_addr(block, t, i);
  endfunction

  function string describe(int addr);
    string name = sfr_name(addr);
    if (sfr_thread(addr) >= 0)
      return $sformatf("%s[%0d][%0d] (0x%03h)", name, sfr_thread(addr), sfr_index(addr), addr);
    return $sformatf("%s (0x%03h)", name, addr);
  endfunction

  // Header against the build package
  function void check_header();
    if (hdr("NUM_THREADS") != NUM_THREADS || hdr("NUM_PORTS") != NUM_PORTS ||
        hdr("WIDTH") != WIDTH || hdr("CKPTS") != CKPTS || hdr("ROB_SEGS") != ROB_SEGS ||
        hdr("NUM_RES") != NUM_RES || hdr("LD_CREDITS") != LD_CREDITS ||
        hdr("ST_CREDITS") != ST_CREDITS)
      tb_error($sformatf("register header sizes (threads %0d, ports %0d, width %0d, resources %0d) differ from the build",
                         hdr("NUM_THREADS"), hdr("NUM_PORTS"), hdr("WIDTH"), hdr("NUM_RES")));
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================
  function void model_reset();
    value.delete();
    live.delete();
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (sfr_mapped(addr) == 0) continue;
      value[addr] = sfr_reset(addr);
      if (sfr_name(addr) inside {"WEIGHT_LIVE", "STARVE_LIVE", "LIMIT_LIVE", "RESERVE_LIVE"})
        live[addr] = sfr_reset(addr);
    end
    err            = '0;
    irq_done       = 1'b0;
    done_unknown   = 1'b0;
    change_pending = 1'b0;
    mode           = hdr("MODE_RESET");
    fence          = '0;
    timed_err      = '0;
    timed_done     = 1'b0;
    timed_enable   = '0;
    irq_expect     = 1'b0;
    irq_known      = 1'b1;
    timed_xfer.delete();
    timed_err_after.delete();
    timed_done_after.delete();
    timed_enable_after.delete();
    timed_done_known.delete();
  endfunction

  function logic [31:0] byte_mask(logic [3:0] strb);
    logic [31:0] m = '0;
    for (int b = 0; b < 4; b++) if (strb[b]) m[8*b +: 8] = 8'hff;
    return m;
  endfunction

  function int shadow(string block, int t, int r);
    return int'(value[thread_addr(block, t, r)]);
  endfunction

  function bit mode_supported(logic [31:0] v);
    if (v == 1 || v == 2) return 1'b1;
    return v == 4 && threads == 4;
  endfunction

  // Refusal bits of an apply from the shadow registers, zero when it passes
  function logic [31:0] apply_errors();
    logic [31:0] bits = '0;
    logic [31:0] weights = value[reg_addr("WEIGHT")];
    int          starve = int'(value[reg_addr("STARVE_BOUND")]);

    for (int r = 0; r < num_res; r++) begin
      int reserve_sum = 0;
      int limit_sum   = 0;
      for (int t = 0; t < threads; t++) begin
        int limit   = shadow("LIMIT", t, r);
        int reserve = shadow("RESERVE", t, r);
        if (reserve > limit) bits |= hdr("ERR_RESERVE_LIMIT");
        if (reserve < sfr_floor(r)) bits |= hdr("ERR_FLOOR");
        if (limit > sfr_pool(r)) bits |= hdr("ERR_LIMIT_POOL");
        if (t < mode) begin
          reserve_sum += reserve;
          limit_sum   += limit;
        end
      end
      if (reserve_sum > sfr_pool(r)) bits |= hdr("ERR_RESERVE_POOL");
      if (limit_sum > sfr_pool(r)) bits |= hdr("ERR_LIMIT_POOL");
    end
    for (int t = 0; t < threads; t++)
      if (((weights >> sfr_weight_shift(t)) & hdr("WEIGHT_MASK")) == 0) bits |= hdr("ERR_RANGE");
    if (starve == 0 || starve > hdr("STARVE_BOUND_MAX")) bits |= hdr("ERR_RANGE");
    return bits;
  endfunction

  // Reserves in force of the threads that a new mode allows
  // A mode change is refused when the reserves or the limits in force of
  // the threads it makes active sum past a pool
  function logic [31:0] mode_pool_errors(int new_mode);
    logic [31:0] bits = '0;

    for (int r = 0; r < num_res; r++) begin
      int reserve_sum = 0;
      int limit_sum   = 0;
      for (int t = 0; t < new_mode && t < threads; t++) begin
        reserve_sum += int'(live[thread_addr("RESERVE_LIVE", t, r)]);
        limit_sum   += int'(live[thread_addr("LIMIT_LIVE", t, r)]);
      end
      if (reserve_sum > sfr_pool(r)) bits |= hdr("ERR_RESERVE_POOL");
      if (limit_sum > sfr_pool(r)) bits |= hdr("ERR_LIMIT_POOL");
    end
    return bits;
  endfunction

  function bit fence_ok(logic [31:0] v);
    logic [31:0] fenceable = hdr("FENCEABLE_PORTS");
    if ((v & ~fenceable) != 0) return 1'b0;

    return (v & hdr("FENCE_PAIR")) != hdr("FENCE_PAIR");
  endfunction

  // Write effect on the model; returns the error bits of a refused write
  function logic [31:0] model_write(int addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] m = byte_mask(strb);
    logic [31:0] merged;
    logic [31:0] refused = '0;
    string       name;

    if (sfr_mapped(addr) == 0) return hdr("ERR_ADDR");
    if (sfr_access(addr) == ACCESS_RO) return hdr("ERR_READ_ONLY");
    name   = sfr_name(addr);
    merged = (value[addr] & ~m) | (data & m);

    case (name)
      "ERROR": err &= ~(data & m & sfr_w1c(addr));
      "IRQ_STATUS": if ((data & m & sfr_w1c(addr) & hdr("IRQ_DONE")) != 0) irq_done = 1'b0;
      "MODE": begin
        if (change_pending) refused |= hdr("ERR_BUSY");
        if (!mode_supported(merged)) refused |= hdr("ERR_MODE");
        else refused |= mode_pool_errors(int'(merged));
        if (refused == 0) begin
          value[addr]    = merged & sfr_bits(addr);
          mode           = int'(merged);
          change_pending = 1'b1;
          done_unknown   = 1'b1;
        end
      end
      "FENCE": begin
        logic [31:0] v = merged & sfr_bits(addr);
        if (change_pending) refused |= hdr("ERR_BUSY");
        if (!fence_ok(v)) refused |= hdr("ERR_FENCE");
        if (refused == 0) begin
          value[addr]    = v;
          fence          = v;
          change_pending = 1'b1;
          done_unknown   = 1'b1;
        end
      end
      "APPLY": begin
        if ((merged & hdr("APPLY_GO")) != 0) begin
          if (change_pending) refused |= hdr("ERR_BUSY");
          else refused |= apply_errors();
          if (refused == 0) begin
            foreach (live[a]) live[a] = value[live_source(a)];
            irq_done = 1'b1;
          end
        end
      end
      "STARVE_BOUND": begin
        // A bound below the smallest legal one is raised to it at the write
        logic [31:0] v = merged & sfr_bits(addr);
        if (v != 0 && v < hdr("STARVE_BOUND_MIN")) v = hdr("STARVE_BOUND_MIN");
        value[addr] = v;
      end
      default: value[addr] = merged & sfr_bits(addr);
    endcase
    return refused;
  endfunction

  function int live_source(int addr);
    case (sfr_name(addr))
      "WEIGHT_LIVE":  return reg_addr("WEIGHT");
      "STARVE_LIVE":  return reg_addr("STARVE_BOUND");
      "LIMIT_LIVE":   return thread_addr("LIMIT", sfr_thread(addr), sfr_index(addr));
      default:        return thread_addr("RESERVE", sfr_thread(addr), sfr_index(addr));
    endcase
  endfunction

  // ===========================================================================
  // Transfers
  // ===========================================================================
  function void expect_timed(sf_tb_apb_xfer x);
    timed_xfer.push_back(x);
    timed_err_after.push_back(err);
    timed_done_after.push_back(irq_done);
    timed_enable_after.push_back(value[reg_addr("IRQ_ENABLE")]);
    timed_done_known.push_back(!done_unknown);
  endfunction

  function sf_tb_apb_xfer write(int addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    sf_tb_apb_xfer x = apb.write(12'(addr), data);
    logic [31:0]   refused;

    if (cfg.verbose)
      $display("[tb] cycle %0d: register write of %s, 0x%08h strobe %b", tb_cycle,
               describe(addr), data, strb);

    x.strb          = strb;
    refused         = model_write(addr, data, strb);
    x.expect_slverr = (refused != 0) || (addr[1:0] != 0);
    if (addr[1:0] != 0) refused = hdr("ERR_ADDR");
    err |= refused;
    expect_timed(x);
    last = x;
    transfers++;
    return x;
  endfunction

  // Read checked against the model, or against bounds for a dynamic word
  function sf_tb_apb_xfer read(int addr);
    sf_tb_apb_xfer   x = apb.read(12'(addr));
    sf_tb_regs_check c = new();

    if (cfg.verbose) $display("[tb] cycle %0d: register read of %s", tb_cycle, describe(addr));

    c.xfer = x;
    c.what = describe(addr);
    c.mask = '1;
    if (sfr_mapped(addr) == 0) begin
      x.expect_slverr = 1'b1;
      err |= hdr("ERR_ADDR");
      c.expect_value = '0;
    end else begin
      expected_read(addr, c);
    end
    checks.push_back(c);
    expect_timed(x);
    last = x;
    transfers++;
    return x;
  endfunction

  function void expected_read(int addr, sf_tb_regs_check c);
    string name = sfr_name(addr);
    int    t    = sfr_thread(addr);
    int    i    = sfr_index(addr);

    c.expect_value = value[addr];
    case (name)
      "ERROR":      c.expect_value = err;
      "IRQ_STATUS": begin
        c.expect_value = {30'b0, err != 0, irq_done};
        if (done_unknown) c.mask[0] = 1'b0;
      end
      "APPLY":      c.expect_value = '0;
      "WEIGHT_LIVE", "STARVE_LIVE", "LIMIT_LIVE", "RESERVE_LIVE":
        c.expect_value = live[addr];
      "STATUS": begin
        c.expect_value = '0;
        if (change_pending) c.mask = ~sfr_bits(addr);
      end
      "THREAD_STATE": begin
        c.expect_value = '0;
        for (int u = 0; u < threads; u++)
          if (u < cfg.state.mode) c.expect_value |= hdr("TS_ACTIVE") << sfr_thread_state_shift(u);
        if (change_pending || requests_present()) c.mask = ~sfr_bits(addr);
      end
      "FENCE_STATE": begin
        // Busy flags follow the queues, the fenced bits only a settled fence
        c.expect_value = change_pending ? '0 : fence;
        c.mask         = change_pending ? ~sfr_bits(addr) :
                                          ~(sfr_bits(addr) & ~sfr_bits(reg_addr("FENCE")));
      end
      "THREAD_REQ": begin
        c.expect_value = '0;
        if (requests_present()) c.mask = ~sfr_bits(addr);
      end
      "FREE_IREG", "FREE_FREG": begin
        // Registers not named by a committed table or an op in flight, so
        // never more than the file less register 0
        c.bounded      = 1'b1;
        c.upper        = sfr_reset(addr);
        c.mask         = ~sfr_bits(addr);
        c.expect_value = '0;
      end
      "OCC": begin
        // Occupancy is bounded by the pool, and a thread with nothing in
        // flight, or that never ran, holds nothing
        if (t < cfg.state.mode && !threads_idle) begin
          c.bounded = 1'b1;
          c.upper   = occ_bound[t][i];
          c.mask    = ~sfr_bits(addr);
          c.expect_value = '0;
        end else if (t < cfg.state.mode && i == hdr("RES_ROB")) begin
          // The segment that retire last stopped in stays with the thread
          c.bounded = 1'b1;
          c.upper   = 1;
          c.mask    = ~sfr_bits(addr);
          c.expect_value = '0;
        end else begin
          c.expect_value = '0;
        end
      end
      "COUNTER": begin
        c.expect_value = '0;
        if (t < cfg.state.mode || i >= hdr("CNT_FIRST_STALL")) c.mask = '0;
      end
      default: ;
    endcase
  endfunction

  function bit requests_present();
    return vif.park_req != '0 || vif.offline_req != '0;
  endfunction

  // ===========================================================================
  // Per-cycle checks
  // ===========================================================================
  function void collect();
    sf_tb_regs_check keep [$];

    foreach (checks[k]) begin
      sf_tb_regs_check c = checks[k];
      if (!c.xfer.done) begin
        keep.push_back(c);
        continue;
      end
      compared++;
      if (c.counter_kind == LIMIT_CAPTURE && !c.xfer.slverr) begin
        int r = sfr_index(int'(c.xfer.addr));
        occ_bound[c.thread][r] = int'(c.xfer.rdata & sfr_bits(int'(c.xfer.addr)));
        live[int'(c.xfer.addr)] = c.xfer.rdata;
        value[thread_addr("LIMIT", c.thread, r)] = c.xfer.rdata;
        continue;
      end
      if (c.counter_kind != 0 && !c.xfer.slverr) begin
        check_counter(c);
        continue;
      end
      if (c.xfer.slverr) begin
        if (c.xfer.rdata !== '0)
          tb_error($sformatf("read of %s answered with pslverr and data 0x%08h, expected zero",
                             c.what, c.xfer.rdata));
        continue;
      end
      if ((c.xfer.rdata & c.mask) !== (c.expect_value & c.mask))
        tb_error($sformatf("read of %s: 0x%08h, expected 0x%08h under mask 0x%08h", c.what,
                           c.xfer.rdata, c.expect_value, c.mask));
      else if (c.bounded && (c.xfer.rdata & ~c.mask) > c.upper)
        tb_error($sformatf("read of %s: %0d, above its bound %0d", c.what,
                           c.xfer.rdata & ~c.mask, c.upper));
    end
    checks = keep;
  endfunction

  // The interrupt follows the causes by one cycle. A completed transfer
  // changes the causes from the cycle after its access phase.
  function void check_irq();
    if (irq_known && vif.cfg_irq !== irq_expect)
      tb_error($sformatf("cfg_irq %0b, expected %0b (ERROR 0x%03h, DONE %0b, IRQ_ENABLE 0x%0h)",
                         vif.cfg_irq, irq_expect, timed_err, timed_done, timed_enable));
    if (irq_known) begin
      irq_checks++;
      if (irq_expect) irq_high_checks++;
    end

    while (timed_xfer.size() > 0 && timed_xfer[0].done) begin
      void'(timed_xfer.pop_front());
      timed_err    = timed_err_after.pop_front();
      timed_done   = timed_done_after.pop_front();
      timed_enable = timed_enable_after.pop_front();
      irq_known    = timed_done_known.pop_front() || !timed_enable[0];
    end
    irq_expect = ((timed_err != 0) && timed_enable[1]) || (timed_done && timed_enable[0]);
  endfunction

  // ===========================================================================
  // Hooks
  // ===========================================================================
  function void reset();
    threads     = hdr("NUM_THREADS");
    num_res     = hdr("NUM_RES");
    phase       = 0;
    finished    = (scenario == "");
    wait_until  = 0;
    last        = null;
    reset_cycle = tb_cycle;
    checks.delete();
    counter_seen.delete();
    foreach (occ_bound[t, r]) occ_bound[t][r] = (r < NUM_RES) ? sfr_pool(r) : 0;
    model_reset();
    if (scenario != "") check_header();
  endfunction

  function void step();
    int slot = int'(tb_cycle % 64'(HISTORY));

    foreach (retired_at[0][t]) begin
      retired_at[slot][t]  = cfg.state.retired[t];
      accepted_at[slot][t] = cfg.state.accepted[t];
    end
    if (scenario == "") return;
    check_irq();
    collect();
    if (finished) return;
    if (last != null && !last.done) return;
    if (tb_cycle < wait_until) return;
    if (!cfg.state.config_done) return;

    case (scenario)
      "map":      map_step();
      "errors":   errors_step();
      "live":     live_step();
      "counters": counters_step();
      "reset":    reset_step();
      default: begin
        tb_error($sformatf("unknown register scenario %s", scenario));
        finished = 1'b1;
      end
    endcase
  endfunction

  // The reset scenario drives the pins from reset_pins(), which also covers
  // the first cycle after reset, so this hook has nothing to do.
  function void in_reset(bit first);
  endfunction

  function bit done();
    return finished && checks.size() == 0;
  endfunction

  function void report();
    if (scenario == "") return;
    if (!finished) tb_error($sformatf("register scenario %s stopped in phase %0d", scenario, phase));
    if (sfr_misses_count() != 0)
      tb_error($sformatf("%0d names were missing from the register header", sfr_misses_count()));
    if (transfers == 0 || compared == 0)
      tb_error($sformatf("register scenario %s made no checked transfer", scenario));
    $display("[tb] registers: scenario %s, %0d transfers, %0d reads compared, cfg_irq checked in %0d cycles (%0d high)",
             scenario, transfers, compared, irq_checks, irq_high_checks);
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  function void next(int cycles = 0);
    phase++;
    wait_until = tb_cycle + 64'(cycles);
  endfunction

  function void clear_errors();
    void'(write(reg_addr("ERROR"), '1));
  endfunction

  function void read_all();
    for (int addr = 0; addr < 4096; addr += 4) void'(read(addr));
  endfunction

  function logic [3:0] random_strobe();
    return 4'($urandom_range(15, 0));
  endfunction

  // Every word of the map, every access type, reserved bits and strobes
  function void map_step();
    case (phase)
      0: begin
        read_all();
        next();
      end
      1: begin
        foreach (value[addr]) begin
          if (sfr_access(addr) != ACCESS_RW || sfr_name(addr) inside {"MODE", "FENCE"}) continue;
          void'(write(addr, $urandom()));
          void'(read(addr));
          void'(write(addr, $urandom(), random_strobe()));
          void'(read(addr));
          void'(write(addr, sfr_reset(addr)));
          void'(read(addr));
        end
        next();
      end
      2: begin
        for (int addr = 0; addr < 4096; addr += 4)
          if (sfr_mapped(addr) == 0 || sfr_access(addr) == ACCESS_RO)
            void'(write(addr, $urandom(), random_strobe() | 4'h1));
        for (int k = 1; k < 4; k++) begin
          void'(read(reg_addr("MODE") + k));
          void'(write(reg_addr("CTRL") + k, '1));
        end
        void'(read(reg_addr("CTRL")));
        next();
      end
      3: begin
        void'(read(reg_addr("APPLY")));
        void'(write(reg_addr("APPLY"), ~32'(hdr("APPLY_GO"))));
        void'(read(reg_addr("IRQ_STATUS")));
        void'(write(reg_addr("ERROR"), '0));
        void'(write(reg_addr("ERROR"), '1, 4'b0010));
        void'(read(reg_addr("ERROR")));
        void'(write(reg_addr("ERROR"), hdr("ERR_READ_ONLY")));
        void'(read(reg_addr("ERROR")));
        void'(write(reg_addr("IRQ_STATUS"), hdr("IRQ_ERROR")));
        void'(read(reg_addr("IRQ_STATUS")));
        void'(write(reg_addr("ERROR"), '1, 4'b0001));
        void'(read(reg_addr("ERROR")));
        void'(read(reg_addr("IRQ_STATUS")));
        next();
      end
      4: begin
        void'(write(reg_addr("MODE"), 32'h9));
        void'(write(reg_addr("MODE"), 32'h3));
        void'(write(reg_addr("MODE"), 32'h0));
        void'(read(reg_addr("ERROR")));
        clear_errors();
        read_all();
        clear_errors();
        next();
      end
      default: finished = 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Change in progress, polled through STATUS
  // ---------------------------------------------------------------------------
  sf_tb_apb_xfer status_poll;
  longint        change_start;

  function void start_change();
    status_poll  = null;
    change_start = tb_cycle;
  endfunction

  // Returns 1 once the change has completed and the model has caught up
  function bit change_settled();
    if (status_poll != null && status_poll.done &&
        (status_poll.rdata & hdr("STATUS_BUSY")) == 0) begin
      change_pending = 1'b0;
      done_unknown   = 1'b0;
      irq_done       = 1'b1;
      status_poll    = null;
      return 1'b1;
    end
    if (tb_cycle - change_start > 1500) begin
      tb_error($sformatf("change still in progress %0d cycles after its write",
                         tb_cycle - change_start));
      change_pending = 1'b0;
      done_unknown   = 1'b0;
      return 1'b1;
    end
    status_poll = read(reg_addr("STATUS"));
    return 1'b0;
  endfunction

  // Highest fenceable port outside the sibling pair, FP0 in the main build
  function int lone_fence();
    logic [31:0] ports = hdr("FENCEABLE_PORTS") & ~hdr("FENCE_PAIR");
    for (int p = 31; p >= 0; p--) if (ports[p]) return 1 << p;
    return 0;
  endfunction

  function int unmapped_addr();
    for (int addr = 4092; addr > 0; addr -= 4) if (sfr_mapped(addr) == 0) return addr;
    return 1;
  endfunction

  function void apply();
    void'(write(reg_addr("APPLY"), hdr("APPLY_GO")));
  endfunction

  function void clear_done();
    void'(write(reg_addr("IRQ_STATUS"), hdr("IRQ_DONE")));
  endfunction

  function void check_errors();
    void'(read(reg_addr("ERROR")));
    void'(read(reg_addr("IRQ_STATUS")));
    clear_errors();
  endfunction

  function void read_live();
    void'(read(reg_addr("WEIGHT_LIVE")));
    void'(read(reg_addr("STARVE_LIVE")));
    for (int t = 0; t < threads; t++)
      for (int r = 0; r < num_res; r++) begin
        void'(read(thread_addr("LIMIT_LIVE", t, r)));
        void'(read(thread_addr("RESERVE_LIVE", t, r)));
      end
  endfunction

  // Every cause of ERROR and IRQ_STATUS, masking, clearing and cfg_irq
  function void errors_step();
    int rob  = hdr("RES_ROB");
    int ireg = hdr("RES_IREG");
    int one_fence = lone_fence();

    case (phase)
      0: begin
        void'(read(unmapped_addr()));
        void'(read(reg_addr("ERROR")));
        void'(read(reg_addr("IRQ_STATUS")));
        next(3);
      end
      1: begin
        void'(write(reg_addr("IRQ_ENABLE"), hdr("IRQ_ERROR")));
        void'(read(reg_addr("IRQ_ENABLE")));
        void'(write(reg_addr("IRQ_ENABLE"), hdr("IRQ_DONE")));
        void'(write(reg_addr("IRQ_ENABLE"), hdr("IRQ_DONE") | hdr("IRQ_ERROR")));
        void'(write(reg_addr("ERROR"), hdr("ERR_ADDR")));
        void'(read(reg_addr("IRQ_STATUS")));
        next(3);
      end
      2: begin
        void'(write(reg_addr("VERSION"), '1));
        check_errors();
        void'(write(reg_addr("MODE"), 32'h3));
        check_errors();
        void'(write(reg_addr("MODE"), 32'h0));
        void'(write(reg_addr("MODE"), 32'h11));
        void'(write(reg_addr("MODE"), edge_build ? 32'h4 : 32'h5));
        void'(read(reg_addr("MODE")));
        check_errors();
        void'(write(reg_addr("FENCE"), 32'h1));
        check_errors();
        void'(write(reg_addr("FENCE"), hdr("FENCE_PAIR")));
        void'(read(reg_addr("FENCE")));
        check_errors();
        next(3);
      end
      3: begin
        // One rule of the apply at a time, then the shadow back and an apply that passes
        void'(write(thread_addr("LIMIT", 0, ireg), 100));
        void'(write(thread_addr("RESERVE", 0, ireg), 101));
        apply();
        read_live();
        check_errors();
        void'(write(thread_addr("RESERVE", 0, ireg), sfr_floor(ireg)));
        void'(write(thread_addr("LIMIT", 0, ireg), sfr_pool(ireg)));
        apply();
        void'(read(reg_addr("IRQ_STATUS")));
        clear_done();

        void'(write(thread_addr("RESERVE", 0, rob), sfr_floor(rob) - 1));
        apply();
        check_errors();
        void'(write(thread_addr("RESERVE", 0, rob), sfr_floor(rob)));

        void'(write(thread_addr("LIMIT", 0, rob), sfr_pool(rob) + 1));
        apply();
        check_errors();
        void'(write(thread_addr("LIMIT", 0, rob), sfr_pool(rob)));

        // A reserve past the pool is also past its limit, so both bits rise
        void'(write(thread_addr("RESERVE", 0, rob), sfr_pool(rob) + 1));
        apply();
        check_errors();
        void'(write(thread_addr("RESERVE", 0, rob), sfr_floor(rob)));

        void'(write(reg_addr("WEIGHT"), hdr("WEIGHT_RESET") &
                    ~(hdr("WEIGHT_MASK") << sfr_weight_shift(0))));
        apply();
        check_errors();
        void'(write(reg_addr("WEIGHT"), hdr("WEIGHT_RESET")));
        void'(write(reg_addr("STARVE_BOUND"), 0));
        apply();
        check_errors();
        void'(write(reg_addr("STARVE_BOUND"), hdr("STARVE_BOUND_MAX") + 1));
        apply();
        check_errors();
        void'(write(reg_addr("STARVE_BOUND"), hdr("STARVE_BOUND_MAX")));
        apply();
        read_live();
        void'(write(reg_addr("STARVE_BOUND"), hdr("STARVE_BOUND_RESET")));
        apply();
        void'(read(reg_addr("STARVE_LIVE")));
        check_errors();
        clear_done();

        // The per-thread rules hold for threads that the mode keeps offline
        void'(write(thread_addr("RESERVE", 1, ireg), sfr_pool(ireg) + 1));
        apply();
        check_errors();
        void'(write(thread_addr("RESERVE", 1, ireg), sfr_floor(ireg)));
        void'(write(thread_addr("RESERVE", 1, rob), sfr_floor(rob) - 1));
        apply();
        check_errors();
        void'(write(thread_addr("RESERVE", 1, rob), sfr_floor(rob)));
        read_live();

        // Several rules broken by one apply set their bits together
        void'(write(thread_addr("LIMIT", 0, rob), sfr_pool(rob) + 1));
        void'(write(thread_addr("RESERVE", 0, ireg), sfr_floor(ireg) - 1));
        void'(write(reg_addr("STARVE_BOUND"), 0));
        apply();
        check_errors();
        void'(write(thread_addr("LIMIT", 0, rob), sfr_pool(rob)));
        void'(write(thread_addr("RESERVE", 0, ireg), sfr_floor(ireg)));
        void'(write(reg_addr("STARVE_BOUND"), hdr("STARVE_BOUND_RESET")));
        next(3);
      end
      4: begin
        // Reserves in force of an inactive thread refuse a mode that adds it
        void'(write(thread_addr("RESERVE", 1, rob), sfr_pool(rob) - 1));
        apply();
        clear_done();
        void'(write(reg_addr("MODE"), 2));
        void'(read(reg_addr("MODE")));
        void'(read(reg_addr("STATUS")));
        check_errors();
        void'(write(thread_addr("RESERVE", 1, rob), sfr_floor(rob)));
        apply();
        clear_done();
        next(3);
      end
      5: begin
        // A fence change lasts at least until the fourth cycle after its
        // write, so the two writes that follow it back to back are refused.
        // Only MODE is checked as a whole value, so a reserved bit set in
        // the fence write is ignored.
        void'(write(reg_addr("FENCE"), one_fence | (1 << 20)));
        void'(write(reg_addr("MODE"), 1));
        apply();
        start_change();
        next();
      end
      6: begin
        if (!change_settled()) return;
        void'(read(reg_addr("FENCE")));
        void'(read(reg_addr("FENCE_STATE")));
        check_errors();
        void'(read(reg_addr("IRQ_STATUS")));
        clear_done();
        void'(write(reg_addr("FENCE"), 0));
        start_change();
        next();
      end
      7: begin
        if (!change_settled()) return;
        void'(read(reg_addr("FENCE_STATE")));
        void'(read(reg_addr("IRQ_STATUS")));
        clear_done();

        // A mode write of the mode in force is a change that settles at once
        void'(write(reg_addr("MODE"), mode));
        start_change();
        phase = 20;
      end
      20: begin
        if (!change_settled()) return;
        void'(read(reg_addr("MODE")));
        void'(read(reg_addr("THREAD_STATE")));
        void'(read(reg_addr("IRQ_STATUS")));
        clear_done();
        phase = 8;
        wait_until = tb_cycle + 3;
      end
      8: begin
        // Masking, each cause alone
        void'(write(reg_addr("IRQ_ENABLE"), hdr("IRQ_DONE")));
        void'(read(unmapped_addr()));
        apply();
        void'(read(reg_addr("IRQ_STATUS")));
        clear_done();
        void'(write(reg_addr("IRQ_ENABLE"), hdr("IRQ_ERROR")));
        apply();
        void'(read(reg_addr("IRQ_STATUS")));
        clear_errors();
        void'(write(reg_addr("IRQ_ENABLE"), hdr("IRQ_DONE")));
        clear_done();
        void'(write(reg_addr("IRQ_ENABLE"), 0));
        next(3);
      end
      9: begin
        // Thread 0 is held until it has nothing in flight, so no port is busy
        cfg.state.hold[0] = 1'b1;
        next(300);
      end
      10: begin
        threads_idle = 1'b1;
        for (int r = 0; r < num_res; r++) void'(read(thread_addr("OCC", 0, r)));
        threads_idle = 1'b0;

        // The fence of an idle port completes in the fourth cycle after its
        // write, so DONE and the address error of the third transfer after
        // it rise in the same cycle.
        void'(write(reg_addr("IRQ_ENABLE"), hdr("IRQ_DONE") | hdr("IRQ_ERROR")));
        void'(write(reg_addr("FENCE"), one_fence));
        done_unknown = 1'b0;
        void'(read(reg_addr("STATUS")));
        checks[$].expect_value = hdr("STATUS_BUSY") | hdr("STATUS_FENCE_CHANGE");
        checks[$].mask         = '1;
        change_pending = 1'b0;
        irq_done       = 1'b1;
        void'(read(unmapped_addr()));
        void'(read(reg_addr("IRQ_STATUS")));
        void'(read(reg_addr("STATUS")));
        clear_errors();
        void'(read(reg_addr("IRQ_STATUS")));
        clear_done();
        void'(write(reg_addr("FENCE"), 0));
        start_change();
        next();
      end
      11: begin
        if (!change_settled()) return;
        cfg.state.hold[0] = 1'b0;
        clear_done();
        void'(write(reg_addr("IRQ_ENABLE"), 0));
        next();
      end
      12: begin
        void'(read(reg_addr("ERROR")));
        void'(read(reg_addr("IRQ_STATUS")));
        read_live();
        next();
      end
      default: finished = 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow registers reach the copies in force only at an accepted apply
  // ---------------------------------------------------------------------------
  function void random_partition(bit break_rule);
    logic [31:0] weights = '0;

    for (int t = 0; t < threads; t++) begin
      weights |= $urandom_range(hdr("WEIGHT_MASK"), 1) << sfr_weight_shift(t);
      for (int r = 0; r < num_res; r++) begin
        int pool  = sfr_pool(r);
        int floor = sfr_floor(r);
        int low   = (t < mode) ? pool / 2 : floor;
        int limit = $urandom_range(pool, low > floor ? low : floor);
        void'(write(thread_addr("LIMIT", t, r), limit));
        void'(write(thread_addr("RESERVE", t, r), $urandom_range(limit, floor)));
      end
    end
    void'(write(reg_addr("WEIGHT"), weights));
    void'(write(reg_addr("STARVE_BOUND"), $urandom_range(hdr("STARVE_BOUND_MAX"), 1)));
    if (break_rule) begin
      int r = $urandom_range(num_res - 1, 0);
      void'(write(thread_addr("RESERVE", 0, r), shadow("LIMIT", 0, r) + 1));
    end
  endfunction

  function void reset_partition();
    for (int t = 0; t < threads; t++)
      for (int r = 0; r < num_res; r++) begin
        void'(write(thread_addr("LIMIT", t, r), sfr_pool(r)));
        void'(write(thread_addr("RESERVE", t, r), sfr_floor(r)));
      end
    void'(write(reg_addr("WEIGHT"), hdr("WEIGHT_RESET")));
    void'(write(reg_addr("STARVE_BOUND"), hdr("STARVE_BOUND_RESET")));
  endfunction

  function void live_step();
    case (phase)
      0, 1, 2, 3: begin
        random_partition(phase == 2);
        read_live();
        apply();
        read_live();
        if (phase == 2) clear_errors();
        else clear_done();
        next($urandom_range(300, 50));
      end
      4: begin
        reset_partition();
        read_live();
        apply();
        read_live();
        clear_done();
        next();
      end
      default: finished = 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reset with a write in its access phase
  // ---------------------------------------------------------------------------
  bit mid_reset_done;

  function void reset_step();
    case (phase)
      0: begin
        if (mid_reset_done) begin
          phase = 2;
          return;
        end
        void'(write(reg_addr("DRAIN_BOUND"), 7));
        void'(read(reg_addr("DRAIN_BOUND")));
        void'(write(reg_addr("IRQ_ENABLE"), hdr("IRQ_ERROR")));
        void'(read(unmapped_addr()));
        void'(read(reg_addr("IRQ_STATUS")));
        void'(read(reg_addr("ERROR")));
        next(4);
      end
      1: begin
        // Setup phase now, access phase in the first reset cycle
        if (!apb.idle()) return;
        write_in_reset_addr = 12'(reg_addr("DRAIN_BOUND"));
        write_in_reset_data = 32'h55;
        write_in_reset      = 1'b1;
        void'(apb.write(write_in_reset_addr, write_in_reset_data));
        cfg.reset_at     = int'(tb_cycle + 1);
        cfg.reset_length = 3;
        mid_reset_done   = 1'b1;
        last             = null;
        wait_until       = tb_cycle + 10;
      end
      2: begin
        void'(read(reg_addr("DRAIN_BOUND")));
        void'(read(reg_addr("ERROR")));
        void'(read(reg_addr("IRQ_ENABLE")));
        void'(read(reg_addr("IRQ_STATUS")));
        next(4);
      end
      default: begin
        if (reset_waits_seen != 2)
          tb_error($sformatf("%0d transfers waited after a reset, expected one per reset",
                             reset_waits_seen));
        if (reset_writes_held != 1)
          tb_error("the write in the access phase of the reset was never driven");
        finished = 1'b1;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Event counters and occupancy under traffic
  // ---------------------------------------------------------------------------
  localparam int COUNT_EXACT_RETIRED = 1;
  localparam int COUNT_RENAMED       = 2;
  localparam int COUNT_GROWS         = 3;
  localparam int LIMIT_CAPTURE       = 4;

  function void counter_read(int t, int i, int kind);
    sf_tb_apb_xfer   x = read(thread_addr("COUNTER", t, i));
    sf_tb_regs_check c = checks[$];
    c.counter_kind = kind;
    c.thread       = t;
  endfunction

  function void sample_counters();
    for (int t = 0; t < cfg.state.mode && t < threads; t++) begin
      counter_read(t, hdr("CNT_RETIRED"), COUNT_EXACT_RETIRED);
      counter_read(t, hdr("CNT_RENAMED"), COUNT_RENAMED);
      counter_read(t, hdr("CNT_REPLAYED"), COUNT_GROWS);
      counter_read(t, hdr("CNT_FALLBACK"), COUNT_GROWS);
      for (int i = hdr("CNT_FIRST_STALL"); i <= hdr("CNT_LAST_STALL"); i++)
        counter_read(t, i, COUNT_GROWS);
      for (int r = 0; r < num_res; r++) void'(read(thread_addr("OCC", t, r)));
    end
  endfunction

  function bit programs_done();
    for (int t = 0; t < threads; t++)
      if (cfg.state.running[t] && sfm_done(t) == 0) return 1'b0;
    return 1'b1;
  endfunction

  // The set-up of the cycle loop wrote the partition, so the limits in force
  // are read back first. Occupancy never exceeds a limit that has been in
  // force, and halfway through, thread 0 gets half of every pool.
  function void capture_limits();
    for (int t = 0; t < cfg.state.mode && t < threads; t++)
      for (int r = 0; r < num_res; r++) begin
        sf_tb_apb_xfer   x = apb.read(12'(thread_addr("LIMIT_LIVE", t, r)));
        sf_tb_regs_check c = new();
        c.xfer         = x;
        c.what         = describe(thread_addr("LIMIT_LIVE", t, r));
        c.counter_kind = LIMIT_CAPTURE;
        c.thread       = t;
        checks.push_back(c);
        last = x;
        transfers++;
      end
  endfunction

  function void change_partition();
    mode = cfg.state.mode;
    for (int r = 0; r < num_res; r++) begin
      int pool = sfr_pool(r);
      int rest = pool - pool / 2;
      for (int t = 0; t < mode && t < threads; t++) begin
        int limit = (t == 0) ? pool / 2 : rest / (mode - 1);
        void'(write(thread_addr("LIMIT", t, r), limit));
        if (limit > occ_bound[t][r]) occ_bound[t][r] = limit;
      end
    end
    apply();
    void'(read(reg_addr("ERROR")));
    read_live();
    clear_done();
  endfunction

  function void counters_step();
    case (phase)
      0: begin
        capture_limits();
        next();
      end
      1: begin
        sample_counters();
        if (!partition_changed && mode_limits_known() && tb_cycle - reset_cycle > 4000) begin
          change_partition();
          partition_changed = 1'b1;
        end
        if (programs_done()) next(30);
        else wait_until = tb_cycle + 64'($urandom_range(400, 100));
      end
      2: begin
        threads_idle = 1'b1;
        sample_counters();
        threads_idle = 1'b0;
        next();
      end
      default: finished = 1'b1;
    endcase
  endfunction

  // The partition change needs more than one thread and is left out of a
  // mid-traffic reset
  function bit mode_limits_known();
    return cfg.state.mode > 1;
  endfunction

  // Counter words against the retire monitor and the front end. The retired
  // count is exact; the renamed count lies between the ops retired and the
  // ops accepted, since accepted ops that a kill removes before rename are
  // never renamed.
  function void check_counter(sf_tb_regs_check c);
    longint setup   = c.xfer.done_cycle - 1;
    longint back    = tb_cycle - (setup - 64'(COUNT_LAG));
    int     slot    = int'((setup - 64'(COUNT_LAG)) % 64'(HISTORY));
    int     now     = int'(setup % 64'(HISTORY));
    int     key     = int'(c.xfer.addr);
    longint v       = longint'(c.xfer.rdata);
    longint elapsed = setup - reset_cycle;

    if (back >= 64'(HISTORY)) begin
      tb_error($sformatf("read of %s completed too long ago to check", c.what));
      return;
    end
    case (c.counter_kind)
      COUNT_EXACT_RETIRED:
        if (v != retired_at[slot][c.thread] % (64'd1 << 32))
          tb_error($sformatf("read of %s: %0d, the retire report shows %0d", c.what, v,
                             retired_at[slot][c.thread]));
      COUNT_RENAMED:
        if (v < retired_at[slot][c.thread] || v > accepted_at[now][c.thread])
          tb_error($sformatf("read of %s: %0d, outside the %0d retired and %0d accepted ops",
                             c.what, v, retired_at[slot][c.thread], accepted_at[now][c.thread]));
      default:
        if (v > elapsed && sfr_index(key) >= hdr("CNT_FIRST_STALL"))
          tb_error($sformatf("read of %s: %0d stall cycles in %0d cycles", c.what, v, elapsed));
    endcase
    if (counter_seen.exists(key) && c.xfer.rdata < counter_seen[key])
      tb_error($sformatf("read of %s: %0d, below the %0d read before", c.what, c.xfer.rdata,
                         counter_seen[key]));
    counter_seen[key] = c.xfer.rdata;
  endfunction

endclass
