// =============================================================================
// sf_tb_env.svh : cycle loop, reset, watchdog and verdict
// =============================================================================

class sf_tb_env;

  // Register map addresses and reset values
  localparam logic [11:0] ID_ADDR            = 12'h000;
  localparam logic [11:0] VERSION_ADDR       = 12'h004;
  localparam logic [11:0] APPLY_ADDR         = 12'h028;
  localparam logic [11:0] CKPT_LIMIT_ADDR    = 12'h20C;
  localparam logic [11:0] CKPT_LIVE_ADDR     = 12'h40C;
  localparam logic [11:0] RENAMED_COUNT_ADDR = 12'h800;
  localparam logic [11:0] RETIRED_COUNT_ADDR = 12'h804;
  localparam logic [31:0] ID_VALUE           = 32'h5346534D;
  localparam logic [31:0] VERSION_MAIN       = 32'h000A2064;
  localparam logic [31:0] VERSION_EDGE       = 32'h01071042;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_frontend   front_end;
  sf_tb_lsq        lsq;
  sf_tb_exec       units;
  sf_tb_retire     monitor;
  sf_tb_apb        apb;

  int              reset_left;
  bit              reset_first;
  bit              first_after_reset;
  int              resets_done;
  longint          start_cycle;
  longint          end_cycle = -1;

  function new(virtual sf_tb_if vif);
    this.vif = vif;
    cfg       = new();
    front_end = new(vif, cfg);
    lsq       = new(vif, cfg);
    units     = new(vif, cfg, lsq);
    monitor   = new(vif, lsq);
    apb       = new(vif);
    monitor.verbose = cfg.verbose;
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  function void setup();
    process::self().srandom(cfg.seed);
    if (sfm_init(NUM_THREADS, WIDTH, SEQ_W, INT_PREGS, FP_PREGS, MOVE_ELIM, EDGE_BUILD,
                 cfg.seed) != 0)
      $fatal(1, "reference model rejected the build sizes");
    sfm_set_knobs(cfg.mispredict, cfg.exceptions, cfg.refetches);
    sfm_set_oracle(int'(cfg.oracle));
    for (int p = 0; p < NUM_PORTS; p++)
      sfm_set_port_classes(p, int'(PORT_CLASSES[p]));
    if (cfg.program_path == "")
      $fatal(1, "no program given (+prog=)");
    if (sfm_load_trace(0, cfg.program_path) <= 0)
      $fatal(1, "cannot load the commit trace %s", cfg.program_path);

    vif.park_req    = '0;
    vif.offline_req = '0;
    vif.irq_req     = '0;
    vif.psel        = 1'b0;
    vif.penable     = 1'b0;
    vif.pwrite      = 1'b0;
    vif.paddr       = '0;
    vif.pwdata      = '0;
    vif.pstrb       = '0;
    vif.pprot       = '0;
    apb.reset();
  endfunction

  function void reset_models();
    sfm_reset();
    front_end.reset();
    lsq.reset();
    units.reset();
    monitor.reset();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Inputs carry random traffic during reset, which the engine must ignore.
  // Registered outputs still show the cycle before in the first reset cycle,
  // so only the combinational in_ready is checked there.
  function void in_reset_cycle(bit first);
    if (vif.in_ready != '0)
      tb_error("in_ready high while rst_n is low");
    if (!first && (vif.is_valid != '0 || vif.kill_valid != '0 ||
        vif.skill_mask != '0 || vif.rt_valid != '0 || vif.trap_valid != '0 ||
        vif.park_ack != '0 || vif.offline_ack != '0 || vif.irq_ack != '0 ||
        vif.pready || vif.pslverr || vif.cfg_irq))
      tb_error("an output is active during reset");

    front_end.idle_lanes();
    for (int t = 0; t < NUM_THREADS; t++)
      for (int k = 0; k < WIDTH; k++)
        vif.in_valid[t][k] = 1'($urandom_range(1, 0));
    units.clear_inputs();
    vif.wb_valid      = NUM_PORTS'($urandom());
    vif.br_valid      = NUM_BR_PORTS'($urandom());
    vif.ld_resp_valid = NUM_LD_PORTS'($urandom());
    lsq.step(1'b0);
    vif.psel    = 1'($urandom_range(1, 0));
    vif.penable = 1'($urandom_range(1, 0));
    vif.pwrite  = 1'b0;
  endfunction

  // Register reads and writes issued from the first cycle after reset
  function void start_registers();
    apb.reset();
    apb.push(1'b0, ID_ADDR, '0, 1'b1, ID_VALUE);
    apb.push(1'b0, VERSION_ADDR, '0, 1'b1, EDGE_BUILD ? VERSION_EDGE : VERSION_MAIN);

    // Checkpoint limit of thread 0 to zero, so every branch recovers by walk
    if (cfg.no_checkpoints) begin
      apb.push(1'b1, CKPT_LIMIT_ADDR, '0);
      apb.push(1'b1, APPLY_ADDR, 32'h1);
      apb.push(1'b0, CKPT_LIVE_ADDR, '0, 1'b1, '0);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  task run();
    longint done_at = -1;

    setup();
    reset_left  = 5;
    reset_first = 1'b1;
    vif.rst_n   = 1'b0;

    forever begin
      @(negedge vif.clk);
      tb_cycle++;
      sfm_set_cycle(tb_cycle);

      // Reset in mid-traffic
      if (cfg.reset_at != 0 && tb_cycle == cfg.reset_at && resets_done == 0) begin
        reset_left  = cfg.reset_length;
        reset_first = 1'b1;
        resets_done++;
        $display("[tb] cycle %0d: reset in mid-traffic", tb_cycle);
      end
      vif.rst_n = (reset_left == 0);
      #1;

      if (reset_left > 0) begin
        in_reset_cycle(reset_first);
        reset_first = 1'b0;
        reset_left--;
        if (reset_left == 0) first_after_reset = 1'b1;
        continue;
      end

      if (first_after_reset) begin
        reset_models();
        start_registers();
        start_cycle = tb_cycle;
        if (!vif.in_ready[0]) tb_error("in_ready[0] low in the first cycle after reset");
      end

      monitor.step();
      units.step();
      lsq.step(1'b1);
      front_end.step();
      apb.step();
      sfm_end_cycle();
      first_after_reset = 1'b0;

      // Verdict
      if (sfm_errors() + tb_errors >= cfg.max_errors) finish("errors found");
      if (done_at < 0 && sfm_done(0)) begin
        done_at   = tb_cycle;
        end_cycle = tb_cycle;
      end
      if (done_at >= 0 && tb_cycle == done_at + 20) begin
        apb.push(1'b0, RETIRED_COUNT_ADDR, '0, 1'b1, 32'(monitor.retired));

        // Without kills every accepted op is renamed
        if (monitor.kills == 0)
          apb.push(1'b0, RENAMED_COUNT_ADDR, '0, 1'b1, 32'(front_end.accepted));
      end
      if (done_at >= 0 && tb_cycle >= done_at + 50) begin
        if (!apb.idle()) tb_error("register accesses still pending at the end");
        finish("");
      end
      if (done_at < 0 && tb_cycle - monitor.last_retire > cfg.watchdog) begin
        tb_error($sformatf("watchdog: no retire for %0d cycles (%0d of the program retired)",
                           cfg.watchdog, sfm_retired(0)));
        sfm_describe_oldest(0);
        finish("watchdog");
      end
      if (tb_cycle >= cfg.max_cycles) begin
        tb_error("cycle limit reached");
        finish("cycle limit");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  // Rates cover the cycles from the first one after the last reset to the
  // retire of the program's last op, or to the stop of a failing test.
  function void measure();
    string  build  = EDGE_BUILD ? "edge" : "main";
    longint last   = (end_cycle >= 0) ? end_cycle : tb_cycle;
    longint cycles = last - start_cycle + 1;
    real    replay_fraction;

    if (cycles < 1) cycles = 1;
    replay_fraction = (units.issues > 0) ? real'(units.replays) / real'(units.issues) : 0.0;
    $display("MEASURE %s %s cycles %0d", cfg.test_name, build, cycles);
    $display("MEASURE %s %s renamed_per_cycle %.3f", cfg.test_name, build,
             real'(front_end.accepted) / real'(cycles));
    $display("MEASURE %s %s retired_per_cycle %.3f", cfg.test_name, build,
             real'(monitor.retired) / real'(cycles));
    $display("MEASURE %s %s issues %0d", cfg.test_name, build, units.issues);
    $display("MEASURE %s %s replayed_issues %0d", cfg.test_name, build, units.replays);
    $display("MEASURE %s %s replay_fraction %.4f", cfg.test_name, build, replay_fraction);
    $display("MEASURE %s %s load_miss_fraction %.4f", cfg.test_name, build,
             (units.hits + units.misses + units.bank_conflicts > 0) ?
             real'(units.misses) / real'(units.hits + units.misses + units.bank_conflicts) : 0.0);

    // Replay target of the requirements
    if (cfg.replay_max >= 0 && units.replays * 1000 >= longint'(cfg.replay_max) * units.issues)
      tb_error($sformatf("replayed issues %0d of %0d, the target is under %0d permille",
                         units.replays, units.issues, cfg.replay_max));
    if (cfg.replay_max >= 0 && units.issues == 0)
      tb_error("no issues to measure the replay fraction on");
  endfunction

  function void finish(string why);
    int errors;

    measure();
    errors = sfm_errors() + tb_errors;
    sfm_report();
    $display("[tb] %0d cycles, %0d issues, %0d shadow drops, %0d kill drops, %0d hits, %0d misses, %0d bank conflicts, %0d divider accepts, %0d rejects, %0d exceptions delivered, %0d kills, %0d traps",
             tb_cycle, units.issues, units.drops_shadow, units.drops_kill, units.hits, units.misses,
             units.bank_conflicts, units.div_accepts, units.div_rejects, units.excs_planted, monitor.kills,
             monitor.traps);
    $display("[tb] %0d packets in flight kept under a matching shadow kill, %0d slots freed by kills",
             units.stale_shadow, lsq.kill_frees);
    if (errors > 0 || why != "") begin
      $display("FAIL %s: %0d errors %s", cfg.test_name, errors, why);
      $fatal(1, "test failed");
    end
    $display("PASS %s", cfg.test_name);
    $finish;
  endfunction

endclass
