// =============================================================================
// sf_tb_env.svh : cycle loop, reset, set-up, watchdog and verdict
// =============================================================================

`include "sf_tb_slots.svh"
`include "sf_tb_power.svh"

class sf_tb_env;

  // Register map addresses and values
  localparam logic [11:0] ID_ADDR            = 12'h000;
  localparam logic [11:0] VERSION_ADDR       = 12'h004;
  localparam logic [11:0] MODE_ADDR          = 12'h008;
  localparam logic [11:0] STATUS_ADDR        = 12'h014;
  localparam logic [11:0] ERROR_ADDR         = 12'h018;
  localparam logic [11:0] THREAD_STATE_ADDR  = 12'h024;
  localparam logic [11:0] APPLY_ADDR         = 12'h028;
  localparam logic [11:0] WEIGHT_ADDR        = 12'h038;
  localparam logic [11:0] STARVE_BOUND_ADDR  = 12'h03C;
  localparam logic [11:0] WEIGHT_LIVE_ADDR   = 12'h040;
  localparam logic [11:0] STARVE_LIVE_ADDR   = 12'h044;
  localparam logic [11:0] LIMIT_BASE         = 12'h200;
  localparam logic [11:0] RESERVE_BASE       = 12'h240;
  localparam logic [11:0] LIMIT_LIVE_BASE    = 12'h400;
  localparam logic [11:0] RESERVE_LIVE_BASE  = 12'h440;
  localparam logic [11:0] OCC_BASE           = 12'h600;
  localparam logic [11:0] COUNTER_BASE       = 12'h800;
  localparam logic [11:0] THREAD_STRIDE      = 12'h080;
  localparam int          ROB_RES            = 0;
  localparam int          CKPT_RES           = 3;
  localparam int          LD_CREDIT_RES      = 4;
  localparam int          ST_CREDIT_RES      = 5;
  localparam int          COUNT_RENAMED      = 0;
  localparam int          COUNT_RETIRED      = 1;
  localparam int          COUNT_REPLAYED     = 2;
  localparam int          COUNT_FALLBACK     = 3;
  localparam int          COUNT_STALL        = 16;
  localparam int          STALL_REASONS      = 12;
  localparam logic [31:0] ID_VALUE           = 32'h5346534D;
  localparam logic [31:0] VERSION_MAIN       = 32'h000A2064;
  localparam logic [31:0] VERSION_EDGE       = 32'h01071042;
  localparam int          STATUS_MODE_CHANGE = 1;
  localparam int          CHANGE_BOUND       = 1500;
  localparam int          STARVE_LIMIT       = 32;

  // Pools and floors of the partition, by resource index
  localparam int POOL_MAIN [11] = '{40, 163, 95, 32, 48, 32, 32, 32, 32, 16, 32};
  localparam int POOL_EDGE [10] = '{24, 129, 95, 16, 32, 24, 24, 32, 24, 16};
  localparam int FLOOR     [11] = '{2, 6, 6, 0, 1, 1, 1, 1, 1, 1, 1};

  typedef enum int {
    SETUP_IDLE,
    SETUP_APPLY,
    SETUP_MODE,
    SETUP_POLL,
    SETUP_DONE
  } setup_e;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_state      state;
  sf_tb_frontend   front_end;
  sf_tb_lsq        lsq;
  sf_tb_exec       units;
  sf_tb_retire     monitor;
  sf_tb_retire_walk retire_walk;
  sf_tb_walks      walks;
  sf_tb_starve     starve;
  sf_tb_walk_long  walk_long;
  sf_tb_replay_mon replay_mon;
  sf_tb_retire_mispredict retire_mispredict;
  sf_tb_replay_count replay_count;
  sf_tb_stall      stall;
  sf_tb_apb        apb;
  sf_tb_reconfig   reconfig;
  sf_tb_kill_cancel kill_cancel;
  sf_tb_regs       regs;
  sf_tb_bound_regs bound_regs;
  sf_tb_slots      slots;
  sf_tb_acct       acct;
  sf_tb_power      power;
  sf_tb_rob_limit  rob_limit;
  sf_tb_zero_refill zero_refill;
  sf_tb_long_refill long_refill;
  sf_tb_rob_kill   rob_kill;

  int              reset_left;
  bit              reset_first;
  bit              first_after_reset;
  int              resets_done;
  longint          start_cycle;
  longint          end_cycle = -1;

  // Set-up of mode and partition
  setup_e          setup_state;
  sf_tb_apb_xfer   setup_last;
  sf_tb_apb_xfer   status_read;
  sf_tb_apb_xfer   thread_read;
  longint          mode_write_cycle;
  longint          setup_cycles;
  int              limit   [NUM_THREADS][NUM_RES];
  int              reserve [NUM_THREADS][NUM_RES];

  // Rate window, while every running thread still has ops to fetch
  longint          window_start;
  longint          window_end;
  longint          window_accepted_start;
  longint          window_accepted_end;
  longint          window_thread_start [NUM_THREADS];
  longint          window_thread_end   [NUM_THREADS];
  sf_tb_apb_xfer   stall_reads [NUM_THREADS][STALL_REASONS+1];
  sf_tb_apb_xfer   occ_reads [$];
  int              occ_thread [$];
  int              occ_max [NUM_THREADS];
  int              occ_full_samples;

  function new(virtual sf_tb_if vif);
    this.vif = vif;
    cfg       = new();
    state     = cfg.state;
    front_end = new(vif, cfg);
    lsq       = new(vif, cfg);
    units     = new(vif, cfg, lsq);
    monitor   = new(vif, lsq, state);
    retire_walk = new(vif, cfg, units);
    walks     = new(vif, units);
    starve    = new(vif, cfg, front_end, lsq);
    replay_mon = new(vif);
    apb       = new(vif);
    walk_long = new(vif, cfg, units, apb, starve, front_end);
    reconfig  = new(vif, cfg, apb);
    reconfig.units = units;
    reconfig.starve = starve;
    reconfig.walks = walks;
    kill_cancel = new(vif, cfg, units, reconfig);
    regs      = new(vif, cfg, apb);
    bound_regs = new(vif, cfg, apb);
    stall     = new(vif, cfg, apb);
    slots     = new(vif, cfg);
    acct      = new(vif, cfg, apb);
    acct.units = units;
    retire_mispredict = new(vif, cfg, units);
    replay_count = new(vif, cfg, units, apb, replay_mon);
    power     = new(vif, state);
    rob_limit   = new(vif, cfg, units);
    zero_refill = new(vif, cfg, units);
    long_refill = new(vif, cfg, lsq);
    rob_kill    = new(vif, cfg, units, apb);
    monitor.verbose = cfg.verbose;
  endfunction

  static function int pool(int r);
    return EDGE_BUILD ? POOL_EDGE[r] : POOL_MAIN[r];
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  function void setup();
    process::self().srandom(cfg.seed);
    if (sfm_init(NUM_THREADS, WIDTH, SEQ_W, INT_PREGS, FP_PREGS, int'(MOVE_ELIM), int'(EDGE_BUILD),
                 cfg.seed) != 0)
      $fatal(1, "reference model rejected the build sizes");
    sfm_set_knobs(cfg.mispredict, cfg.exceptions, cfg.refetches);
    if (cfg.thread_exc != "") begin
      int rates [NUM_THREADS];
      sf_tb_parse_list(cfg.thread_exc, rates);
      foreach (rates[t]) sfm_set_thread_exc(t, rates[t]);
    end
    sfm_set_wrong_path(cfg.wrong_min, cfg.wrong_max);
    sfm_set_oracle(int'(cfg.oracle));
    if (cfg.predicted_thread >= 0) sfm_set_oracle_thread(cfg.predicted_thread, 1);
    for (int p = 0; p < NUM_PORTS; p++)
      sfm_set_port_classes(p, int'(PORT_CLASSES[p]));
    if (cfg.mode != 1 && cfg.mode != 2 && cfg.mode != 4)
      $fatal(1, "SMT mode %0d is not 1, 2 or 4", cfg.mode);
    if (cfg.programs[0] == "")
      $fatal(1, "no program given for thread 0 (+prog= or +prog0=)");
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (cfg.programs[t] == "") continue;
      if (t >= cfg.mode)
        $fatal(1, "thread %0d has a program but SMT mode %0d keeps it offline", t, cfg.mode);
      if (sfm_load_trace(t, cfg.programs[t]) <= 0)
        $fatal(1, "cannot load the commit trace %s", cfg.programs[t]);
      state.running[t] = 1'b1;
    end
    state.mode = cfg.mode;
    partition();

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

  // Limits default to an even share of each pool among the threads of the
  // mode, and reserves to their floors. Plusargs replace either per thread.
  function void partition();
    int values [NUM_THREADS];

    for (int r = 0; r < NUM_RES; r++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        limit[t][r]   = (cfg.mode == 1 || cfg.keep_limits) ? pool(r) : pool(r) / cfg.mode;
        reserve[t][r] = FLOOR[r];
      end
      if (cfg.limits.exists(r)) begin
        sf_tb_parse_list(cfg.limits[r], values);
        foreach (values[t]) limit[t][r] = values[t];
      end
      if (cfg.reserves.exists(r)) begin
        sf_tb_parse_list(cfg.reserves[r], values);
        foreach (values[t]) reserve[t][r] = values[t];
      end
    end
    if (cfg.no_checkpoints) limit[0][CKPT_RES] = 0;
    walk_long.set_partition(limit[cfg.walk_tid][ROB_RES], limit[cfg.walk_tid][CKPT_RES],
                            starve_bound());
    for (int t = 0; t < NUM_THREADS; t++)
      for (int r = 0; r < NUM_RES; r++) begin
        starve.set_limit(t, r, limit[t][r]);
        starve.set_reserve(t, r, reserve[t][r]);
      end
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_limit.set_limit(t, limit[t][ROB_RES]);
      rob_kill.set_partition(t, limit[t][ROB_RES], reserve[t][ROB_RES]);
    end
  endfunction

  // Limits in force for the wait monitor. The reconfiguration class starts
  // from the even shares and does not see the set-up partition, so the lower
  // limit and the higher reserve of the two are taken. While a lowered limit
  // leaves the integer free list short of the limits in force, rename may
  // wait for a free register, so no integer room is judged then.
  function void follow_limits();
    if (!reconfig.enabled) return;
    for (int t = 0; t < NUM_THREADS; t++)
      for (int r = 0; r < NUM_RES; r++) begin
        int limit_now   = (reconfig.live_limit[t][r] < limit[t][r]) ?
                          reconfig.live_limit[t][r] : limit[t][r];
        int reserve_now = (reconfig.live_reserve[t][r] > reserve[t][r]) ?
                          reconfig.live_reserve[t][r] : reserve[t][r];
        if (reconfig.pool_short && r == 1) limit_now = 0;
        if (starve.limit[t][r] != limit_now) starve.set_limit(t, r, limit_now);
        if (starve.reserve[t][r] != reserve_now) starve.set_reserve(t, r, reserve_now);
      end
  endfunction

  // Branch packets show the checkpoint taken at rename, for the fallback count
  function void branch_checkpoints();
    for (int p = 0; p < NUM_PORTS; p++)
      if (vif.is_valid[p] && vif.is_pkt[p].cls == OC_BRANCH && int'(vif.is_pkt[p].tid) < NUM_THREADS)
        sfm_branch_ckpt(int'(vif.is_pkt[p].tid), int'(vif.is_pkt[p].seq),
                        int'(vif.is_pkt[p].ckpt_valid));
  endfunction

  function bit partition_written();
    if (cfg.keep_limits) return 1'b0;
    return cfg.mode != 1 || cfg.limits.size() > 0 || cfg.reserves.size() > 0 ||
           cfg.weights != "" || cfg.starve_bound != 0 || cfg.no_checkpoints;
  endfunction

  // Bound in force after the set-up apply, which a bound outside the legal
  // range refuses
  function int starve_bound();
    int value = sf_tb_bound_regs::stored(cfg.starve_bound);
    return sf_tb_bound_regs::legal(value) ? value : sfr_const("STARVE_BOUND_RESET");
  endfunction

  function logic [31:0] weight_word();
    int          values [NUM_THREADS];
    logic [31:0] word = '0;

    sf_tb_parse_list(cfg.weights, values);
    foreach (values[t]) word[4*t +: 4] = 4'(values[t]);
    return word;
  endfunction

  function void reset_models();
    sfm_reset();
    state.reset();
    front_end.reset();
    lsq.reset();
    units.reset();
    monitor.reset();
    retire_walk.reset();
    walks.reset();
    starve.reset();
    walk_long.reset();
    replay_mon.reset();
    retire_mispredict.reset();
    replay_count.reset();
    reconfig.reset();
    kill_cancel.reset();
    regs.reset();
    bound_regs.reset();
    stall.reset();
    slots.reset();
    acct.reset();
    rob_limit.reset();
    zero_refill.reset();
    long_refill.reset();
    rob_kill.reset();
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
    setup_state  = SETUP_IDLE;
    setup_cycles = 0;
    window_start = -1;
    window_end   = -1;
    occ_reads.delete();
    occ_thread.delete();
    foreach (occ_max[t]) occ_max[t] = 0;
    occ_full_samples = 0;
  endfunction

  // Occupancy of one resource, read back to back while the threads run,
  // because a peak can last only a few cycles
  function void sample_occupancy();
    while (occ_reads.size() > 0 && occ_reads[0].done) begin
      int t = occ_thread.pop_front();
      sf_tb_apb_xfer x = occ_reads.pop_front();
      if (int'(x.rdata) > occ_max[t]) occ_max[t] = int'(x.rdata);
      if (t == cfg.expect_full && int'(x.rdata) + WIDTH >= limit[t][cfg.watch_res]) occ_full_samples++;
    end
    if (cfg.watch_res < 0 || !state.config_done || occ_reads.size() > 0) return;

    // The thread that must fill its limit is read between every other read,
    // so that its peak is seen to within two reads whatever its timing
    for (int t = 0; t < cfg.mode; t++) begin
      if (cfg.expect_full >= 0 && t != cfg.expect_full) push_occ_read(cfg.expect_full);
      push_occ_read(t);
    end
  endfunction

  function void push_occ_read(int t);
    occ_reads.push_back(apb.read(OCC_BASE + 12'(THREAD_STRIDE * t + 4 * cfg.watch_res)));
    occ_thread.push_back(t);
  endfunction

  // ---------------------------------------------------------------------------
  // Mode and partition set-up
  // ---------------------------------------------------------------------------
  // The shadow partition is applied in mode 1 first, where only thread 0
  // counts against the pools, and the mode is raised after it. Raising the
  // mode with the reset limits in force (+keep_limits) leaves every thread
  // free to take a whole pool beyond the reserves of the others, which no
  // later apply could keep.
  function void setup_step();
    logic [31:0] expect_threads = '0;

    case (setup_state)
      SETUP_IDLE: begin
        if (partition_written()) begin
          for (int t = 0; t < NUM_THREADS; t++)
            for (int r = 0; r < NUM_RES; r++) begin
              apb.push(1'b1, LIMIT_BASE + 12'(THREAD_STRIDE * t + 4 * r), 32'(limit[t][r]));
              apb.push(1'b1, RESERVE_BASE + 12'(THREAD_STRIDE * t + 4 * r), 32'(reserve[t][r]));
            end
          if (cfg.weights != "") apb.push(1'b1, WEIGHT_ADDR, weight_word());
          if (cfg.starve_bound != 0) apb.push(1'b1, STARVE_BOUND_ADDR, 32'(cfg.starve_bound));
          setup_last = apb.write(APPLY_ADDR, 32'h1);
          for (int t = 0; t < NUM_THREADS; t++) begin
            apb.push(1'b0, LIMIT_LIVE_BASE + 12'(THREAD_STRIDE * t + 4 * 1), '0, 1'b1,
                     32'(limit[t][1]));
            apb.push(1'b0, RESERVE_LIVE_BASE + 12'(THREAD_STRIDE * t + 4 * 1), '0, 1'b1,
                     32'(reserve[t][1]));
            apb.push(1'b0, LIMIT_LIVE_BASE + 12'(THREAD_STRIDE * t + 4 * CKPT_RES), '0, 1'b1,
                     32'(limit[t][CKPT_RES]));
          end
          if (cfg.weights != "") apb.push(1'b0, WEIGHT_LIVE_ADDR, '0, 1'b1, weight_word());
          if (cfg.bound_check) apb.push(1'b0, STARVE_LIVE_ADDR, '0, 1'b1, 32'(starve_bound()));
          setup_state = SETUP_APPLY;
        end else begin
          setup_state = SETUP_MODE;
        end
      end

      SETUP_APPLY: begin
        if (setup_last.done) setup_state = SETUP_MODE;
      end

      SETUP_MODE: begin
        if (cfg.mode == 1) begin
          setup_done();
        end else if (apb.idle()) begin
          setup_last  = apb.write(MODE_ADDR, 32'(cfg.mode));
          setup_state = SETUP_POLL;
        end
      end

      SETUP_POLL: begin
        if (!setup_last.done) return;
        if (mode_write_cycle < 0) begin
          mode_write_cycle = setup_last.done_cycle;

          // The threads may turn active from the second cycle after the write
          for (int t = 0; t < cfg.mode; t++) state.may_accept[t] = 1'b1;
        end
        if (thread_read != null && !thread_read.done) return;
        if (status_read != null && !status_read.rdata[STATUS_MODE_CHANGE]) begin
          for (int t = 0; t < cfg.mode; t++) expect_threads[4*t +: 4] = 4'h1;
          if (thread_read.rdata != expect_threads)
            tb_error($sformatf("THREAD_STATE 0x%08h after the mode change, expected 0x%08h",
                               thread_read.rdata, expect_threads));
          $display("[tb] cycle %0d: SMT mode %0d in force, %0d cycles after the write",
                   tb_cycle, cfg.mode, status_read.done_cycle - mode_write_cycle);
          setup_done();
          return;
        end
        if (tb_cycle - mode_write_cycle > 64'(CHANGE_BOUND)) begin
          tb_error($sformatf("mode change to %0d still in progress after %0d cycles", cfg.mode,
                             CHANGE_BOUND));
          setup_done();
          return;
        end
        status_read = apb.read(STATUS_ADDR);
        thread_read = apb.read(THREAD_STATE_ADDR);
      end

      default: ;
    endcase
  endfunction

  function void setup_done();
    setup_state       = SETUP_DONE;
    state.config_done = 1'b1;
    window_start      = tb_cycle;
    window_accepted_start = state.total_accepted();
    foreach (window_thread_start[t]) window_thread_start[t] = state.accepted[t];

    // Credit limits in force, unless another class changes the partition
    if (!reconfig.enabled && regs.scenario == "")
      for (int t = 0; t < NUM_THREADS; t++)
        lsq.set_limits(t, limit[t][LD_CREDIT_RES], limit[t][ST_CREDIT_RES]);

    if (cfg.grant_cut_length > 0) begin
      lsq.cut_from = tb_cycle + 64'(cfg.grant_cut_start);
      lsq.cut_to   = lsq.cut_from + 64'(cfg.grant_cut_length);
    end
    stall.plan(tb_cycle);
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

    // Power-up reset of a few edges, held from time zero. The first reset
    // cycle seen here already follows a reset edge, so every output is
    // checked in it.
    if (power.edges > 0) begin
      reset_left        = power.edges - 1;
      reset_first       = 1'b0;
      first_after_reset = (reset_left == 0);
      power.start();
    end

    forever begin
      @(negedge vif.clk);
      tb_cycle++;
      sfm_set_cycle(tb_cycle);

      // Reset in mid-traffic
      if (cfg.reset_at != 0 && tb_cycle == 64'(cfg.reset_at) && resets_done == 0) begin
        reset_left  = cfg.reset_length;
        reset_first = 1'b1;
        resets_done++;
        done_at     = -1;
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
        start_cycle      = tb_cycle;
        mode_write_cycle = -1;
        status_read      = null;
        thread_read      = null;
        if (!vif.in_ready[0]) tb_error("in_ready[0] low in the first cycle after reset");
        for (int t = 1; t < NUM_THREADS; t++)
          if (vif.in_ready[t])
            tb_error($sformatf("in_ready[%0d] high in the first cycle after reset", t));
      end

      power.step(first_after_reset);
      if (setup_state != SETUP_DONE) setup_step();
      monitor.step();
      walks.step();
      rob_limit.step();
      units.step();
      zero_refill.step();
      long_refill.step();
      rob_kill.step();
      kill_cancel.step();
      retire_walk.step();
      walk_long.step();
      replay_mon.step();
      retire_mispredict.step();
      replay_count.step();
      lsq.step(1'b1);
      front_end.step();
      follow_limits();
      branch_checkpoints();
      starve.step();
      stall.step();
      if (done_at < 0) sample_occupancy();
      reconfig.step();
      regs.step();
      acct.step();
      if (done_at >= 0) acct.end_step();
      bound_regs.step();
      apb.step();
      sfm_end_cycle();
      first_after_reset = 1'b0;
      rate_window();
      slots.step(slot_first(), slot_last());

      // Verdict
      if (sfm_errors() + tb_errors >= cfg.max_errors) finish("errors found");
      if (done_at < 0 && programs_done() && setup_state == SETUP_DONE && reconfig.done() &&
          regs.done() && stall.done() && bound_regs.done() && rob_kill.done()) begin
        done_at   = tb_cycle;
        end_cycle = tb_cycle;
      end
      // A rate test stops at the end of its window. Its front ends are then
      // held until nothing is in flight, for the register count, but the
      // event counters are not compared, because the window ends at a
      // different point of each program.
      if (cfg.window_stop && window_end >= 0 && done_at < 0 && stall.done()) begin
        if (end_cycle < 0) end_cycle = tb_cycle;
        acct.start_drain();
        if (acct.drained()) done_at = tb_cycle;
        if (acct.drain_expired()) begin
          tb_error("ops still in flight long after the front ends were held");
          finish("drain");
        end
      end
      if (done_at >= 0 && tb_cycle == done_at + 20 && !cfg.window_stop) read_counters();
      if (done_at >= 0 && tb_cycle >= done_at + 50 && apb.idle() && acct.end_done()) finish("");
      // The register count may wait up to the progress bound for releases
      if (done_at >= 0 && tb_cycle >= done_at + 4000) begin
        if (!acct.end_done())
          tb_error("the threads never drained, so the register count could not be taken");
        else
          tb_error("register accesses still pending at the end");
        finish("");
      end
      if (done_at < 0) watchdog();
      if (tb_cycle >= 64'(cfg.max_cycles)) begin
        tb_error("cycle limit reached");
        finish("cycle limit");
      end
    end
  endtask

  function bit programs_done();
    for (int t = 0; t < NUM_THREADS; t++)
      if (state.running[t] && sfm_done(t) == 0) return 1'b0;
    return 1'b1;
  endfunction

  // A thread that is fed and has not finished must keep retiring
  function void watchdog();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!state.running[t] || state.hold[t] || (sfm_done(t) != 0)) continue;
      if (tb_cycle - state.last_retire[t] > 64'(cfg.watchdog)) begin
        tb_error($sformatf("watchdog: thread %0d retired nothing for %0d cycles (%0d of its program retired)",
                           t, cfg.watchdog, sfm_retired(t)));
        sfm_describe_oldest(t);
        finish("watchdog");
      end
    end
  endfunction

  // Event counters against the ports. A kill removes staged ops before
  // rename and cancelled ops before their reissue, and neither shows at the
  // ports, so for a killed thread each counter is held to a range:
  //
  //   renamed   retired plus killed ops that issued, up to ops accepted
  //   replayed  reissues on the ports, up to cancels on the ports
  //   fallback  branch packets without a checkpoint, plus killed branches
  //             that never issued
  //
  // A thread with no kills has every accepted op renamed and issued, so
  // each range closes on one value. A divide sent again after a divider
  // reject is left out of the lower end and kept in the upper, because the
  // specification does not say whether it is a replay.
  //
  // With every program retired no thread has an op in flight, so each
  // thread holds none of any resource but the ROB segment of its last op.
  // That shows registers, checkpoints, queue entries and credits all
  // returned to their pools.
  localparam int COUNT_KINDS = 3;

  sf_tb_apb_xfer   count_reads [NUM_THREADS][COUNT_KINDS];
  longint          count_low   [NUM_THREADS][COUNT_KINDS];
  longint          count_high  [NUM_THREADS][COUNT_KINDS];

  function void read_counters();
    int index [COUNT_KINDS] = '{COUNT_RENAMED, COUNT_REPLAYED, COUNT_FALLBACK};

    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [11:0] base = COUNTER_BASE + 12'(THREAD_STRIDE * t);
      apb.push(1'b0, base + 12'(4 * COUNT_RETIRED), '0, 1'b1, 32'(state.retired[t]));

      // Ranges from the ports
      count_low[t][0]  = state.retired[t] + 64'(sfm_killed_issued(t));
      count_high[t][0] = state.accepted[t];
      count_low[t][1]  = units.replays_of[t] - units.div_reissues_of[t];
      count_high[t][1] = replay_mon.cancels_of[t];
      count_low[t][2]  = 64'(sfm_fallbacks(t));
      count_high[t][2] = 64'(sfm_fallbacks(t)) + 64'(sfm_killed_branches(t));
      if (state.kills[t] == 0) begin
        count_low[t][0] = state.accepted[t];
        count_high[t][1] = units.replays_of[t];
      end
      for (int k = 0; k < COUNT_KINDS; k++) count_reads[t][k] = apb.read(base + 12'(4 * index[k]));

      for (int r = 0; r < NUM_RES; r++)
        if (r != ROB_RES) apb.push(1'b0, OCC_BASE + 12'(THREAD_STRIDE * t + 4 * r), '0, 1'b1, '0);
    end
  endfunction

  static function string count_name(int k);
    case (k)
      0:       return "renamed";
      1:       return "replayed";
      default: return "fallback";
    endcase
  endfunction

  function void check_counters();
    string build = EDGE_BUILD ? "edge" : "main";

    for (int t = 0; t < NUM_THREADS; t++) begin
      string line = "";
      for (int k = 0; k < COUNT_KINDS; k++) begin
        sf_tb_apb_xfer x = count_reads[t][k];
        longint        v;

        if (x == null || !x.done) return;
        v    = longint'(x.rdata);
        line = {line, $sformatf(" %s %0d in %0d..%0d", count_name(k), v, count_low[t][k],
                                count_high[t][k])};
        if (count_low[t][k] > count_high[t][k])
          tb_error($sformatf("thread %0d: %s range %0d..%0d is empty", t, count_name(k),
                             count_low[t][k], count_high[t][k]));
        else if (v < count_low[t][k] || v > count_high[t][k])
          tb_error($sformatf("thread %0d: %s counter reads %0d, the ports give %0d..%0d (kills %0d)",
                             t, count_name(k), v, count_low[t][k], count_high[t][k],
                             state.kills[t]));
      end
      $display("MEASURE %s %s thread%0d_counts kills %0d%s", cfg.test_name, build, t,
               state.kills[t], line);
    end
  endfunction

  // The rate of one thread runs from reset to the end, that of several over
  // the rate window
  function longint slot_first();
    if (cfg.mode == 1) return start_cycle;
    return (window_start >= 0) ? window_start + 1 : -1;
  endfunction

  function longint slot_last();
    if (cfg.mode == 1) return end_cycle;
    return window_end;
  endfunction

  function void rate_window();
    if (window_start < 0 || window_end >= 0) return;
    for (int t = 0; t < NUM_THREADS; t++)
      if (state.running[t] && (sfm_fe_remaining(t) == 0 ||
          (cfg.window_stop && tb_cycle - window_start >= 64'(cfg.window_min)))) begin
        window_end            = tb_cycle;
        window_accepted_end   = state.total_accepted();
        foreach (window_thread_end[u]) window_thread_end[u] = state.accepted[u];
        if (cfg.read_stalls)
          for (int u = 0; u < cfg.mode; u++)
            for (int reason = 1; reason <= STALL_REASONS; reason++)
              stall_reads[u][reason] = apb.read(COUNTER_BASE + 12'(THREAD_STRIDE * u +
                                                4 * (COUNT_STALL + reason)));
        return;
      end
  endfunction

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  // Rates cover the cycles from the first one after the last reset to the
  // retire of the last program's last op, or to the stop of a failing test.
  // The window rate covers the cycles from the end of the set-up until the
  // first thread has fetched its whole program.
  function void measure();
    string  build  = EDGE_BUILD ? "edge" : "main";
    longint last   = (end_cycle >= 0) ? end_cycle : tb_cycle;
    longint cycles = last - start_cycle + 1;
    real    replay_fraction;
    int     moves  = 0;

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
    $display("MEASURE %s %s port_cancels %0d reissues %0d of %0d packets", cfg.test_name,
             build, replay_mon.cancels, replay_mon.reissues, replay_mon.packets);
    begin
      string line = "";
      foreach (replay_mon.port_packets[p])
        line = {line, $sformatf(" %.3f", real'(replay_mon.port_packets[p]) / real'(cycles))};
      $display("MEASURE %s %s packets_per_cycle_by_port%s", cfg.test_name, build, line);
    end
    if (cfg.mode > 1) begin
      for (int t = 0; t < cfg.mode; t++)
        $display("MEASURE %s %s thread%0d_accepted %0d retired %0d kills %0d", cfg.test_name,
                 build, t, state.accepted[t], state.retired[t], state.kills[t]);
      for (int t = 0; t < cfg.mode; t++)
        $display("MEASURE %s %s thread%0d_slots_held_max load %0d of %0d store %0d of %0d",
                 cfg.test_name, build, t, lsq.ld_peak[t], lsq.ld_limit[t], lsq.st_peak[t],
                 lsq.st_limit[t]);
      measure_window(build);
    end

    // Starvation bound of the requirements
    starve.finish();
    if (cfg.mode > 1) begin
      starve.report(build, cfg.mode);
      for (int t = 0; t < cfg.mode; t++)
        $display("MEASURE %s %s thread%0d_rename_wait_max %0d cycle %0d", cfg.test_name, build,
                 t, starve.wait_max[t], starve.wait_end[t]);
      $display("MEASURE %s %s rename_wait_max %0d", cfg.test_name, build, starve.worst());
      if (starve.worst() > STARVE_LIMIT)
        tb_error($sformatf("a ready thread waited %0d cycles for a rename slot, the bound is %0d",
                           starve.worst(), STARVE_LIMIT));
      if (cfg.bound_check) starve.check_bound(build, cfg.mode, starve_bound());
    end

    // Occupancy reached by each thread, from the engine's own registers
    if (cfg.watch_res >= 0) begin
      for (int t = 0; t < cfg.mode; t++)
        $display("MEASURE %s %s thread%0d_occupancy_max_res%0d %0d of limit %0d", cfg.test_name,
                 build, t, cfg.watch_res, occ_max[t], limit[t][cfg.watch_res]);
      if (cfg.expect_full >= 0)
        $display("MEASURE %s %s thread%0d_samples_within_a_group_of_limit %0d", cfg.test_name,
                 build, cfg.expect_full, occ_full_samples);
      if (cfg.expect_full >= 0 &&
          occ_max[cfg.expect_full] + WIDTH < limit[cfg.expect_full][cfg.watch_res])
        tb_error($sformatf("thread %0d never came within a group of its limit of resource %0d",
                           cfg.expect_full, cfg.watch_res));
    end

    // Coincident kills
    $display("MEASURE %s %s mispredict_exception_cycles %0d", cfg.test_name, build,
             units.mix_cycles);
    $display("MEASURE %s %s all_thread_kill_cycles %0d", cfg.test_name, build,
             units.all_kill_cycles);
    if (cfg.steer_all)
      $display("MEASURE %s %s all_thread_kill_aims %0d", cfg.test_name, build,
               units.all_kill_aims);
    $display("MEASURE %s %s miss_flush_cycles %0d", cfg.test_name, build,
             units.miss_flush_cycles);
    for (int t = 0; t < NUM_THREADS; t++) moves += sfm_moves_across_mispredict(t);
    $display("MEASURE %s %s moves_across_mispredict %0d", cfg.test_name, build, moves);
    $display("MEASURE %s %s killed_load_responses %0d", cfg.test_name, build,
             units.kill_responses);
    $display("MEASURE %s %s divider_rejects int %0d fp %0d reissued %0d", cfg.test_name, build,
             units.rejects_of[0], units.rejects_of[1], units.div_reissues);
    if (units.kill_responses < 64'(cfg.expect_resp_in_kill))
      tb_error($sformatf("a load was answered in the cycle of its kill %0d times, %0d needed",
                         units.kill_responses, cfg.expect_resp_in_kill));
    for (int k = 0; k < 2; k++)
      if (units.rejects_of[k] < 64'(cfg.expect_div_rejects))
        tb_error($sformatf("the %s divider rejected %0d divides, %0d needed", k != 0 ? "FP" : "integer",
                           units.rejects_of[k], cfg.expect_div_rejects));
    if (units.miss_flush_cycles < 64'(cfg.expect_miss_flush))
      tb_error($sformatf("a load miss met its own flush %0d times, %0d needed",
                         units.miss_flush_cycles, cfg.expect_miss_flush));
    if (moves < cfg.expect_move_ckpt)
      tb_error($sformatf("%0d eliminated moves outlived a checkpoint restore, %0d needed", moves,
                         cfg.expect_move_ckpt));
    if (cfg.steer) begin
      string aims  = "";
      string hits  = "";
      string seen  = "";
      for (int d = sf_tb_exec::TRAP_DELAY_MIN; d <= sf_tb_exec::TRAP_DELAY_MAX; d++) begin
        aims = {aims, $sformatf(" %0d", units.offset_aims[d])};
        hits = {hits, $sformatf(" %0d", units.offset_hits[d])};
        seen = {seen, $sformatf(" %0d", units.trap_delays[d])};
      end
      $display("[tb] steering: %0d loads held, %0d released, %0d mispredicts forced, %0d cycles with two threads held",
               units.steered_holds, units.steered_releases, units.forced_mispredicts,
               units.held_pair_cycles);
      $display("MEASURE %s %s steered_offsets %0d..%0d aims%s landed%s traps_seen%s", cfg.test_name,
               build, sf_tb_exec::TRAP_DELAY_MIN, sf_tb_exec::TRAP_DELAY_MAX, aims, hits, seen);
    end
    if (units.mix_cycles < 64'(cfg.expect_mix))
      tb_error($sformatf("a mispredict kill and an exception kill of another thread met in %0d cycles, %0d needed",
                         units.mix_cycles, cfg.expect_mix));
    if (units.all_kill_cycles < 64'(cfg.expect_all))
      tb_error($sformatf("every thread was killed in one cycle %0d times, %0d needed",
                         units.all_kill_cycles, cfg.expect_all));

    slots.report(build, slot_first(), (slot_last() >= 0) ? slot_last() : tb_cycle);

    // Replay target of the requirements
    if (cfg.replay_max >= 0 && units.replays * 1000 >= longint'(cfg.replay_max) * units.issues)
      tb_error($sformatf("replayed issues %0d of %0d, the target is under %0d permille",
                         units.replays, units.issues, cfg.replay_max));
    if (cfg.replay_max >= 0 && units.issues == 0)
      tb_error("no issues to measure the replay fraction on");
  endfunction

  function void measure_window(string build);
    longint cycles;
    real    rate;

    if (window_start < 0) begin
      $display("MEASURE %s %s window_cycles 0", cfg.test_name, build);
      if (cfg.rate_min >= 0) tb_error("the set-up never completed, so no rate was measured");
      return;
    end
    if (window_end < 0) begin
      window_end          = tb_cycle;
      window_accepted_end = state.total_accepted();
      foreach (window_thread_end[t]) window_thread_end[t] = state.accepted[t];
    end
    cycles = window_end - window_start;
    if (cycles < 1) cycles = 1;
    rate = real'(window_accepted_end - window_accepted_start) / real'(cycles);
    $display("MEASURE %s %s window_cycles %0d", cfg.test_name, build, cycles);
    $display("MEASURE %s %s window_renamed_per_cycle %.3f", cfg.test_name, build, rate);
    for (int t = 0; t < cfg.mode; t++)
      $display("MEASURE %s %s window_thread%0d_share %.3f", cfg.test_name, build, t,
               real'(window_thread_end[t] - window_thread_start[t]) /
               real'(window_accepted_end - window_accepted_start + 1));

    // Stall reasons from the engine's own counters, since reset
    if (cfg.read_stalls)
      for (int t = 0; t < cfg.mode; t++) begin
        string line = "";
        for (int reason = 1; reason <= STALL_REASONS; reason++)
          line = {line, $sformatf(" %0d", (stall_reads[t][reason] != null &&
                                           stall_reads[t][reason].done) ?
                                          stall_reads[t][reason].rdata : -1)};
        $display("MEASURE %s %s thread%0d_stall_cycles_by_reason%s", cfg.test_name, build, t,
                 line);
      end

    // A heavier thread gets the larger share when the programs are alike
    if (cfg.weights != "") begin
      int values [NUM_THREADS];
      sf_tb_parse_list(cfg.weights, values);
      for (int i = 0; i < cfg.mode; i++)
        for (int j = 0; j < cfg.mode; j++)
          if (values[i] > values[j] && cfg.programs[i] == cfg.programs[j] &&
              window_thread_end[i] - window_thread_start[i] <=
              window_thread_end[j] - window_thread_start[j])
            tb_error($sformatf("thread %0d of weight %0d renamed %0d ops, thread %0d of weight %0d renamed %0d",
                               i, values[i], window_thread_end[i] - window_thread_start[i], j,
                               values[j], window_thread_end[j] - window_thread_start[j]));
    end

    // Rename rate target of the requirements
    if (cfg.rate_min >= 0 && cycles < 64'(cfg.window_min))
      tb_error($sformatf("rate window of %0d cycles, at least %0d needed", cycles,
                         cfg.window_min));
    if (cfg.rate_min >= 0 && rate * 1000.0 < real'(cfg.rate_min))
      tb_error($sformatf("%.3f ops renamed per cycle, the target is at least %.3f", rate,
                         real'(cfg.rate_min) / 1000.0));
  endfunction

  function void finish(string why);
    int errors;

    check_counters();
    measure();
    retire_walk.report(EDGE_BUILD ? "edge" : "main");
    walk_long.report(EDGE_BUILD ? "edge" : "main");
    retire_mispredict.report(EDGE_BUILD ? "edge" : "main");
    replay_count.report(EDGE_BUILD ? "edge" : "main");
    reconfig.report();
    kill_cancel.report();
    regs.report();
    bound_regs.report();
    stall.report();
    acct.report();
    power.report(cfg.test_name, EDGE_BUILD ? "edge" : "main");
    rob_limit.report();
    zero_refill.report();
    long_refill.report();
    rob_kill.report();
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
