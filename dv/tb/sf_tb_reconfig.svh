// =============================================================================
// sf_tb_reconfig.svh : reconfiguration traffic and checks
// =============================================================================

// One apply of a stream and the read that shows it in force
class sf_tb_stream_apply;

  sf_tb_apb_xfer apply;
  sf_tb_apb_xfer read;
  logic [11:0]   addr;
  logic [31:0]   value;
  bit            excuses;
  bit            noted;

endclass

class sf_tb_reconfig;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] MODE_ADDR         = 12'h008;
  localparam logic [11:0] CTRL_ADDR         = 12'h00C;
  localparam logic [11:0] BOUND_ADDR        = 12'h010;
  localparam logic [11:0] STATUS_ADDR       = 12'h014;
  localparam logic [11:0] ERROR_ADDR        = 12'h018;
  localparam logic [11:0] THREAD_STATE_ADDR = 12'h024;
  localparam logic [11:0] APPLY_ADDR        = 12'h028;
  localparam logic [11:0] FENCE_ADDR        = 12'h02C;
  localparam logic [11:0] FENCE_STATE_ADDR  = 12'h030;
  localparam logic [11:0] WEIGHT_ADDR       = 12'h038;
  localparam logic [11:0] STARVE_ADDR       = 12'h03C;
  localparam logic [11:0] WEIGHT_LIVE_ADDR  = 12'h040;
  localparam logic [11:0] THREAD_REQ_ADDR   = 12'h048;
  localparam logic [11:0] LIMIT_BASE        = 12'h200;
  localparam logic [11:0] RESERVE_BASE      = 12'h240;
  localparam logic [11:0] LIMIT_LIVE_BASE   = 12'h400;
  localparam logic [11:0] RESERVE_LIVE_BASE = 12'h440;
  localparam logic [11:0] OCC_BASE          = 12'h600;
  localparam logic [11:0] THREAD_STRIDE     = 12'h080;

  localparam int ERR_BUSY          = 3;
  localparam int ERR_FENCE         = 4;
  localparam int ERR_RESERVE_LIMIT = 5;
  localparam int ERR_RESERVE_POOL  = 6;
  localparam int ERR_FLOOR         = 7;
  localparam int ERR_LIMIT_POOL    = 8;
  localparam int ERR_RANGE         = 9;

  localparam int ST_OFFLINE   = 0;
  localparam int ST_ACTIVE    = 1;
  localparam int ST_STOPPING  = 2;
  localparam int ST_PARKED    = 3;
  localparam int ST_RELEASING = 4;

  localparam logic [31:0] STATUS_BUSY  = 32'h1;
  localparam logic [31:0] STATUS_MODE  = 32'h2;
  localparam int          REQ_PARK_ACK    = 8;
  localparam int          REQ_OFFLINE     = 16;
  localparam int          REQ_OFFLINE_ACK = 24;

  localparam int RES_ROB   = 0;
  localparam int RES_IREG  = 1;
  localparam int RES_QUEUE = 6;

  localparam int REPORT_NONE     = 0;
  localparam int REPORT_REQUIRED = 1;
  localparam int REPORT_EITHER   = 2;

  localparam int CHANGE_BOUND = 1500;
  localparam int ACK_SLACK    = 4;
  localparam int HISTORY      = 32768;
  localparam int WINDOW_MIN   = 512;
  localparam int SHARE_WINDOW = 4096;
  localparam int SHARE_MIN    = 80;
  localparam int BEFORE_MIN   = 64;
  localparam int MIX_LEAD     = 3;
  localparam int MIX_AIM_WAIT = 4000;
  localparam int SWEEP_WAIT   = 1000;
  localparam int MIX_BOUND    = 3;
  localparam int DELAY_MIN    = sf_tb_exec::TRAP_DELAY_MIN;
  localparam int DELAY_MAX    = sf_tb_exec::TRAP_DELAY_MAX;
  localparam int STREAM_TAIL  = 64;
  localparam int STREAM_STEP  = 8;
  localparam int FLUSH_AIM    = 8;

  localparam int POOL_MAIN [11] = '{40, 163, 95, 32, 48, 32, 32, 32, 32, 16, 32};
  localparam int POOL_EDGE [10] = '{24, 129, 95, 16, 32, 24, 24, 32, 24, 16};
  localparam int FLOOR     [11] = '{2, 6, 6, 0, 1, 1, 1, 1, 1, 1, 1};

  typedef enum int {
    CH_MODE,
    CH_PARK,
    CH_UNPARK,
    CH_OFFLINE,
    CH_ONLINE,
    CH_FENCE,
    CH_UNFENCE,
    CH_APPLY,
    CH_IRQ,
    CH_STREAM,
    CH_KINDS
  } change_e;

  // One change, its latency and the throughput of the threads it leaves alone
  typedef struct {
    change_e                kind;
    logic [NUM_THREADS-1:0] named;
    longint                 start;
    longint                 finish;
    longint                 window;
    bit                     open;
    bit                     measurable;
  } change_t;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_state      state;
  sf_tb_apb        apb;
  sf_tb_exec       units;
  sf_tb_starve     starve;
  sf_tb_walks      walks;

  string           scenario = "";
  bit              enabled;
  bit              share_check;
  bit              cut_programs;
  int              share_window;
  int              share_log;
  int              phase;
  int              step_count;
  int              target;
  int              round;
  longint          wait_until;
  sf_tb_apb_xfer   last;
  sf_tb_apb_xfer   poll;
  int              current;
  bit              finished;

  // Levels driven on the thread control ports
  bit              park_level    [NUM_THREADS];
  bit              offline_level [NUM_THREADS];
  bit              irq_level     [NUM_THREADS];
  longint          park_low      [NUM_THREADS];
  longint          offline_low   [NUM_THREADS];
  longint          irq_low       [NUM_THREADS];
  longint          accept_off_at [NUM_THREADS];

  // Shadow partition as written, for the independent apply check
  int              mode;
  int              shadow_limit   [NUM_THREADS][NUM_RES];
  int              shadow_reserve [NUM_THREADS][NUM_RES];
  int              live_limit     [NUM_THREADS][NUM_RES];
  int              live_reserve   [NUM_THREADS][NUM_RES];
  int              shadow_weight  [NUM_THREADS];
  int              live_weight    [NUM_THREADS];
  int              set_up_weight  [NUM_THREADS];
  int              shadow_starve;

  // Changes and measurements
  change_t         changes [$];
  longint          worst   [CH_KINDS];
  int              counted [CH_KINDS];
  real             worst_share [CH_KINDS];
  real             best_share  [CH_KINDS];
  real             thread_worst [CH_KINDS];
  real             thread_best  [CH_KINDS];
  int              share_count [CH_KINDS];
  real             span_worst  [CH_KINDS];
  real             span_best   [CH_KINDS];
  longint          span_before [CH_KINDS];
  longint          span_during [CH_KINDS];
  longint          span_cycles [CH_KINDS];
  int              span_count  [CH_KINDS];
  logic [NUM_THREADS-1:0] apply_named;
  longint          history [NUM_THREADS][HISTORY];
  longint          last_named [NUM_THREADS];
  longint          restarted  [NUM_THREADS];
  bit              first_ready [NUM_THREADS];
  int              eligible   [CH_KINDS];
  int              div_requests;
  int              refused;
  int              mix_cycles;
  int              mix_exact;
  int              mix_exact_min;
  int              mix_aimed;
  int              mix_offset;
  int              mix_sweep_next = DELAY_MIN;
  bit              mix_round_aimed;
  longint          mix_offset_aims [DELAY_MAX+1];
  longint          mix_offset_met  [DELAY_MAX+1];
  int              return_weight;
  int              return_steps = 1;
  int              step_left;
  int              weight_change = -1;
  sf_tb_apb_xfer   weight_apply;
  longint          mode_effect;
  int              occ_samples;
  int              occ_max_sum;
  int              occ_prev;
  int              lowered_limit;
  int              resets_seen;
  int              ports_fenced;
  int              walk_kills;
  int              walk_kills_min;
  bit              walk_aim;
  int              stop_kills;
  int              stop_kills_least = -1;
  int              release_kills;
  int              stop_release_kills;
  int              stops_release_met;
  longint          flush_seen_at;
  int              round_count;
  sf_tb_apb_xfer   mode_write;
  logic [NUM_THREADS-1:0] mode_stops;
  bit              mode_back  [NUM_THREADS];
  sf_tb_apb_xfer   back_read  [NUM_THREADS];
  int              mode_settles;
  int              mode_reads_before;
  int              mode_reads_after;
  int              mode_reads_back;
  int              mode_raises;
  sf_tb_apb_xfer   state_poll;
  sf_tb_apb_xfer   req_poll;
  int              state_samples;
  int              req_samples;
  longint          park_set_at;
  int              stop_rank;
  bit              stop_offline;
  int              stops_parked;
  int              stops_offline;
  int              stops_reported;
  int              stops_unreported_parked;
  bit              stop_killed;
  bit              stop_reported;
  int              status_reads;
  int              busy_seen;
  int              park_thread = 1;
  int              park_bound  = 400;
  int              sweep_order [NUM_THREADS];
  bit              pool_short;
  int              stop_delay [2];
  bit              stop_park;
  bit              stop_waiting;
  longint          stop_request;
  longint          request_at;
  int              stop_aims;

  // Streams
  int              stream_cycles = SHARE_WINDOW;
  int              stream_threads = 1;
  int              stream_gap = 32;
  logic [2:0]      stream_fields = 3'b111;
  int              stream_min;
  int              stream_met_min;
  int              stream_round = -1;
  longint          stream_end;
  int              stream_field;
  bit              stream_held;
  sf_tb_stream_apply stream_items [$];
  int              stream_phase [NUM_THREADS];
  longint          stream_start [NUM_THREADS];
  longint          stream_next  [NUM_THREADS];
  int              stream_applies;
  longint          stream_worst = -1;
  int              stream_late;
  int              stream_parks;
  int              stream_overlaps;
  int              stream_excuses;
  // Flush walks of a stopping thread beside the walks of the others
  int              walk_meets_min = 1;
  longint          flush_at;
  int              flush_entries;
  int              overlap_cycles;
  int              overlap_entries;
  int              stops_met;
  int              stops_done;
  longint          overlap_total;
  int              overlap_entries_max;
  longint          flush_worst;
  longint          stop_worst_met;
  longint          stop_worst_unmet;
  int              flush_entries_max;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_apb apb);
    this.vif   = vif;
    this.cfg   = cfg;
    this.state = cfg.state;
    this.apb   = apb;
    void'($value$plusargs("reconfig=%s", scenario));
    enabled      = (scenario != "");
    share_check  = $test$plusargs("share_check");
    cut_programs = $test$plusargs("cut_programs");
    share_window = share_check ? SHARE_WINDOW : WINDOW_MIN;
    void'($value$plusargs("share_window=%d", share_window));
    void'($value$plusargs("share_log=%d", share_log));
    void'($value$plusargs("walk_kills_min=%d", walk_kills_min));
    walk_aim     = $test$plusargs("walk_aim");
    void'($value$plusargs("rounds=%d", round_count));
    void'($value$plusargs("return_weight=%d", return_weight));
    void'($value$plusargs("return_steps=%d", return_steps));
    void'($value$plusargs("mix_exact_min=%d", mix_exact_min));
    void'($value$plusargs("park_thread=%d", park_thread));
    void'($value$plusargs("park_bound=%d", park_bound));
    void'($value$plusargs("stream_cycles=%d", stream_cycles));
    void'($value$plusargs("stream_threads=%d", stream_threads));
    void'($value$plusargs("stream_gap=%d", stream_gap));
    void'($value$plusargs("stream_fields=%d", stream_fields));
    void'($value$plusargs("stream_min=%d", stream_min));
    void'($value$plusargs("stream_met_min=%d", stream_met_min));
    void'($value$plusargs("walk_meets_min=%d", walk_meets_min));
    foreach (worst[k]) begin
      worst[k]       = -1;
      worst_share[k] = 1.0e9;
      best_share[k]  = 0.0;
      thread_worst[k] = 1.0e9;
      thread_best[k]  = 0.0;
      span_worst[k]  = 1.0e9;
      span_best[k]   = 0.0;
    end
  endfunction

  static function int pool(int r);
    return EDGE_BUILD ? POOL_EDGE[r] : POOL_MAIN[r];
  endfunction

  function void reset();
    sfm_ctl_reset();
    phase      = 0;
    step_count = 0;
    round      = 0;
    wait_until = 0;
    last       = null;
    poll       = null;
    finished   = !enabled;
    changes.delete();
    mode_effect = -1;
    mode_write  = null;
    mode_stops  = '0;
    foreach (mode_back[t]) begin
      mode_back[t] = 1'b0;
      back_read[t] = null;
    end
    flush_seen_at = -1;
    pool_short   = 1'b0;
    stop_delay   = '{-1, -1};
    stop_waiting = 1'b0;
    stop_aims    = 0;
    flush_at     = -1;
    stops_met    = 0;
    stops_done   = 0;
    overlap_total       = 0;
    overlap_entries_max = 0;
    flush_worst         = -1;
    stop_worst_met      = -1;
    stop_worst_unmet    = -1;
    flush_entries_max   = 0;
    mix_offset      = -1;
    mix_round_aimed = 1'b0;
    stream_round    = -1;
    stream_held     = 1'b0;
    stream_items.delete();
    foreach (stream_phase[t]) stream_phase[t] = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      park_level[t]    = 1'b0;
      offline_level[t] = 1'b0;
      irq_level[t]     = 1'b0;
      park_low[t]      = tb_cycle;
      offline_low[t]   = tb_cycle;
      irq_low[t]       = tb_cycle;
      accept_off_at[t] = -1;
      last_named[t]    = -1;
      restarted[t]     = -1;
      first_ready[t]   = 1'b0;
      for (int h = 0; h < HISTORY; h++) history[t][h] = 0;
    end
    mode = cfg.mode;
    if (cfg.weights != "") sf_tb_parse_list(cfg.weights, set_up_weight);
    else foreach (set_up_weight[t]) set_up_weight[t] = 1;
    weight_change = -1;
    weight_apply  = null;
    step_left     = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      shadow_weight[t] = set_up_weight[t];
      live_weight[t]   = set_up_weight[t];
      for (int r = 0; r < NUM_RES; r++) begin
        shadow_limit[t][r]   = (cfg.mode == 1) ? pool(r) : pool(r) / cfg.mode;
        shadow_reserve[t][r] = FLOOR[r];
        live_limit[t][r]     = shadow_limit[t][r];
        live_reserve[t][r]   = shadow_reserve[t][r];
      end
    end
    shadow_starve = 16;
    for (int t = 0; t < NUM_THREADS; t++) state.running[t] = (cfg.programs[t] != "");
    if (tb_cycle > 10) resets_seen++;
  endfunction

  // ---------------------------------------------------------------------------
  // Ports and checks of every cycle
  // ---------------------------------------------------------------------------
  function void drive();
    for (int t = 0; t < NUM_THREADS; t++) begin
      vif.park_req[t]    = park_level[t];
      vif.offline_req[t] = offline_level[t];
      vif.irq_req[t]     = irq_level[t];
    end
  endfunction

  function void set_park(int t, bit level);
    if (!level && park_level[t]) park_low[t] = tb_cycle;
    park_level[t] = level;
  endfunction

  function void set_offline(int t, bit level);
    if (!level && offline_level[t]) offline_low[t] = tb_cycle;
    offline_level[t] = level;
  endfunction

  function void set_irq(int t, bit level);
    if (!level && irq_level[t]) irq_low[t] = tb_cycle;
    irq_level[t] = level;
    sfm_ctl_irq(t, int'(level));
  endfunction

  // in_ready may stay high for the cycles in which a new level is still
  // being registered, so the front end's check is tightened after them
  function void stop_accepting(int t);
    accept_off_at[t] = tb_cycle + 3;
  endfunction

  function void allow_accepting(int t);
    accept_off_at[t]     = -1;
    state.may_accept[t] = 1'b1;
  endfunction

  // A MODE write acts from the second cycle after its access phase, which
  // comes later than the call when other transfers are queued ahead of it.
  // The check of the threads it stops is timed from that phase, with the
  // same slack as a request level.
  function void arm_mode_stops();
    if (mode_write == null || !mode_write.done) return;
    for (int t = 0; t < NUM_THREADS; t++)
      if (mode_stops[t]) accept_off_at[t] = mode_write.done_cycle + 2;
    mode_write = null;
    mode_stops = '0;
  endfunction

  function void check_ports();
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (accept_off_at[t] >= 0 && tb_cycle >= accept_off_at[t]) begin
        state.may_accept[t] = 1'b0;
        accept_off_at[t]    = -1;
      end
      if (vif.park_ack[t] && vif.in_ready[t])
        tb_error($sformatf("park_ack[%0d] and in_ready[%0d] high together", t, t));
      if (vif.offline_ack[t] && vif.in_ready[t])
        tb_error($sformatf("offline_ack[%0d] and in_ready[%0d] high together", t, t));
      if (vif.park_ack[t] && !park_level[t] && tb_cycle - park_low[t] > 64'(ACK_SLACK))
        tb_error($sformatf("park_ack[%0d] high with park_req low", t));
      if (vif.offline_ack[t] && !offline_level[t] && tb_cycle - offline_low[t] > 64'(ACK_SLACK))
        tb_error($sformatf("offline_ack[%0d] high with offline_req low", t));
      if (vif.irq_ack[t] && !irq_level[t] && tb_cycle - irq_low[t] > 64'(ACK_SLACK))
        tb_error($sformatf("irq_ack[%0d] high with irq_req low", t));
      history[t][int'(tb_cycle % 64'(HISTORY))] = state.accepted[t];
      if (first_ready[t] && vif.in_ready[t]) begin
        first_ready[t] = 1'b0;
        if (mode_back[t]) begin
          mode_back[t] = 1'b0;
          back_read[t] = read_registers_held(t);
          mode_reads_back++;
        end else begin
          state.hold[t]        = 1'b0;
          state.last_retire[t] = tb_cycle;
        end
      end
      if (back_read[t] != null && back_read[t].done) begin
        back_read[t]         = null;
        state.hold[t]        = 1'b0;
        state.last_retire[t] = tb_cycle;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Changes
  // ---------------------------------------------------------------------------
  function int begin_change(change_e kind, logic [NUM_THREADS-1:0] named);
    change_t c;
    c.kind       = kind;
    c.named      = named;
    c.start      = tb_cycle;
    c.finish     = -1;
    c.window     = -1;
    c.open       = 1'b1;
    c.measurable = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (named[t]) last_named[t] = tb_cycle;
      else if (state.running[t]) c.measurable = 1'b1;
    end
    if (c.measurable) eligible[kind]++;
    if (share_log > 0) $display("SHARE_LOG request %0d %s %b", tb_cycle, kind.name(), named);
    changes.push_back(c);
    if (cfg.verbose) $display("[tb] cycle %0d: %s requested, threads %b", tb_cycle, kind.name(), named);
    return changes.size() - 1;
  endfunction

  function void end_change(int index, longint at = -1);
    longint latency;
    if (at < 0) at = tb_cycle;
    changes[index].finish = at;
    changes[index].open   = 1'b0;
    latency = at - changes[index].start;
    if (cfg.verbose)
      $display("[tb] cycle %0d: %s complete after %0d cycles", tb_cycle, changes[index].kind.name(), latency);
    changes[index].window = (latency > 64'(share_window)) ? latency : 64'(share_window);
    span_share(index);
    record_latency(changes[index].kind, latency);
  endfunction

  // A stream is judged as one change for the share window, and each apply,
  // park or unpark in it against the change bound
  function void record_latency(change_e kind, longint latency);
    if (latency > worst[kind]) worst[kind] = latency;
    counted[kind]++;
    if (kind != CH_STREAM && latency > 64'(CHANGE_BOUND))
      tb_error($sformatf("%s change took %0d cycles, the bound is %0d", kind.name(), latency,
                         CHANGE_BOUND));
  endfunction

  // Ops accepted by each unnamed thread from the request to the completion
  // of a change, against the same number of cycles just before it. A span
  // can be a few cycles long, so no op count is required and the pooled
  // figure is the one to read.
  function void span_share(int index);
    longint s    = changes[index].start;
    longint span = changes[index].finish - s;
    change_e kind = changes[index].kind;
    if (span < 1 || s - span < 0 || tb_cycle - (s - span) >= 64'(HISTORY)) return;
    for (int t = 0; t < NUM_THREADS; t++) begin
      longint ops_before, ops_during;
      real    share;
      if (changes[index].named[t] || !state.running[t] || !state.may_accept[t]) continue;
      if (last_named[t] >= s - span) continue;
      if (restarted[t] >= s - 2 * share_window) continue;
      if (sfm_fe_remaining(t) == 0) continue;
      ops_before = history[t][int'(s % 64'(HISTORY))] - history[t][int'((s - span) % 64'(HISTORY))];
      ops_during = history[t][int'(changes[index].finish % 64'(HISTORY))] - history[t][int'(s % 64'(HISTORY))];
      if (ops_before == 0) continue;
      share = 100.0 * real'(ops_during) / real'(ops_before);
      if (share < span_worst[kind]) span_worst[kind] = share;
      if (share > span_best[kind]) span_best[kind] = share;
      span_before[kind] += ops_before;
      span_during[kind] += ops_during;
      span_cycles[kind] += span;
      span_count[kind]++;
    end
  endfunction

  // Mispredict kills of other threads while a stop is in progress, which
  // keep the walker busy in the tests run without checkpoints. Those after
  // the flush kill of the stopping thread and before its offline_ack meet
  // the release of its committed registers.
  function void count_walk_kills();
    foreach (changes[i]) begin
      if (!changes[i].open || changes[i].kind != CH_OFFLINE) continue;
      for (int t = 0; t < NUM_THREADS; t++)
        if (!changes[i].named[t] && vif.kill_valid[t] && !vif.trap_valid[t]) begin
          walk_kills++;
          stop_kills++;
          if (flush_seen_at >= 0 && tb_cycle > flush_seen_at) begin
            if (stop_release_kills == 0) stops_release_met++;
            release_kills++;
            stop_release_kills++;
          end
        end
      for (int t = 0; t < NUM_THREADS; t++)
        if (changes[i].named[t] && flush_seen_at < 0 && vif.kill_valid[t] &&
            sfm_ctl_stop_pending(t) == 0)
          flush_seen_at = tb_cycle;
    end
  endfunction

  // A stop aimed at the walker is requested in the cycle in which another
  // thread's branch resolves mispredicted, so its kill lands two cycles
  // into the stop
  function bit kill_due(int named);
    for (int t = 0; t < NUM_THREADS; t++)
      if (t != named && state.running[t] && state.mispredict_due[t] == tb_cycle + 2) return 1'b1;
    return 1'b0;
  endfunction

  // Rounds of the park and offline scenarios, the threads taken in turn
  function int rounds(int fallback);
    return (round_count > 0) ? round_count : fallback;
  endfunction

  // Share tests space their changes by a whole window, so the window
  // before a request holds no other change
  function longint pause(int cycles);
    return tb_cycle + 64'((share_check && cycles < share_window) ? share_window : cycles);
  endfunction

  function void check_open_changes();
    foreach (changes[i]) begin
      if (changes[i].open && changes[i].kind != CH_STREAM &&
          tb_cycle - changes[i].start > 64'(CHANGE_BOUND)) begin
        tb_error($sformatf("%s change still in progress %0d cycles after its request",
                           changes[i].kind.name(), CHANGE_BOUND));
        changes[i].open   = 1'b0;
        changes[i].finish = tb_cycle;
        changes[i].window = -1;
      end
    end
  endfunction

  // Ops accepted by the threads that a change leaves alone, over equal
  // windows before and after its request. The window covers the change and
  // is at least the share window. The short test programs change pace
  // between windows even with no change at all, so the 80% target is a
  // failure only with +share_check, which the tests on steady programs set.
  // The target is judged on the unnamed threads' ops summed, because a
  // single thread of the rate kernels changes pace by more than 20% between
  // windows of any length the programs allow. The lowest single thread is
  // reported beside it.
  function void check_throughput();
    foreach (changes[i]) begin
      longint w = changes[i].window;
      longint s = changes[i].start;
      longint pooled_before = 0;
      longint pooled_during = 0;
      change_e kind = changes[i].kind;
      if (w < 0 || tb_cycle < s + w) continue;
      changes[i].window = -1;
      if (tb_cycle - s + w >= 64'(HISTORY) || s - w < 0) continue;
      for (int t = 0; t < NUM_THREADS; t++) begin
        longint ops_before, ops_during;
        real    share;
        if (changes[i].named[t] || !state.running[t] || !state.may_accept[t]) continue;
        if (last_named[t] >= s - w) continue;
        if (restarted[t] >= s - 2 * w) continue;
        if (sfm_fe_remaining(t) == 0) continue;
        ops_before = history[t][int'(s % 64'(HISTORY))] - history[t][int'((s - w) % 64'(HISTORY))];
        ops_during = history[t][int'((s + w) % 64'(HISTORY))] - history[t][int'(s % 64'(HISTORY))];
        if (ops_before < 64'(BEFORE_MIN)) continue;
        share = 100.0 * real'(ops_during) / real'(ops_before);
        if (cfg.verbose)
          $display("[tb] cycle %0d: thread %0d share %.1f%% over %0d cycles around the %s change of cycle %0d",
                   tb_cycle, t, share, w, kind.name(), s);
        if (share < thread_worst[kind]) thread_worst[kind] = share;
        if (share > thread_best[kind]) thread_best[kind] = share;
        pooled_before += ops_before;
        pooled_during += ops_during;
      end
      if (pooled_before > 0) begin
        real share = 100.0 * real'(pooled_during) / real'(pooled_before);
        if (share < worst_share[kind]) worst_share[kind] = share;
        if (share > best_share[kind]) best_share[kind] = share;
        share_count[kind]++;
        if (share_check && pooled_during * 100 < pooled_before * SHARE_MIN)
          tb_error($sformatf("unnamed threads accepted %0d ops in %0d cycles of a %s change, %0d before it, under %0d%%",
                             pooled_during, w, kind.name(), pooled_before, SHARE_MIN));
      end
    end
  endfunction

  // Accepted ops of every thread every share_log cycles, for offline window
  // studies of the control runs
  function void log_accepted();
    string line = "";
    if (share_log <= 0 || tb_cycle % 64'(share_log) != 0) return;
    for (int t = 0; t < NUM_THREADS; t++)
      line = {line, $sformatf(" %0d%s", state.accepted[t],
                              (state.running[t] && state.may_accept[t] && sfm_fe_remaining(t) > 0) ? "" : "x")};
    $display("SHARE_LOG cycle %0d%s", tb_cycle, line);
  endfunction

  // ---------------------------------------------------------------------------
  // APB helpers
  // ---------------------------------------------------------------------------
  function sf_tb_apb_xfer refused_write(logic [11:0] addr, logic [31:0] data);
    sf_tb_apb_xfer x = new();
    x.write         = 1'b1;
    x.addr          = addr;
    x.data          = data;
    x.expect_slverr = 1'b1;
    apb.push_xfer(x);
    refused++;
    return x;
  endfunction

  function void expect_read(logic [11:0] addr, logic [31:0] value);
    apb.push(1'b0, addr, '0, 1'b1, value);
  endfunction

  // Returns 1 once a STATUS read finds no change in progress
  function bit change_settled();
    if (poll == null) begin
      poll = apb.read(STATUS_ADDR);
      return 1'b0;
    end
    if (!poll.done) return 1'b0;
    if (poll.rdata[0] == 1'b0) begin
      poll = null;
      return 1'b1;
    end
    poll = apb.read(STATUS_ADDR);
    return 1'b0;
  endfunction

  function logic [31:0] thread_state_word(int active_mode);
    logic [31:0] word = '0;
    for (int t = 0; t < NUM_THREADS; t++)
      word[4*t +: 4] = (t < active_mode) ? 4'(ST_ACTIVE) : 4'(ST_OFFLINE);
    return word;
  endfunction

  // Error bits that the rules of the partition give for the shadow values
  function logic [31:0] apply_errors();
    logic [31:0] bits = '0;
    for (int r = 0; r < NUM_RES; r++) begin
      int limit_sum   = 0;
      int reserve_sum = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (shadow_reserve[t][r] > shadow_limit[t][r]) bits[ERR_RESERVE_LIMIT] = 1'b1;
        if (shadow_reserve[t][r] < FLOOR[r]) bits[ERR_FLOOR] = 1'b1;
        if (shadow_limit[t][r] > pool(r)) bits[ERR_LIMIT_POOL] = 1'b1;
        if (t < mode) begin
          limit_sum   += shadow_limit[t][r];
          reserve_sum += shadow_reserve[t][r];
        end
      end
      if (reserve_sum > pool(r)) bits[ERR_RESERVE_POOL] = 1'b1;
      if (limit_sum > pool(r)) bits[ERR_LIMIT_POOL] = 1'b1;
    end
    for (int t = 0; t < NUM_THREADS; t++)
      if (shadow_weight[t] == 0) bits[ERR_RANGE] = 1'b1;
    if (shadow_starve == 0 || shadow_starve > 32) bits[ERR_RANGE] = 1'b1;
    return bits;
  endfunction

  function void write_limit(int t, int r, int value);
    shadow_limit[t][r] = value;
    apb.push(1'b1, LIMIT_BASE + 12'(THREAD_STRIDE * t + 4 * r), 32'(value));
  endfunction

  function void write_reserve(int t, int r, int value);
    shadow_reserve[t][r] = value;
    apb.push(1'b1, RESERVE_BASE + 12'(THREAD_STRIDE * t + 4 * r), 32'(value));
  endfunction

  function logic [31:0] weight_word();
    logic [31:0] word = '0;
    for (int t = 0; t < NUM_THREADS; t++) word[4*t +: 4] = 4'(shadow_weight[t]);
    return word;
  endfunction

  // A mode write is refused when the reserves or the limits in force of the
  // threads it makes active sum past a pool
  function logic [31:0] mode_errors(int new_mode);
    logic [31:0] bits = '0;
    for (int r = 0; r < NUM_RES; r++) begin
      int limit_sum   = 0;
      int reserve_sum = 0;
      for (int t = 0; t < new_mode; t++) begin
        limit_sum   += live_limit[t][r];
        reserve_sum += live_reserve[t][r];
      end
      if (reserve_sum > pool(r)) bits[ERR_RESERVE_POOL] = 1'b1;
      if (limit_sum > pool(r)) bits[ERR_LIMIT_POOL] = 1'b1;
    end
    return bits;
  endfunction

  // An apply that the rules accept copies the shadows into force, a refused
  // one answers PSLVERR with its error bits and changes nothing
  function void apply_and_check();
    logic [31:0] bits = apply_errors();
    apply_named = '0;
    for (int t = 0; t < NUM_THREADS; t++)
      for (int r = 0; r < NUM_RES; r++)
        if (shadow_limit[t][r] != live_limit[t][r] || shadow_reserve[t][r] != live_reserve[t][r])
          apply_named[t] = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++)
      if (shadow_weight[t] != live_weight[t]) apply_named[t] = 1'b1;
    if (bits == '0) begin
      last = apb.write(APPLY_ADDR, 32'h1);
      for (int t = 0; t < NUM_THREADS; t++) begin
        live_weight[t] = shadow_weight[t];
        for (int r = 0; r < NUM_RES; r++) begin
          live_limit[t][r]   = shadow_limit[t][r];
          live_reserve[t][r] = shadow_reserve[t][r];
        end
      end
    end else begin
      last = refused_write(APPLY_ADDR, 32'h1);
      expect_read(ERROR_ADDR, bits);
      apb.push(1'b1, ERROR_ADDR, 32'h3ff);
    end
    for (int t = 0; t < NUM_THREADS; t++)
      for (int r = 0; r < 3; r++) begin
        expect_read(LIMIT_LIVE_BASE + 12'(THREAD_STRIDE * t + 4 * r), 32'(live_limit[t][r]));
        expect_read(RESERVE_LIVE_BASE + 12'(THREAD_STRIDE * t + 4 * r), 32'(live_reserve[t][r]));
      end
    expect_read(WEIGHT_LIVE_ADDR, live_word());
  endfunction

  function logic [31:0] live_word();
    logic [31:0] word = '0;
    for (int t = 0; t < NUM_THREADS; t++) word[4*t +: 4] = 4'(live_weight[t]);
    return word;
  endfunction

  // Weight of a thread that returns from a park or from offline, lowered
  // while it is stopped and set back a share window after its return. Each
  // apply is a change of its own that names the thread.
  function void apply_weight(int t, int value);
    shadow_weight[t] = value;
    apb.push(1'b1, WEIGHT_ADDR, weight_word());
    apply_and_check();
    weight_apply  = last;
    weight_change = begin_change(CH_APPLY, NUM_THREADS'(1) << t);
  endfunction

  function void track_weight_apply();
    if (weight_change < 0 || !weight_apply.done) return;
    end_change(weight_change, weight_apply.done_cycle);
    weight_change = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Thread control sequences
  // ---------------------------------------------------------------------------
  function void request_park(int t);
    set_park(t, 1'b1);
    state.hold[t] = 1'b1;
    sfm_ctl_stop(t, REPORT_REQUIRED);
    stop_accepting(t);
    current = begin_change(CH_PARK, NUM_THREADS'(1) << t);
  endfunction

  // A parked thread retires nothing, so the watchdog counts from the unpark
  function void request_unpark(int t);
    set_park(t, 1'b0);
    state.hold[t]        = 1'b0;
    state.last_retire[t] = tb_cycle;
    allow_accepting(t);
  endfunction

  function void request_offline(int t);
    set_offline(t, 1'b1);
    sfm_ctl_stop(t, REPORT_NONE);
    stop_accepting(t);
    current = begin_change(CH_OFFLINE, NUM_THREADS'(1) << t);
  endfunction

  // The thread is offline: its program starts again when it comes back
  function void thread_gone(int t);
    state.running[t] = 1'b0;
    state.hold[t]    = 1'b1;
    first_ready[t]   = 1'b0;
  endfunction

  // A thread that comes back starts its program again, so its own pace
  // differs for two windows and it is left out of the measure for them.
  // It stays OFFLINE while another thread holds more than its limit, so the
  // front end offers nothing, and the rename wait is not counted, until its
  // in_ready first rises.
  function void thread_back(int t);
    restarted[t] = tb_cycle;
    state.restart(t);
    sfm_ctl_online(t);
    state.running[t] = 1'b1;
    state.hold[t]    = 1'b1;
    first_ready[t]   = 1'b1;
    allow_accepting(t);
  endfunction

  // Occupancy of every resource of an offline thread is zero
  function void check_released(int t);
    for (int r = 0; r < NUM_RES; r++) expect_read(OCC_BASE + 12'(THREAD_STRIDE * t + 4 * r), '0);
  endfunction

  // A parked thread may still keep the ROB segment of its last retired op
  function void check_held_none(int t);
    for (int r = RES_ROB + 1; r < NUM_RES; r++) expect_read(OCC_BASE + 12'(THREAD_STRIDE * t + 4 * r), '0);
  endfunction

  // The model must hold no op of a thread whose occupancy is read as drained
  function void expect_drained(int t);
    if (sfm_in_flight(t) != 0)
      tb_error($sformatf("thread %0d has %0d ops in flight where its occupancy is read as drained",
                         t, sfm_in_flight(t)));
  endfunction

  // Integer and FP occupancy of a drained thread, at zero
  function sf_tb_apb_xfer read_registers_held(int t);
    sf_tb_apb_xfer x;
    expect_drained(t);
    for (int r = RES_IREG; r <= RES_IREG + 1; r++) begin
      x = new();
      x.addr        = OCC_BASE + 12'(THREAD_STRIDE * t + 4 * r);
      x.check       = 1'b1;
      x.expect_data = '0;
      apb.push_xfer(x);
    end
    return x;
  endfunction

  // Offline threads are read ahead of the write unless its cycle is aimed.
  // A thread that the write brings online stays held from its first
  // in_ready until its own reads return, so it is still drained when read.
  function void write_mode(int new_mode, bit read_before = 1'b1);
    logic [NUM_THREADS-1:0] named = '0;
    if (read_before)
      for (int t = mode; t < NUM_THREADS; t++) begin
        void'(read_registers_held(t));
        mode_reads_before++;
      end
    if (new_mode > mode) mode_raises++;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (t >= new_mode && t < mode) begin
        named[t] = 1'b1;
        sfm_ctl_stop(t, REPORT_NONE);
        mode_stops[t] = 1'b1;
      end
      if (t < new_mode && t >= mode) begin
        named[t] = 1'b1;
        thread_back(t);
        mode_back[t] = 1'b1;
      end
    end
    last        = apb.write(MODE_ADDR, 32'(new_mode));
    mode_write  = last;
    current     = begin_change(CH_MODE, named);
    mode_effect = -1;
    mode        = new_mode;
    state.mode  = new_mode;
  endfunction

  function void mode_settled();
    end_change(current, poll_done_cycle());
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (t >= mode && state.running[t]) begin
        if (sfm_ctl_stop_pending(t) != 0)
          tb_error($sformatf("thread %0d went offline without its flush kill", t));
        thread_gone(t);
        sfm_ctl_stop_cancel(t);
      end
    end
    expect_read(THREAD_STATE_ADDR, thread_state_word(mode));

    // Every thread the mode leaves out is OFFLINE
    for (int t = mode; t < NUM_THREADS; t++) begin
      expect_drained(t);
      check_held_none(t);
      mode_reads_after++;
    end
    mode_settles++;
  endfunction

  longint settled_at;

  function longint poll_done_cycle();
    return settled_at;
  endfunction

  function bit wait_settled();
    if (poll != null && poll.done && poll.rdata[0] == 1'b0) settled_at = poll.done_cycle;
    if (change_settled()) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Mode changes down and up, with thread 0's limits and reserve raised
  // while it runs alone and lowered again ops_before the other threads return.
  // A mode write whose reserves exceed a pool is refused in between.
  localparam int ACT_RAISE   = -1;
  localparam int ACT_LOWER   = -2;
  localparam int ACT_REFUSED = -3;
  localparam int ACT_WIDEN   = -4;

  // The pool plan lowers thread 0's limits and raises the mode at once,
  // while the thread may still hold its whole mode 1 share
  function int mode_action(int index);
    int main_plan [7] = '{2, 1, ACT_RAISE, ACT_REFUSED, ACT_LOWER, 2, 4};
    int edge_plan [5] = '{1, ACT_RAISE, ACT_REFUSED, ACT_LOWER, 2};
    int pool_plan [4] = '{1, ACT_WIDEN, ACT_LOWER, NUM_THREADS};
    if (scenario == "mode_pool") return (index < 4) ? pool_plan[index] : 0;
    if (NUM_THREADS == 4) return (index < 7) ? main_plan[index] : 0;
    return (index < 5) ? edge_plan[index] : 0;
  endfunction

  function void run_mode();
    int action = mode_action(step_count);
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (action == 0) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        if (action > 0) begin
          write_mode(action);
          phase = 1;
          return;
        end
        if (action == ACT_REFUSED) begin
          void'(refused_write(MODE_ADDR, 32'(NUM_THREADS)));
          expect_read(ERROR_ADDR, mode_errors(NUM_THREADS));
          apb.push(1'b1, ERROR_ADDR, 32'h3ff);
          expect_read(MODE_ADDR, 32'(mode));
          expect_read(THREAD_STATE_ADDR, thread_state_word(mode));
          step_count++;
          wait_until = tb_cycle + 100;
          return;
        end
        for (int r = 0; r < NUM_RES; r++)
          write_limit(0, r, (action == ACT_LOWER) ? pool(r) / NUM_THREADS : pool(r));
        if (action != ACT_WIDEN)
          write_reserve(0, RES_IREG, (action == ACT_RAISE) ? pool(RES_IREG) - 5 : FLOOR[RES_IREG]);
        apply_and_check();
        current = begin_change(CH_APPLY, apply_named);
        phase   = 2;
      end
      1: begin
        if (!last.done || !wait_settled()) return;
        mode_settled();
        step_count++;
        wait_until = pause(600);
        phase      = 0;
      end
      2: begin
        if (!last.done) return;
        end_change(current, last.done_cycle);
        step_count++;
        wait_until = (scenario == "mode_pool" && step_count == 3) ? tb_cycle + 1 : pause(600);
        phase      = 0;
      end
      default: ;
    endcase
  endfunction

  // Park and unpark each thread but 0 in turn, in drain and flush policy
  function void run_park();
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (round >= rounds(2 * (NUM_THREADS - 1))) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        target = 1 + round % (NUM_THREADS - 1);
        apb.push(1'b1, CTRL_ADDR, 32'((round / (NUM_THREADS - 1)) % 2));
        request_park(target);
        phase = 1;
      end
      1: begin
        if (!vif.park_ack[target]) return;
        end_change(current);
        if (sfm_ctl_stop_pending(target) != 0)
          tb_error($sformatf("thread %0d parked without its park trap report", target));
        expect_read(THREAD_STATE_ADDR, thread_state_word(mode) & ~(32'hf << (4 * target)) |
                    (32'(ST_PARKED) << (4 * target)));
        if (return_weight > 0) apply_weight(target, return_weight);
        wait_until = pause(300);
        phase      = 2;
      end
      2: begin
        if (vif.in_ready[target]) tb_error($sformatf("in_ready[%0d] high while parked", target));
        if (tb_cycle < wait_until) return;
        request_unpark(target);
        current = begin_change(CH_UNPARK, NUM_THREADS'(1) << target);
        phase   = 3;
      end
      3: begin
        if (vif.park_ack[target]) return;
        end_change(current);
        if (return_weight > 0) begin
          wait_until = changes[current].start + 64'(share_window);
          phase      = 4;
          return;
        end
        round++;
        wait_until = pause(500);
        phase      = 0;
      end
      4: restore_weight();
      default: ;
    endcase
  endfunction

  // The weight goes back in return_steps equal steps, a share window apart
  function void restore_weight();
    int value;
    if (tb_cycle < wait_until) return;
    if (step_left == 0) step_left = (return_steps > 0) ? return_steps : 1;
    value = set_up_weight[target] -
            (set_up_weight[target] - return_weight) * (step_left - 1) / return_steps;
    apply_weight(target, value);
    step_left--;
    wait_until = pause(500);
    if (step_left > 0) return;
    round++;
    phase = 0;
  endfunction

  // Offline and online of each thread but 0, in drain, flush and with the
  // drain bound expiring. A divide variant requests the stop as a divide of
  // the thread leaves on its port.
  function bit divide_on_port(int t, bit fp);
    for (int p = 0; p < NUM_PORTS; p++)
      if (vif.is_valid[p] && int'(vif.is_pkt[p].tid) == t &&
          vif.is_pkt[p].cls == (fp ? OC_FDIV : OC_DIV))
        return 1'b1;
    return 1'b0;
  endfunction

  function void run_offline(int policy, int bound, int divide);
    case (phase)
      0: begin
        if (round == 0 && step_count == 0) begin
          apb.push(1'b1, CTRL_ADDR, 32'(policy));
          apb.push(1'b1, BOUND_ADDR, 32'(bound));
          step_count = 1;
        end
        if (tb_cycle < wait_until) return;
        if (round >= rounds(NUM_THREADS - 1)) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        target = 1 + round % (NUM_THREADS - 1);
        if (divide >= 0 && !divide_on_port(target, divide == 1)) begin
          if (tb_cycle - wait_until > 20000) begin
            tb_error($sformatf("thread %0d sent no divide to request the stop on", target));
            phase = 1;
          end
          return;
        end
        if (walk_aim && !kill_due(target)) begin
          if (tb_cycle - wait_until > 20000) begin
            tb_error($sformatf("no mispredict of another thread to request the stop of thread %0d on",
                               target));
            phase = 1;
          end
          return;
        end
        if (divide >= 0) div_requests++;
        request_offline(target);
        stop_kills         = 0;
        stop_release_kills = 0;
        flush_seen_at      = -1;
        phase              = 1;
      end
      1: begin
        if (!vif.offline_ack[target]) return;
        end_change(current);
        if (walk_aim && stop_kills == 0)
          tb_error($sformatf("the mispredict kill aimed at the stop of thread %0d missed it", target));
        if (stop_kills_least < 0 || stop_kills < stop_kills_least) stop_kills_least = stop_kills;
        if (sfm_ctl_stop_pending(target) != 0)
          tb_error($sformatf("thread %0d went offline without its flush kill", target));
        thread_gone(target);
        check_released(target);
        expect_read(THREAD_STATE_ADDR, thread_state_word(mode) & ~(32'hf << (4 * target)));
        if (return_weight > 0) apply_weight(target, return_weight);
        wait_until = pause(200);
        phase      = 2;
      end
      2: begin
        if (vif.in_ready[target]) tb_error($sformatf("in_ready[%0d] high while offline", target));
        if (tb_cycle < wait_until) return;
        thread_back(target);
        set_offline(target, 1'b0);
        current = begin_change(CH_ONLINE, NUM_THREADS'(1) << target);
        phase   = 3;
      end
      3: begin
        if (vif.offline_ack[target]) return;
        end_change(current);
        if (return_weight > 0) begin
          wait_until = changes[current].start + 64'(share_window);
          phase      = 4;
          return;
        end
        round++;
        wait_until = pause(500);
        phase      = 0;
      end
      4: restore_weight();
      default: ;
    endcase
  endfunction

  // Fence and unfence every port that has a sibling, then the refused values
  function void run_fence();
    logic [31:0] fenceable = EDGE_BUILD ? 32'h016 : 32'h12C;
    logic [31:0] refused_values [3];
    if (EDGE_BUILD) refused_values = '{32'h001, 32'h006, 32'h040};
    else refused_values = '{32'h001, 32'h00C, 32'h200};
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        while (target < 32 && !fenceable[target]) target++;
        if (target >= 32) begin
          phase = 4;
          return;
        end
        last    = apb.write(FENCE_ADDR, 32'h1 << target);
        current = begin_change(CH_FENCE, '0);
        phase   = 1;
      end
      1: begin
        if (!last.done || !wait_settled()) return;
        end_change(current, settled_at);
        ports_fenced++;
        expect_read(FENCE_ADDR, 32'h1 << target);
        wait_until = pause(400);
        phase      = 2;
      end
      2: begin
        if (vif.is_valid[target])
          tb_error($sformatf("port %0d issued while fenced", target));
        if (tb_cycle < wait_until) return;
        last    = apb.write(FENCE_ADDR, '0);
        current = begin_change(CH_UNFENCE, '0);
        phase   = 3;
      end
      3: begin
        if (!last.done || !wait_settled()) return;
        end_change(current, settled_at);
        target++;
        wait_until = pause(300);
        phase      = 0;
      end
      4: begin
        foreach (refused_values[i]) begin
          void'(refused_write(FENCE_ADDR, refused_values[i]));
          expect_read(ERROR_ADDR, 32'h1 << ERR_FENCE);
          apb.push(1'b1, ERROR_ADDR, 32'h3ff);
          expect_read(FENCE_ADDR, '0);
        end
        phase = 5;
      end
      5: begin
        if (!apb.idle()) return;
        finished = 1'b1;
        phase    = 9;
      end
      default: ;
    endcase
  endfunction

  // Raised and lowered limits and reserves, then every refusal of an apply
  function void run_apply();
    int share = pool(RES_ROB) / NUM_THREADS;
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        lowered_limit = FLOOR[RES_ROB] + 1;
        write_limit(0, RES_ROB, lowered_limit);
        apply_and_check();
        current  = begin_change(CH_APPLY, apply_named);
        occ_prev = -1;
        phase    = 1;
      end
      1: begin
        if (!last.done) return;
        end_change(current, last.done_cycle);
        wait_until = pause(600);
        phase      = 2;
      end
      2: begin
        // A lowered limit stops allocation until occupancy is under it
        if (poll == null) poll = apb.read(OCC_BASE + 12'(4 * RES_ROB));
        else if (poll.done) begin
          int occ = int'(poll.rdata);
          occ_samples++;
          if (occ > lowered_limit && occ_prev >= 0 && occ > occ_prev)
            tb_error($sformatf("ROB occupancy of thread 0 rose from %0d to %0d above its lowered limit %0d",
                               occ_prev, occ, lowered_limit));
          occ_prev = occ;
          poll     = null;
        end
        if (tb_cycle < wait_until || poll != null) return;
        write_limit(0, RES_ROB, share);
        write_reserve(0, RES_IREG, FLOOR[RES_IREG] + 10);
        apply_and_check();
        current = begin_change(CH_APPLY, apply_named);
        phase   = 3;
      end
      3: begin
        if (!last.done) return;
        end_change(current, last.done_cycle);
        write_reserve(0, RES_IREG, FLOOR[RES_IREG]);
        apply_and_check();
        phase = 4;
      end
      4: begin
        if (!apb.idle()) return;

        // Limits past a pool
        write_limit(0, RES_ROB, share + 1);
        apply_and_check();
        write_limit(0, RES_ROB, share);

        // Reserve under its floor
        write_reserve(1, RES_ROB, FLOOR[RES_ROB] - 1);
        apply_and_check();
        write_reserve(1, RES_ROB, FLOOR[RES_ROB]);

        // Reserve above its limit
        write_reserve(0, RES_IREG, shadow_limit[0][RES_IREG] + 1);
        apply_and_check();
        write_reserve(0, RES_IREG, FLOOR[RES_IREG]);

        // Reserves past a pool, which needs a limit past it too
        write_limit(0, RES_IREG, pool(RES_IREG));
        write_reserve(0, RES_IREG, pool(RES_IREG));
        apply_and_check();
        write_limit(0, RES_IREG, pool(RES_IREG) / NUM_THREADS);
        write_reserve(0, RES_IREG, FLOOR[RES_IREG]);

        // Zero weight, and starvation bounds outside 1 to 32
        shadow_weight[1] = 0;
        apb.push(1'b1, WEIGHT_ADDR, weight_word());
        apply_and_check();
        shadow_weight[1] = 1;
        apb.push(1'b1, WEIGHT_ADDR, weight_word());
        shadow_starve = 33;
        apb.push(1'b1, STARVE_ADDR, 32'(shadow_starve));
        apply_and_check();
        shadow_starve = 0;
        apb.push(1'b1, STARVE_ADDR, 32'(shadow_starve));
        apply_and_check();
        shadow_starve = 16;
        apb.push(1'b1, STARVE_ADDR, 32'(shadow_starve));
        phase = 5;
      end
      5: begin
        if (!apb.idle()) return;
        finished = 1'b1;
        phase    = 9;
      end
      default: ;
    endcase
  endfunction

  // Interrupt requests on thread 1 while the others run
  function void run_irq();
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (round >= 6) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        set_irq(1, 1'b1);
        current = begin_change(CH_IRQ, NUM_THREADS'(2));
        phase   = 1;
      end
      1: begin
        if (!vif.irq_ack[1]) return;
        end_change(current);
        if (sfm_ctl_irq_taken(1) == 0)
          tb_error("irq_ack[1] rose with no interrupt trap report");
        wait_until = tb_cycle + 20;
        phase      = 2;
      end
      2: begin
        if (tb_cycle < wait_until) return;
        set_irq(1, 1'b0);
        phase = 3;
      end
      3: begin
        if (vif.irq_ack[1]) begin
          if (tb_cycle - irq_low[1] > 64'(ACK_SLACK))
            tb_error("irq_ack[1] stays high after irq_req[1] fell");
          return;
        end
        round++;
        wait_until = pause(300 + $urandom_range(200, 0));
        phase      = 0;
      end
      default: ;
    endcase
  endfunction

  // Windows at the times of the interrupt scenario with no request at all,
  // which shows how much the traffic alone varies between two windows
  function void run_control();
    if (tb_cycle < wait_until) return;
    if (round >= (share_check ? 16 : 6)) begin
      finished = 1'b1;
      return;
    end
    current = begin_change(CH_IRQ, '0);
    end_change(current);
    round++;
    wait_until = tb_cycle + 320 + 64'($urandom_range(200, 0));
  endfunction

  // Mode switches under mispredicts and exceptions of the other threads. A
  // cycle counts when a mispredict kill of one thread, an exception kill of
  // another and the state change of a mode switch fall in it.
  //
  // The write and the steered mispredict kill both act three cycles after
  // they are sent, but the exception kill comes an unfixed delay after its
  // released refill. An aimed round therefore asks the steering for one
  // assumed delay, swept from DELAY_MIN to DELAY_MAX on every other round and
  // the delay seen most often at the ports on the rest, and writes in the
  // pick cycle of such an aim once its mispredict is forced. The kill bus in
  // the cycle the write acts judges the round. A swept delay above three
  // releases its refills before a branch is found and often finds none, so
  // it is given up after SWEEP_WAIT cycles for the delay seen most often.
  // Rounds go on past the listed count, two at a time so that the run ends
  // in the listed mode, until enough have met or MIX_BOUND times the count.
  function int mix_next_offset(bit sweep);
    longint most = 0;
    int     best = -1;
    for (int d = DELAY_MIN; d <= DELAY_MAX; d++)
      if (units.trap_delays[d] > most) begin
        most = units.trap_delays[d];
        best = d;
      end
    if ((!sweep || tb_cycle - wait_until >= 64'(SWEEP_WAIT)) && best >= 0) return best;
    return mix_sweep_next;
  endfunction

  function bit mix_aim_ready();
    return apb.idle() && state.steer_kill_at == tb_cycle + 64'(MIX_LEAD) &&
           units.aim_offset == mix_offset && units.aim_mispredicts > 0;
  endfunction

  function bit mix_more_rounds(int rounds);
    if (round < rounds || (round - rounds) % 2 == 1) return 1'b1;
    return mix_exact < mix_exact_min && round < MIX_BOUND * rounds;
  endfunction

  function void run_mix(int rounds);
    int mispredict_kills = 0;
    int exception_kills  = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (vif.kill_valid[t] && !vif.trap_valid[t]) mispredict_kills++;
      if (vif.kill_valid[t] && vif.trap_valid[t] && vif.trap_kind[t] == trap_kind_e'(0))
        exception_kills++;
    end
    if (mispredict_kills > 0 && exception_kills > 0 && mispredict_kills + exception_kills >= 2)
      if (phase == 1) mix_cycles++;

    // Round verdict
    if (mode_effect == tb_cycle && state.mix_at == tb_cycle) begin
      mix_exact++;
      if (mix_round_aimed) mix_offset_met[mix_offset]++;
    end

    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (!mix_more_rounds(rounds)) begin
          units.requested_offset = -1;
          finished = 1'b1;
          phase    = 9;
          return;
        end

        // A mode with one thread has no pair to steer, and a long wait
        // gives up the aim
        mix_round_aimed = 1'b0;
        if (state.mode > 1 && tb_cycle - wait_until < 64'(MIX_AIM_WAIT)) begin
          bit sweep = (mix_aimed % 2 == 0);
          mix_offset             = mix_next_offset(sweep);
          units.requested_offset = mix_offset;
          if (!mix_aim_ready()) return;
          mix_round_aimed = 1'b1;
          mix_aimed++;
          mix_offset_aims[mix_offset]++;
          if (sweep)
            mix_sweep_next = (mix_sweep_next >= DELAY_MAX) ? DELAY_MIN : mix_sweep_next + 1;
        end
        units.requested_offset = -1;
        write_mode((mode == NUM_THREADS) ? NUM_THREADS / 2 : NUM_THREADS, 1'b0);
        phase = 1;
      end
      1: begin
        if (mode_effect < 0 && last.done) mode_effect = last.done_cycle + 2;
        if (!last.done || !wait_settled()) return;
        mode_settled();
        round++;
        wait_until = tb_cycle + 100 + 64'($urandom_range(100, 0));
        phase      = 0;
      end
      default: ;
    endcase
  endfunction

  // A second change while one is in progress is refused with BUSY, and a
  // reset in the middle of a change leaves the reset state
  function void run_busy();
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (resets_seen > 0) begin
          expect_read(THREAD_STATE_ADDR, thread_state_word(mode));
          expect_read(STATUS_ADDR, '0);
          expect_read(ERROR_ADDR, '0);
          phase = 5;
          return;
        end
        write_mode(NUM_THREADS / 2);
        void'(refused_write(FENCE_ADDR, EDGE_BUILD ? 32'h002 : 32'h004));
        void'(refused_write(APPLY_ADDR, 32'h1));
        void'(refused_write(MODE_ADDR, 32'(NUM_THREADS)));
        phase = 1;
      end
      1: begin
        if (!last.done || !wait_settled()) return;
        mode_settled();
        expect_read(ERROR_ADDR, 32'h1 << ERR_BUSY);
        apb.push(1'b1, ERROR_ADDR, 32'h3ff);
        expect_read(MODE_ADDR, 32'(NUM_THREADS / 2));
        expect_read(FENCE_ADDR, '0);
        wait_until = tb_cycle + 300;
        phase      = 2;
      end
      2: begin
        if (tb_cycle < wait_until) return;

        // Back up, with the reset to come in the middle of it
        write_mode(NUM_THREADS);
        phase = 3;
      end
      3: begin
        if (!last.done || !wait_settled()) return;
        mode_settled();
        phase = (cfg.reset_at != 0 && resets_seen == 0) ? 6 : 5;
      end
      4: ;
      6: begin
        if (tb_cycle < 64'(cfg.reset_at) - 5) return;
        write_mode(NUM_THREADS / 2, 1'b0);
        phase = 4;
      end
      5: begin
        if (!apb.idle()) return;
        finished = 1'b1;
        phase    = 9;
      end
      default: ;
    endcase
  endfunction

  // Thread 3 (edge: 1) parks while the others fill their register limits
  function void run_pool();
    int parked = NUM_THREADS - 1;
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        request_park(parked);
        phase = 1;
      end
      1: begin
        if (!vif.park_ack[parked]) return;
        end_change(current);
        wait_until = tb_cycle + 3000;
        occ_prev   = 0;
        phase      = 2;
      end
      2: begin
        if (vif.in_ready[parked]) tb_error("in_ready of the parked thread is high");

        // Integer occupancy summed over the active threads, one read each
        if (poll == null) begin
          poll = apb.read(OCC_BASE + 12'(THREAD_STRIDE * occ_prev + 4 * RES_IREG));
        end else if (poll.done) begin
          occ_samples += int'(poll.rdata);
          if (occ_prev == parked && poll.rdata != 0)
            tb_error($sformatf("parked thread holds %0d speculative integer registers", poll.rdata));
          occ_prev++;
          poll = null;
          if (occ_prev == NUM_THREADS) begin
            if (occ_samples > occ_max_sum) occ_max_sum = occ_samples;
            occ_samples = 0;
            occ_prev    = 0;
          end
        end
        if (tb_cycle < wait_until || poll != null) return;
        request_unpark(parked);
        current = begin_change(CH_UNPARK, NUM_THREADS'(1) << parked);
        phase   = 3;
      end
      3: begin
        if (vif.park_ack[parked]) return;
        end_change(current);
        finished = 1'b1;
        phase    = 9;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Park with ops staged
  // ---------------------------------------------------------------------------
  // One park in drain mode for the thread-state stall reason. The thread runs
  // at its ROB floor with refills held (+hold_thread), so a held miss stops
  // its rename and its staging fills. The request goes out once in_ready has
  // been low for STAGED_RUN cycles without a kill, inside a hold with at
  // least STAGED_HOLD cycles left, and in_ready must still be low in the
  // cycle after. Staging then holds more than a group when the last ACTIVE
  // cycle begins, rename takes at most a group in it, and a STOPPING thread
  // takes none, so ops stay staged up to the flush kill.
  //
  // The search ends 1,800 cycles after it starts, so that a stop that runs
  // to its drain bound still ends before the second stall-counter read.
  localparam int STAGED_RUN   = 16;
  localparam int STAGED_HOLD  = 64;
  localparam int STAGED_BOUND = 1800;

  longint          staged_from;

  function void run_stall_park();
    int t = park_thread;

    case (phase)
      0: begin
        if (step_count == 0) begin
          if (units.lsq.hold_thread != t)
            tb_error($sformatf("the staged park needs the refills of thread %0d held, +hold_thread=%0d",
                               t, t));
          apb.push(1'b1, CTRL_ADDR, 32'h0);
          apb.push(1'b1, BOUND_ADDR, 32'(park_bound));
          staged_from = -1;
          step_count  = 1;
        end
        if (vif.in_ready[t] || vif.kill_valid[t]) staged_from = -1;
        else if (staged_from < 0) staged_from = tb_cycle;
        if (tb_cycle < wait_until || !apb.idle()) return;

        if (tb_cycle - wait_until > 64'(STAGED_BOUND)) begin
          tb_error($sformatf("thread %0d never had in_ready low for %0d cycles inside a held refill in %0d cycles",
                             t, STAGED_RUN, STAGED_BOUND));
          finished = 1'b1;
          phase    = 9;
          return;
        end
        if (staged_from < 0 || tb_cycle - staged_from + 1 < 64'(STAGED_RUN) ||
            units.lsq.hold_left(t) < 64'(STAGED_HOLD))
          return;
        $display("[tb] cycle %0d: park of thread %0d requested, in_ready low since cycle %0d, refill held until cycle %0d",
                 tb_cycle, t, staged_from, tb_cycle + units.lsq.hold_left(t));
        request_park(t);
        state.stop_at[t] = tb_cycle;
        phase = 1;
      end
      1: begin
        if (tb_cycle == state.stop_at[t] + 1) begin
          state.stop_staged[t] = !vif.in_ready[t] && !vif.kill_valid[t];
          if (state.stop_staged[t])
            $display("[tb] cycle %0d: last ACTIVE cycle of thread %0d with in_ready low", tb_cycle, t);
        end
        if (vif.kill_valid[t] && state.stop_kill_at[t] < 0) begin
          state.stop_kill_at[t] = tb_cycle;
          state.stop_report[t]  = vif.trap_valid[t] && vif.trap_kind[t] == TRAP_PARK;
        end
        if (vif.kill_valid[t] && tb_cycle == state.stop_kill_at[t])
          $display("MEASURE %s %s thread%0d_stop request %0d kill %0d resume_seq %0d in_flight %0d",
                   cfg.test_name, EDGE_BUILD ? "edge" : "main", t, state.stop_at[t], tb_cycle,
                   vif.kill_seq[t], state.accepted[t] - state.retired[t]);
        if (!vif.park_ack[t]) return;
        end_change(current);
        if (sfm_ctl_stop_pending(t) != 0)
          tb_error($sformatf("thread %0d parked without its park trap report", t));
        wait_until = tb_cycle + 300;
        phase      = 2;
      end
      2: begin
        if (vif.in_ready[t]) tb_error($sformatf("in_ready[%0d] high while parked", t));
        if (tb_cycle < wait_until) return;
        request_unpark(t);
        current = begin_change(CH_UNPARK, NUM_THREADS'(1) << t);
        phase   = 3;
      end
      3: begin
        if (vif.park_ack[t]) return;
        end_change(current);
        finished = 1'b1;
        phase    = 9;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Integer pool run empty while a thread is parked
  // ---------------------------------------------------------------------------
  // Every thread runs reg_hold, whose prologue gives each of its 31 integer
  // registers a register of its own, so the free list holds exactly the
  // speculative pool less the occupancies. Thread 3 parks with its
  // registers. Thread 0 fills a wide limit behind held refills while threads
  // 1 and 2 drop to their floors, and their refills are then held as well,
  // so no active thread frees a register. Thread 0 is held above a lowered
  // limit, and once the counts read through APB stand still, threads 1 and
  // 2 get limits whose summed headroom is exactly FREE_IREG. The partition
  // then offers them the whole shared part, and they take the last register.
  //
  // The edge build cannot run it. Thread 0 is its only active thread and
  // holds at most the widest limit that an apply allows beside the parked
  // thread's floor, six registers short of the pool.
  localparam logic [11:0] FREE_IREG_ADDR = 12'h04C;
  localparam logic [11:0] COUNTER_BASE   = 12'h800;

  localparam int POOL_PARKED     = 3;
  localparam int POOL_PROLOGUE   = 200;
  localparam int POOL_STEADY     = 4;
  localparam int POOL_FILL_BOUND = 800;
  localparam int POOL_HOLD_BOUND = 1600;
  localparam int POOL_EMPTY_MIN  = 256;
  localparam int POOL_STALL_LAG  = 2;
  localparam int POOL_RESUME     = 200;
  localparam int STALL_BASE      = 16;
  localparam int STALL_REASONS   = 12;
  localparam int STALL_INT_REGS  = 3;

  // One round reads the occupancies and then FREE_IREG
  localparam int COUNT_FREE = NUM_THREADS;

  sf_tb_apb_xfer   count_read    [COUNT_FREE+1];
  int              count_last    [COUNT_FREE+1];
  longint          count_retired [NUM_THREADS];
  int              count_same;

  longint          pool_hold_from;
  int              pool_donor_occ;
  int              pool_free_taken;
  int              pool_taker_limit [3];
  sf_tb_apb_xfer   free_poll;
  longint          free_read_at;
  longint          free_wanted_after;
  int              pool_free_min;
  int              pool_zero_reads;
  longint          pool_first_empty;
  longint          pool_last_empty;
  longint          pool_resume_from;
  longint          pool_retired_at [NUM_THREADS];
  bit              pool_resumed    [NUM_THREADS];
  int              parked_preg     [64];
  longint          parked_value    [64];
  sf_tb_apb_xfer   stall_before [NUM_THREADS][STALL_REASONS+1];
  sf_tb_apb_xfer   stall_after  [NUM_THREADS][STALL_REASONS+1];
  int              stall_delta  [NUM_THREADS][STALL_REASONS+1];
  longint          stall_window [NUM_THREADS];

  function void read_stalls(ref sf_tb_apb_xfer reads [NUM_THREADS][STALL_REASONS+1]);
    for (int t = 1; t <= 2; t++)
      for (int s = 1; s <= STALL_REASONS; s++)
        reads[t][s] = apb.read(COUNTER_BASE + 12'(THREAD_STRIDE * t + 4 * (STALL_BASE + s)));
  endfunction

  function bit stalls_read(sf_tb_apb_xfer reads [NUM_THREADS][STALL_REASONS+1]);
    for (int t = 1; t <= 2; t++)
      for (int s = 1; s <= STALL_REASONS; s++)
        if (reads[t][s] == null || !reads[t][s].done) return 1'b0;
    return 1'b1;
  endfunction

  // Steady counts
  function void restart_counts();
    count_same = 0;
    foreach (count_read[i]) begin
      count_read[i] = null;
      count_last[i] = -1;
    end
  endfunction

  function void read_counts();
    for (int t = 0; t < NUM_THREADS; t++)
      count_read[t] = apb.read(OCC_BASE + 12'(THREAD_STRIDE * t + 4 * RES_IREG));
    count_read[COUNT_FREE] = apb.read(FREE_IREG_ADDR);
    foreach (count_retired[t]) count_retired[t] = state.retired[t];
  endfunction

  // Returns 1 once POOL_STEADY rounds in a row read the counts of the round
  // before and no retire came in between. A thread that retires and renames
  // at one pace keeps its occupancy, which is why the retires are watched.
  function bit counts_steady();
    bit same = 1'b1;

    if (count_read[COUNT_FREE] == null) begin
      read_counts();
      return 1'b0;
    end
    if (!count_read[COUNT_FREE].done) return 1'b0;

    if (count_read[POOL_PARKED].rdata != '0)
      tb_error($sformatf("parked thread %0d holds %0d speculative integer registers", POOL_PARKED,
                         count_read[POOL_PARKED].rdata));
    foreach (count_read[i]) begin
      if (int'(count_read[i].rdata) != count_last[i]) same = 1'b0;
      count_last[i] = int'(count_read[i].rdata);
    end
    foreach (count_retired[t])
      if (state.retired[t] != count_retired[t]) same = 1'b0;
    count_same = same ? count_same + 1 : 0;
    if (count_same >= POOL_STEADY) return 1'b1;
    read_counts();
    return 1'b0;
  endfunction

  function int held_sum();
    int sum = 0;
    for (int t = 0; t < NUM_THREADS; t++) sum += count_last[t];
    return sum;
  endfunction

  // FREE_IREG polled one read at a time
  function void watch_free();
    int free;

    if (free_poll != null && !free_poll.done) return;
    if (free_poll != null) begin
      free         = int'(free_poll.rdata);
      free_read_at = free_poll.done_cycle;
      if (free < pool_free_min) pool_free_min = free;
      if (free == 0) begin
        if (pool_first_empty < 0)
          $display("[tb] cycle %0d: FREE_IREG reads zero with thread %0d parked", tb_cycle,
                   POOL_PARKED);
        if (pool_first_empty < 0) pool_first_empty = free_read_at;
        pool_last_empty = free_read_at;
        pool_zero_reads++;
      end else if (pool_first_empty >= 0) begin
        tb_error($sformatf("FREE_IREG read %0d at cycle %0d after it read zero, with every refill held",
                           free, free_read_at));
      end
    end
    free_poll = apb.read(FREE_IREG_ADDR);
  endfunction

  // The holds end and the limits go back to the shares of the mode, so that
  // no later rename wait is judged against a floor. The parked thread's
  // committed map and values must be as it left them, and it is unparked.
  function void end_pool_hold();
    for (int t = 0; t < NUM_THREADS; t++) state.refill_hold[t] = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      write_limit(t, RES_ROB, pool(RES_ROB) / cfg.mode);
      write_limit(t, RES_IREG, pool(RES_IREG) / cfg.mode);
    end
    apply_and_check();

    for (int a = 0; a < 64; a++)
      if (sfm_committed_preg(POOL_PARKED, a) != parked_preg[a] ||
          sfm_committed_value(POOL_PARKED, a) != parked_value[a])
        tb_error($sformatf("parked thread %0d %s%0d: register %0d value 0x%016h, parked with register %0d value 0x%016h",
                           POOL_PARKED, a >= 32 ? "f" : "x", a % 32,
                           sfm_committed_preg(POOL_PARKED, a), sfm_committed_value(POOL_PARKED, a),
                           parked_preg[a], parked_value[a]));

    request_unpark(POOL_PARKED);
    current = begin_change(CH_UNPARK, NUM_THREADS'(1) << POOL_PARKED);
    pool_resume_from = tb_cycle;
    for (int t = 0; t < NUM_THREADS; t++) begin
      pool_retired_at[t] = state.retired[t];
      pool_resumed[t]    = 1'b0;
    end
    free_poll = null;
    phase     = 9;
  endfunction

  function void run_pool_empty();
    if (phase >= 1 && phase <= 8 && vif.in_ready[POOL_PARKED] && vif.park_ack[POOL_PARKED])
      tb_error("in_ready of the parked thread is high");
    if (phase >= 6 && phase <= 8) watch_free();

    case (phase)
      0: begin
        pool_donor_occ    = -1;
        pool_free_taken   = -1;
        pool_free_min     = INT_PREGS;
        pool_zero_reads   = 0;
        pool_first_empty  = -1;
        pool_last_empty   = -1;
        pool_resume_from  = -1;
        free_poll         = null;
        free_read_at      = -1;
        free_wanted_after = -1;
        if (NUM_THREADS < 4 || cfg.mode < 4) begin
          tb_error("the pool scenario needs four threads");
          finished = 1'b1;
          return;
        end

        // Past the prologue and the first loop branches, which mispredict
        for (int t = 0; t < NUM_THREADS; t++)
          if (state.retired[t] < 64'(POOL_PROLOGUE)) return;
        request_park(POOL_PARKED);
        phase = 1;
      end

      // Thread 0 fills a wide limit behind held refills, and threads 1 and 2
      // drop to their floors
      1: begin
        if (!vif.park_ack[POOL_PARKED]) return;
        end_change(current);
        for (int a = 0; a < 64; a++) begin
          parked_preg[a]  = sfm_committed_preg(POOL_PARKED, a);
          parked_value[a] = sfm_committed_value(POOL_PARKED, a);
        end
        $display("[tb] cycle %0d: thread %0d parked with %0d integer registers committed", tb_cycle,
                 POOL_PARKED, sfm_committed_regs(POOL_PARKED, 0));

        for (int t = 0; t < NUM_THREADS; t++) begin
          write_limit(t, RES_IREG, (t == 0) ? 2 * pool(RES_IREG) / 3 : FLOOR[RES_IREG]);
          write_limit(t, RES_ROB, (t == 0) ? pool(RES_ROB) - 3 * FLOOR[RES_ROB] : FLOOR[RES_ROB]);
        end
        apply_and_check();
        state.refill_hold[0] = 1'b1;
        pool_hold_from = tb_cycle;
        restart_counts();
        phase = 2;
      end

      // Threads 1 and 2 are held once they are back within their floors
      2: begin
        if (count_read[COUNT_FREE] != null && !count_read[COUNT_FREE].done) return;
        if (count_read[COUNT_FREE] == null || count_read[1].rdata > FLOOR[RES_IREG] ||
            count_read[2].rdata > FLOOR[RES_IREG]) begin
          if (tb_cycle - pool_hold_from < 64'(POOL_FILL_BOUND)) begin
            read_counts();
            return;
          end
          tb_error($sformatf("threads 1 and 2 still hold %0d and %0d integer registers %0d cycles after the apply",
                             count_read[1].rdata, count_read[2].rdata, POOL_FILL_BOUND));
          end_pool_hold();
          return;
        end
        for (int t = 1; t <= 2; t++) state.refill_hold[t] = 1'b1;
        restart_counts();
        phase = 3;
      end

      // Thread 0 lowered to its floor once nothing moves
      3: begin
        if (!counts_steady()) begin
          if (tb_cycle - pool_hold_from < 64'(POOL_FILL_BOUND)) return;
          tb_error($sformatf("the integer counts did not stand still within %0d cycles of the holds",
                             POOL_FILL_BOUND));
          end_pool_hold();
          return;
        end
        pool_donor_occ = count_last[0];
        write_limit(0, RES_IREG, FLOOR[RES_IREG]);
        apply_and_check();
        pool_short = 1'b1;
        restart_counts();
        phase = 4;
      end

      // Summed headroom of threads 1 and 2 set to the free count. With every
      // thread holding 31 committed registers of its own, the free count and
      // the occupancies sum to the speculative pool.
      4: begin
        int left;

        if (!last.done || !counts_steady()) begin
          if (tb_cycle - pool_hold_from < 64'(POOL_FILL_BOUND)) return;
          tb_error($sformatf("the integer counts did not stand still within %0d cycles of the holds",
                             POOL_FILL_BOUND));
          end_pool_hold();
          return;
        end
        pool_free_taken = count_last[COUNT_FREE];
        if (pool_free_taken + held_sum() != pool(RES_IREG)) begin
          tb_error($sformatf("FREE_IREG %0d and the occupancies %0d do not sum to the pool of %0d",
                             pool_free_taken, held_sum(), pool(RES_IREG)));
          for (int t = 0; t < NUM_THREADS; t++)
            $display("[tb] thread %0d holds %0d integer registers committed", t,
                     sfm_committed_regs(t, 0));
        end

        left = pool_free_taken;
        for (int t = 1; t <= 2; t++) begin
          int share = (t == 1) ? left - left / 2 : left;
          pool_taker_limit[t] = count_last[t] + share;
          left -= share;
          write_limit(t, RES_IREG, pool_taker_limit[t]);
          write_limit(t, RES_ROB, (pool(RES_ROB) - 2 * FLOOR[RES_ROB]) / 2);
        end
        write_limit(0, RES_ROB, FLOOR[RES_ROB]);
        if (apply_errors() != '0 || pool_taker_limit[1] < FLOOR[RES_IREG] ||
            pool_taker_limit[2] < FLOOR[RES_IREG]) begin
          tb_error($sformatf("thread 0 holds %0d integer registers, too few for taker limits of %0d and %0d",
                             count_last[0], pool_taker_limit[1], pool_taker_limit[2]));
          end_pool_hold();
          return;
        end
        apply_and_check();
        $display("[tb] cycle %0d: threads 0 to 2 hold %0d, %0d and %0d, FREE_IREG %0d, limits of threads 1 and 2 set to %0d and %0d",
                 tb_cycle, count_last[0], count_last[1], count_last[2], pool_free_taken,
                 pool_taker_limit[1], pool_taker_limit[2]);
        phase = 5;
      end

      5: begin
        if (!last.done) return;
        phase = 6;
      end

      // Stall counts of the takers over a span in which every FREE_IREG
      // read, one before it and one after it included, is zero
      6: begin
        if (pool_first_empty < 0) begin
          if (tb_cycle - pool_hold_from < 64'(POOL_HOLD_BOUND)) return;
          end_pool_hold();
          return;
        end
        read_stalls(stall_before);
        expect_read(OCC_BASE + 12'(THREAD_STRIDE * POOL_PARKED + 4 * RES_IREG), '0);
        phase = 7;
      end

      7: begin
        if (!stalls_read(stall_before) || tb_cycle - pool_first_empty < 64'(POOL_EMPTY_MIN)) return;
        read_stalls(stall_after);
        phase = 8;
      end

      8: begin
        if (!stalls_read(stall_after)) return;
        if (free_wanted_after < 0) free_wanted_after = tb_cycle;
        if (free_read_at <= free_wanted_after) return;

        for (int t = 1; t <= 2; t++) begin
          for (int s = 1; s <= STALL_REASONS; s++)
            stall_delta[t][s] = int'(stall_after[t][s].rdata - stall_before[t][s].rdata);
          stall_window[t] = stall_after[t][STALL_INT_REGS].done_cycle -
                            stall_before[t][STALL_INT_REGS].done_cycle;
          if (64'(stall_delta[t][STALL_INT_REGS]) < stall_window[t] - 64'(POOL_STALL_LAG))
            tb_error($sformatf("thread %0d counted %0d integer register stalls in %0d cycles of an empty free list",
                               t, stall_delta[t][STALL_INT_REGS], stall_window[t]));
        end
        end_pool_hold();
      end

      9: begin
        if (vif.park_ack[POOL_PARKED]) return;
        end_change(current);
        phase = 10;
      end

      // Every thread retires again, each past what it held, before the
      // integer room is judged again by the rename wait
      10: begin
        bit all = 1'b1;
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (state.retired[t] - pool_retired_at[t] >= 64'(POOL_RESUME) || (sfm_done(t) != 0))
            pool_resumed[t] = 1'b1;
          all &= pool_resumed[t];
        end
        if (!all && tb_cycle - pool_resume_from < 3 * CHANGE_BOUND) return;
        for (int t = 0; t < NUM_THREADS; t++)
          if (!pool_resumed[t])
            tb_error($sformatf("thread %0d retired %0d ops in the %0d cycles after the refills and the unpark, %0d needed",
                               t, state.retired[t] - pool_retired_at[t], tb_cycle - pool_resume_from,
                               POOL_RESUME));
        pool_short = 1'b0;
        finished   = 1'b1;
        phase      = 11;
      end

      default: ;
    endcase
  endfunction

  // The first counterexample of the model: a thread asked offline and then
  // to park instead, while its stop is under way. Where the fall of
  // offline_req lands against the flush decides the outcome: before the flush
  // begins the stop is a park with its report, during the flush the thread
  // parks with its registers and no report, and after it the thread goes
  // fully offline and comes back into PARKED with its numbering restarted.
  // The flush has no fixed delay, so the fall is swept from one to
  // OFFLINE_PARK_SWEEP cycles after the request in both stop modes, and the
  // outcome of each stop is taken from the kill bus, the acknowledges and
  // THREAD_STATE. The test fails if no fall landed in a flush.
  localparam int OFFLINE_PARK_SWEEP = 8;

  function void run_offline_to_park();
    if (phase inside {1, 2, 5}) begin
      follow_stop(1);
      if (!stop_killed && vif.kill_valid[1] && sfm_ctl_stop_pending(1) == 0) begin
        stop_killed   = 1'b1;
        stop_reported = vif.trap_valid[1] && vif.trap_kind[1] == TRAP_PARK;
      end
    end
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (round >= rounds(2 * OFFLINE_PARK_SWEEP)) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        apb.push(1'b1, CTRL_ADDR, 32'(round % 2));
        set_park(1, 1'b1);
        set_offline(1, 1'b1);
        state.hold[1] = 1'b1;
        sfm_ctl_stop(1, REPORT_EITHER);
        stop_accepting(1);
        current       = begin_change(CH_PARK, NUM_THREADS'(2));
        wait_until    = tb_cycle + 1 + (64'(round) / 2) % 64'(OFFLINE_PARK_SWEEP);
        stop_rank     = 0;
        stop_offline  = 1'b0;
        stop_killed   = 1'b0;
        stop_reported = 1'b0;
        state_poll    = null;
        phase         = 1;
      end
      1: begin
        if (tb_cycle < wait_until) return;
        set_offline(1, 1'b0);
        phase = 2;
      end
      2: begin
        if (!vif.park_ack[1]) return;
        end_change(current);
        if (sfm_ctl_stop_pending(1) != 0)
          tb_error("thread 1 parked without its flush kill");
        phase = 5;
      end
      5: begin
        // Settled once THREAD_STATE shows PARKED
        if (stop_rank < state_rank(ST_PARKED) || state_poll != null) return;
        sfm_ctl_settle(1, int'(stop_offline));
        if (stop_offline) begin
          stops_offline++;
          thread_back_parked(1);
        end else begin
          stops_parked++;
          if (stop_reported) stops_reported++;
          else stops_unreported_parked++;
        end
        if (stop_offline && stop_reported)
          tb_error("thread 1 gave a park report and then went offline");
        check_held_none(1);
        wait_until = tb_cycle + 100;
        phase      = 3;
      end
      3: begin
        if (tb_cycle < wait_until) return;
        request_unpark(1);
        phase = 4;
      end
      4: begin
        if (vif.park_ack[1]) return;
        round++;
        wait_until = tb_cycle + 400;
        phase      = 0;
      end
      default: ;
    endcase
  endfunction

  // Order in which a stop may pass through the states
  function int state_rank(int value);
    case (value)
      ST_ACTIVE:    return 0;
      ST_STOPPING:  return 1;
      ST_RELEASING: return 2;
      ST_OFFLINE:   return 3;
      ST_PARKED:    return 4;
      default:      return -1;
    endcase
  endfunction

  // THREAD_STATE is read back to back during the stop, so every sample is
  // two cycles apart. RELEASING and OFFLINE last at least one cycle each, so
  // a thread that goes offline is always seen in one of them, and its
  // offline_ack is taken as the same evidence.
  function void follow_stop(int t);
    if (vif.offline_ack[t]) stop_offline = 1'b1;
    if (state_poll != null && state_poll.done) begin
      int value = int'(state_poll.rdata[4*t +: 4]);
      int rank  = state_rank(value);
      state_samples++;
      if (rank < 0 || rank < stop_rank)
        tb_error($sformatf("THREAD_STATE shows thread %0d in state %0d after rank %0d during its stop",
                           t, value, stop_rank));
      else stop_rank = rank;
      if (value inside {ST_RELEASING, ST_OFFLINE}) stop_offline = 1'b1;
      state_poll = null;
    end
    if (state_poll == null && stop_rank < state_rank(ST_PARKED))
      state_poll = apb.read(THREAD_STATE_ADDR);
  endfunction

  // ---------------------------------------------------------------------------
  // Offline thread brought back with park_req high
  // ---------------------------------------------------------------------------
  // The thread must go from OFFLINE to PARKED with no cycle in ACTIVE, so
  // in_ready stays low until park_req falls. park_req rises a varied number
  // of cycles before offline_req falls, or in the same cycle.
  function int park_lead();
    int leads [4] = '{40, 1, 0, 120};
    return leads[round % 4];
  endfunction

  function logic [31:0] req_word(int t, bit park, bit park_ack, bit offline, bit offline_ack);
    return (32'(park) << t) | (32'(park_ack) << (REQ_PARK_ACK + t)) |
           (32'(offline) << (REQ_OFFLINE + t)) | (32'(offline_ack) << (REQ_OFFLINE_ACK + t));
  endfunction

  // The model takes the thread back at once, and the front end holds its
  // ops until the unpark
  function void thread_back_parked(int t);
    restarted[t] = tb_cycle;
    state.restart(t);
    sfm_ctl_online(t);
    state.running[t]    = 1'b1;
    state.hold[t]       = 1'b1;
    first_ready[t]      = 1'b0;
    accept_off_at[t]    = -1;
    state.may_accept[t] = 1'b0;
  endfunction

  // THREAD_STATE may show the thread OFFLINE or PARKED only
  function void watch_state(int t, bit again);
    if (vif.in_ready[t])
      tb_error($sformatf("in_ready[%0d] high while thread %0d leaves OFFLINE with park_req high",
                         t, t));
    if (state_poll == null) begin
      if (again) state_poll = apb.read(THREAD_STATE_ADDR);
      return;
    end
    if (!state_poll.done) return;
    state_samples++;
    if (!(int'(state_poll.rdata[4*t +: 4]) inside {ST_OFFLINE, ST_PARKED}))
      tb_error($sformatf("THREAD_STATE shows thread %0d in state %0d while it leaves OFFLINE with park_req high",
                         t, state_poll.rdata[4*t +: 4]));
    state_poll = null;
  endfunction

  function void run_offline_hold_park();
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (round >= rounds(8)) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        target = 1 + round % (NUM_THREADS - 1);
        apb.push(1'b1, CTRL_ADDR, 32'(round % 2));
        request_offline(target);
        phase = 1;
      end
      1: begin
        if (!vif.offline_ack[target]) return;
        end_change(current);
        if (sfm_ctl_stop_pending(target) != 0)
          tb_error($sformatf("thread %0d went offline without its flush kill", target));
        thread_gone(target);
        check_released(target);
        expect_read(THREAD_REQ_ADDR, req_word(target, 1'b0, 1'b0, 1'b1, 1'b1));
        wait_until  = tb_cycle + 200;
        req_poll    = null;
        park_set_at = -1;
        phase       = 2;
      end
      2: begin
        if (vif.in_ready[target]) tb_error($sformatf("in_ready[%0d] high while offline", target));
        if (park_set_at < 0 && tb_cycle >= wait_until - 64'(park_lead())) begin
          set_park(target, 1'b1);
          park_set_at = tb_cycle;
        end

        // Both requests live before the return, once both are registered
        if (park_set_at >= 0 && req_poll == null && apb.idle() &&
            tb_cycle >= park_set_at + 3 && tb_cycle + 4 < wait_until)
          req_poll = apb.read(THREAD_REQ_ADDR);
        if (tb_cycle < wait_until) return;
        set_park(target, 1'b1);
        thread_back_parked(target);
        set_offline(target, 1'b0);
        current    = begin_change(CH_ONLINE, NUM_THREADS'(1) << target);
        state_poll = null;
        phase      = 3;
      end
      3: begin
        watch_state(target, 1'b1);
        if (!vif.park_ack[target]) return;
        end_change(current);
        if (req_poll != null) begin
          req_samples++;
          if (!req_poll.done || req_poll.rdata !== req_word(target, 1'b1, 1'b0, 1'b1, 1'b1))
            tb_error($sformatf("THREAD_REQ 0x%08h with park and offline requested for thread %0d, expected 0x%08h",
                               req_poll.rdata, target, req_word(target, 1'b1, 1'b0, 1'b1, 1'b1)));
        end
        wait_until = tb_cycle + 300;
        phase      = 4;
      end
      4: begin
        // Settled in PARKED with nothing held
        watch_state(target, 1'b0);
        if (state_poll != null || !apb.idle()) return;
        expect_read(THREAD_STATE_ADDR, thread_state_word(mode) & ~(32'hf << (4 * target)) |
                    (32'(ST_PARKED) << (4 * target)));
        expect_read(THREAD_REQ_ADDR, req_word(target, 1'b1, 1'b1, 1'b0, 1'b0));
        check_released(target);
        phase = 5;
      end
      5: begin
        if (vif.in_ready[target]) tb_error($sformatf("in_ready[%0d] high while parked", target));
        if (tb_cycle < wait_until) return;
        request_unpark(target);
        current = begin_change(CH_UNPARK, NUM_THREADS'(1) << target);
        phase   = 6;
      end
      6: begin
        if (vif.park_ack[target]) return;
        end_change(current);
        round++;
        wait_until = tb_cycle + 600;
        phase      = 0;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Status and fence state under traffic
  // ---------------------------------------------------------------------------
  // STATUS read in the setup phase right after an accepted MODE or FENCE
  // write shows the change, and the FENCE_STATE of a fenced port is set
  // exactly when its busy flag is clear. Busy flags of open ports must be
  // seen set at least once under traffic.
  function logic [31:0] fence_port();
    return EDGE_BUILD ? 32'h002 : 32'h004;
  endfunction

  // The fence bit and the busy flag of one port may be one cycle apart while
  // a fence takes hold, so they are compared only once it has
  function void check_fence_state(sf_tb_apb_xfer x, logic [31:0] fenced, bit settled);
    logic [15:0] done_bits = x.rdata[15:0];
    logic [15:0] busy_bits = x.rdata[31:16];
    status_reads++;
    if ((done_bits & ~fenced[15:0]) != '0)
      tb_error($sformatf("FENCE_STATE 0x%08h shows a fence on a port not fenced (FENCE 0x%03h)",
                         x.rdata, fenced));
    if (settled && (done_bits & busy_bits) != '0)
      tb_error($sformatf("FENCE_STATE 0x%08h shows a fenced port with its busy flag set", x.rdata));
    if ((busy_bits & ~fenced[15:0]) != '0) busy_seen++;
  endfunction

  function void run_status();
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (round >= 2) begin
          phase = 4;
          return;
        end

        // Mode down then up, with STATUS read in the next setup phase
        expect_read(STATUS_ADDR, '0);
        write_mode((round == 0) ? NUM_THREADS / 2 : NUM_THREADS);
        expect_read(STATUS_ADDR, STATUS_BUSY | STATUS_MODE);
        phase = 1;
      end
      1: begin
        if (!last.done || !wait_settled()) return;
        mode_settled();
        expect_read(STATUS_ADDR, '0);
        round++;
        wait_until = tb_cycle + 600;
        phase      = 0;
      end
      4: begin
        if (tb_cycle < wait_until) return;
        expect_read(STATUS_ADDR, '0);
        last    = apb.write(FENCE_ADDR, fence_port());
        expect_read(STATUS_ADDR, STATUS_BUSY | 32'h4);
        current = begin_change(CH_FENCE, '0);
        phase   = 5;
      end
      5: begin
        // FENCE_STATE while the fence takes hold
        if (state_poll == null) state_poll = apb.read(FENCE_STATE_ADDR);
        else if (state_poll.done) begin
          check_fence_state(state_poll, fence_port(), 1'b0);
          state_poll = null;
        end
        if (!last.done || !wait_settled()) return;
        end_change(current, settled_at);
        apb.push_xfer(masked_read(FENCE_STATE_ADDR, fence_port(), 32'h0000ffff | (fence_port() << 16)));
        wait_until = tb_cycle + 800;
        state_poll = null;
        phase      = 6;
      end
      6: begin
        // Fenced and idle, then open again
        if (state_poll == null) state_poll = apb.read(FENCE_STATE_ADDR);
        else if (state_poll.done) begin
          check_fence_state(state_poll, fence_port(), 1'b1);
          if ((state_poll.rdata & fence_port()) == '0)
            tb_error($sformatf("FENCE_STATE 0x%08h: the fenced port no longer shows its fence",
                               state_poll.rdata));
          state_poll = null;
        end
        if (tb_cycle < wait_until || state_poll != null) return;
        last    = apb.write(FENCE_ADDR, '0);
        current = begin_change(CH_UNFENCE, '0);
        phase   = 7;
      end
      7: begin
        if (!last.done || !wait_settled()) return;
        end_change(current, settled_at);
        apb.push_xfer(masked_read(FENCE_STATE_ADDR, '0, 32'h0000ffff));
        wait_until = tb_cycle + 800;
        phase      = 8;
      end
      8: begin
        if (state_poll == null) state_poll = apb.read(FENCE_STATE_ADDR);
        else if (state_poll.done) begin
          check_fence_state(state_poll, '0, 1'b1);
          state_poll = null;
        end
        if (tb_cycle < wait_until || state_poll != null || !apb.idle()) return;
        finished = 1'b1;
        phase    = 9;
      end
      default: ;
    endcase
  endfunction

  function sf_tb_apb_xfer masked_read(logic [11:0] addr, logic [31:0] value, logic [31:0] mask);
    sf_tb_apb_xfer x = new();
    x.write       = 1'b0;
    x.addr        = addr;
    x.check       = 1'b1;
    x.expect_data = value;
    x.check_mask  = mask;
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // Stops aimed at a load cancel
  // ---------------------------------------------------------------------------
  // Threads 1 and up are parked and taken offline in turn, in flush mode. The
  // kill cancel checker picks the cycle of each request, which stays at -1
  // until it does.
  function void request_stop(int t);
    stop_request = tb_cycle;
    stop_waiting = 1'b1;
    if (stop_park) request_park(t);
    else request_offline(t);
  endfunction

  function bit flush_due(int t);
    return stop_waiting && target == t;
  endfunction

  function bit stop_unaimed(int t);
    return scenario == "kill_cancel" && target == t && phase == 1 && request_at < 0;
  endfunction

  function void note_stop_delay(int delay);
    if (stop_delay[0] < 0 || delay < stop_delay[0]) stop_delay[0] = delay;
    if (delay > stop_delay[1]) stop_delay[1] = delay;
  endfunction

  function void run_kill_cancel();
    case (phase)
      0: begin
        if (step_count == 0) begin
          apb.push(1'b1, CTRL_ADDR, 32'h1);
          step_count = 1;
        end
        if (tb_cycle < wait_until) return;
        if (round >= rounds(4 * (NUM_THREADS - 1))) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        target     = 1 + (round / 2) % (NUM_THREADS - 1);
        stop_park  = (round % 2 == 0);
        request_at = -1;
        stop_aims++;
        phase      = 1;
      end
      1: begin
        if (request_at < 0 || tb_cycle < request_at) return;
        request_stop(target);
        phase = 2;
      end
      2: begin
        if (!vif.kill_valid[target] || (sfm_ctl_stop_pending(target) != 0)) return;
        note_stop_delay(int'(tb_cycle - stop_request));
        stop_waiting = 1'b0;
        phase        = 3;
      end
      3: begin
        if (stop_park) begin
          if (!vif.park_ack[target]) return;
          end_change(current);
          request_unpark(target);
          current = begin_change(CH_UNPARK, NUM_THREADS'(1) << target);
          phase   = 5;
          return;
        end
        if (!vif.offline_ack[target]) return;
        end_change(current);
        thread_gone(target);
        check_released(target);
        wait_until = tb_cycle + 50;
        phase      = 4;
      end
      4: begin
        if (tb_cycle < wait_until) return;
        thread_back(target);
        set_offline(target, 1'b0);
        current = begin_change(CH_ONLINE, NUM_THREADS'(1) << target);
        phase   = 5;
      end
      5: begin
        if (stop_park ? vif.park_ack[target] : vif.offline_ack[target]) return;
        end_change(current);
        round++;
        wait_until = tb_cycle + 100 + 64'($urandom_range(100, 0));
        phase      = 0;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Streams of applies and parks
  // ---------------------------------------------------------------------------
  // Each round is one change for the share window, from its first request
  // to its last completion. The changes inside it are judged one by one
  // against the change bound.
  function logic [NUM_THREADS-1:0] stream_named();
    logic [NUM_THREADS-1:0] named = '0;
    if (scenario == "apply_stream") named[1] = 1'b1;
    else for (int k = 0; k < stream_threads; k++) named[NUM_THREADS - 1 - k] = 1'b1;
    return named;
  endfunction

  function bit unnamed_waiting();
    logic [NUM_THREADS-1:0] named = stream_named();
    for (int t = 0; t < mode; t++)
      if (!named[t] && state.running[t] && vif.in_valid[t][0] && !vif.in_ready[t]) return 1'b1;
    return 1'b0;
  endfunction

  // The wait monitor sees a pick of cycle c in the in_ready of c+1, so the
  // three cycles from the first one with the change in force are excused
  // one cycle later at the ports
  function void excuse_after(longint first_cycle, int extra = 0);
    starve.excuse(first_cycle + 1, first_cycle + 3 + 64'(extra));
    stream_excuses++;
  endfunction

  function bit stream_open();
    return stream_round >= 0 && tb_cycle < stream_end;
  endfunction

  function void begin_stream();
    stream_round = changes.size();
    stream_end   = tb_cycle + 64'(stream_cycles);
    void'(begin_change(CH_STREAM, stream_named()));
  endfunction

  // The next round waits a whole window, so its window before holds no
  // part of this one
  function void end_stream();
    end_change(stream_round);
    stream_round = -1;
    round++;
    wait_until = tb_cycle + 64'(share_window) + 64'(STREAM_TAIL);
  endfunction

  // Shadow write, APPLY and a read of the value in force, taking the
  // limit, the weight and the reserve of thread 1 in turn, those of them
  // that stream_fields enables (bits 0 to 2). With none enabled each
  // apply copies the values already in force and changes nothing.
  function void push_stream_apply();
    int                t     = 1;
    int                share = pool(RES_IREG) / mode;
    int                field = 3;
    sf_tb_stream_apply item  = new();

    for (int k = 0; k < 3 && stream_fields != 0; k++)
      if (stream_fields[(stream_field + k) % 3]) begin
        field         = (stream_field + k) % 3;
        stream_field += k;
        break;
      end
    case (field)
      0: begin
        write_limit(t, RES_IREG, (shadow_limit[t][RES_IREG] == share) ? share - STREAM_STEP : share);
        item.addr    = LIMIT_LIVE_BASE + 12'(THREAD_STRIDE * t + 4 * RES_IREG);
        item.value   = 32'(shadow_limit[t][RES_IREG]);
        item.excuses = 1'b1;
      end
      1: begin
        shadow_weight[t] = (shadow_weight[t] == 1) ? 2 : 1;
        apb.push(1'b1, WEIGHT_ADDR, weight_word());
        item.addr  = WEIGHT_LIVE_ADDR;
        item.value = weight_word();
      end
      2: begin
        write_reserve(t, RES_IREG, (shadow_reserve[t][RES_IREG] == FLOOR[RES_IREG]) ?
                      FLOOR[RES_IREG] + STREAM_STEP : FLOOR[RES_IREG]);
        item.addr    = RESERVE_LIVE_BASE + 12'(THREAD_STRIDE * t + 4 * RES_IREG);
        item.value   = 32'(shadow_reserve[t][RES_IREG]);
        item.excuses = 1'b1;
      end
      default: begin
        item.addr  = LIMIT_LIVE_BASE + 12'(THREAD_STRIDE * t + 4 * RES_IREG);
        item.value = 32'(shadow_limit[t][RES_IREG]);
      end
    endcase
    stream_field++;
    if (apply_errors() != '0) tb_error("a stream apply breaks a rule of the partition");

    item.apply = apb.write(APPLY_ADDR, 32'h1);
    item.read  = apb.read(item.addr);
    live_weight[t]         = shadow_weight[t];
    live_limit[t][RES_IREG]   = shadow_limit[t][RES_IREG];
    live_reserve[t][RES_IREG] = shadow_reserve[t][RES_IREG];
    stream_items.push_back(item);
  endfunction

  // An apply is complete in the setup phase of the first read that shows
  // its value in force. A read that still shows the old value holds the
  // stream and is repeated.
  function void track_stream_applies();
    foreach (stream_items[i]) begin
      sf_tb_stream_apply item = stream_items[i];
      if (!item.apply.done || item.noted) continue;
      item.noted = 1'b1;
      if (item.excuses) excuse_after(item.apply.done_cycle + 1);
      if (unnamed_waiting()) stream_overlaps++;
    end

    while (stream_items.size() > 0 && stream_items[0].read.done) begin
      sf_tb_stream_apply item = stream_items[0];
      longint            latency = item.read.done_cycle - 1 - item.apply.done_cycle;
      if (item.read.rdata == item.value) begin
        record_latency(CH_APPLY, latency);
        if (latency > stream_worst) stream_worst = latency;
        stream_applies++;
        stream_held = 1'b0;
        void'(stream_items.pop_front());
        continue;
      end
      if (!stream_held) stream_late++;
      stream_held = 1'b1;
      if (latency > 64'(CHANGE_BOUND)) begin
        tb_error($sformatf("an apply of cycle %0d shows 0x%0h at 0x%03h after %0d cycles, expected 0x%0h",
                           item.apply.done_cycle, item.read.rdata, item.addr, latency, item.value));
        void'(stream_items.pop_front());
        stream_held = 1'b0;
        continue;
      end
      item.read = apb.read(item.addr);
      break;
    end
  endfunction

  function void run_apply_stream();
    track_stream_applies();
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (round >= rounds(2)) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        begin_stream();
        phase = 1;
      end
      1: begin
        if (stream_open()) begin
          if (apb.pending.size() == 0 && !stream_held) push_stream_apply();
          return;
        end
        if (stream_items.size() > 0 || !apb.idle()) return;
        end_stream();
        phase = 0;
      end
      default: ;
    endcase
  endfunction

  // Each named thread is parked, unparked as soon as park_ack is seen, and
  // parked again after a random 0 to stream_gap active cycles, so some
  // flushes find ops in flight and some find none. A request level acts
  // from the second cycle after it is first sampled, which the testbench
  // cannot see, so its excuse runs one cycle longer.
  function void step_park_stream(int t);
    case (stream_phase[t])
      0: begin
        if (!stream_open() || tb_cycle < stream_next[t]) return;
        set_park(t, 1'b1);
        state.hold[t] = 1'b1;
        sfm_ctl_stop(t, REPORT_REQUIRED);
        stop_accepting(t);
        excuse_after(tb_cycle + 2, 1);
        stream_start[t] = tb_cycle;
        stream_phase[t] = 1;
      end
      1: begin
        if (!vif.park_ack[t]) begin
          if (tb_cycle - stream_start[t] == 64'(CHANGE_BOUND) + 1)
            tb_error($sformatf("thread %0d not parked %0d cycles after its request", t, CHANGE_BOUND));
          return;
        end
        record_latency(CH_PARK, tb_cycle - stream_start[t]);
        if (sfm_ctl_stop_pending(t) != 0)
          tb_error($sformatf("thread %0d parked without its park trap report", t));
        excuse_after(tb_cycle);
        if (unnamed_waiting()) stream_overlaps++;
        request_unpark(t);
        stream_start[t] = tb_cycle;
        stream_phase[t] = 2;
      end
      2: begin
        if (vif.park_ack[t]) begin
          if (tb_cycle - stream_start[t] == 64'(CHANGE_BOUND) + 1)
            tb_error($sformatf("thread %0d still parked %0d cycles after its unpark", t, CHANGE_BOUND));
          return;
        end
        record_latency(CH_UNPARK, tb_cycle - stream_start[t]);
        excuse_after(tb_cycle);
        if (unnamed_waiting()) stream_overlaps++;
        stream_parks++;
        stream_next[t]  = tb_cycle + 64'($urandom_range(stream_gap, 0));
        stream_phase[t] = 0;
      end
      default: ;
    endcase
  endfunction

  function void run_park_stream();
    logic [NUM_THREADS-1:0] named = stream_named();
    bit                     quiet = 1'b1;
    case (phase)
      0: begin
        if (tb_cycle < wait_until) return;
        if (round >= rounds(2)) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        apb.push(1'b1, CTRL_ADDR, 32'(round % 2));
        begin_stream();
        foreach (stream_next[t]) stream_next[t] = tb_cycle;
        phase = 1;
      end
      1: begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (!named[t]) continue;
          step_park_stream(t);
          if (stream_phase[t] != 0) quiet = 1'b0;
        end
        if (stream_open() || !quiet) return;
        end_stream();
        phase = 0;
      end
      default: ;
    endcase
  endfunction

  // Figures of a stream, the waits of the unnamed threads against the bound
  // in force, and the aim: enough changes, some of them met by a waiting
  // unnamed thread
  function void report_stream(string build);
    logic [NUM_THREADS-1:0] named = stream_named();
    int                     bound = sf_tb_bound_regs::stored(cfg.starve_bound);
    int                     completed = (scenario == "apply_stream") ? stream_applies : stream_parks;
    int                     wait_worst  = 0;
    int                     wait_thread = -1;

    if (!sf_tb_bound_regs::legal(bound)) bound = sfr_const("STARVE_BOUND_RESET");
    for (int t = 0; t < mode; t++) begin
      if (named[t]) continue;
      if (starve.wait_max[t] > wait_worst || wait_thread < 0) begin
        wait_worst  = starve.wait_max[t];
        wait_thread = t;
      end
      if (starve.wait_max[t] > bound)
        tb_error($sformatf("unnamed thread %0d waited %0d counted cycles for a rename slot up to cycle %0d, the bound in force is %0d",
                           t, starve.wait_max[t], starve.wait_end[t], bound));
    end
    if (scenario == "apply_stream")
      $display("MEASURE %s %s stream_applies %0d worst_completion %0d late_reads %0d",
               cfg.test_name, build, stream_applies, stream_worst, stream_late);
    else
      $display("MEASURE %s %s stream_parks %0d worst_park %0d worst_unpark %0d",
               cfg.test_name, build, stream_parks, worst[CH_PARK], worst[CH_UNPARK]);
    $display("MEASURE %s %s stream_changes_met_by_a_wait %0d excused_changes %0d",
             cfg.test_name, build, stream_overlaps, stream_excuses);
    $display("MEASURE %s %s unnamed_rename_wait_max %0d thread %0d bound %0d", cfg.test_name,
             build, wait_worst, wait_thread, bound);
    if (completed < stream_min)
      tb_error($sformatf("%0d stream changes completed, %0d needed", completed, stream_min));
    if (stream_overlaps < stream_met_min)
      tb_error($sformatf("%0d stream changes met an unnamed thread waiting for a slot, %0d needed",
                         stream_overlaps, stream_met_min));
  endfunction

  // ---------------------------------------------------------------------------
  // Flush stops beside backward walks of the other threads
  // ---------------------------------------------------------------------------
  // One thread is parked or taken offline in flush mode, each time in the
  // cycle in which another thread's branch resolves mispredicted and with
  // at least FLUSH_AIM of its own ops issued and not retired. From the
  // second cycle after the flush kill up to the acknowledge, every cycle in
  // which another thread is seen walking counts towards the stop.
  function void run_stop_walks(bit park);
    case (phase)
      0: begin
        if (step_count == 0) begin
          apb.push(1'b1, CTRL_ADDR, 32'h1);
          step_count = 1;
        end
        if (tb_cycle < wait_until) return;
        if (round >= rounds(8)) begin
          finished = 1'b1;
          phase    = 9;
          return;
        end
        target = park_thread;
        if (walks.issued[target].size() < FLUSH_AIM || (walk_meets_min > 0 && !kill_due(target))) begin
          if (tb_cycle - wait_until > 20000) begin
            tb_error($sformatf("no mispredict of another thread to request the stop of thread %0d on, %0d of its ops issued",
                               target, walks.issued[target].size()));
            phase = 1;
          end
          return;
        end
        if (park) request_park(target);
        else request_offline(target);
        stop_aims++;
        flush_at        = -1;
        flush_entries   = 0;
        overlap_cycles  = 0;
        overlap_entries = 0;
        phase           = 1;
      end
      1: begin
        watch_flush();
        if (!(park ? vif.park_ack[target] : vif.offline_ack[target])) return;
        end_change(current);
        stop_walked();
        if (sfm_ctl_stop_pending(target) != 0)
          tb_error($sformatf("thread %0d stopped without its %s", target,
                             park ? "park trap report" : "flush kill"));
        if (park) begin
          expect_read(THREAD_STATE_ADDR, thread_state_word(mode) & ~(32'hf << (4 * target)) |
                      (32'(ST_PARKED) << (4 * target)));
        end else begin
          thread_gone(target);
          check_released(target);
          expect_read(THREAD_STATE_ADDR, thread_state_word(mode) & ~(32'hf << (4 * target)));
        end
        wait_until = pause(300);
        phase      = 2;
      end
      2: begin
        if (vif.in_ready[target])
          tb_error($sformatf("in_ready[%0d] high while %s", target, park ? "parked" : "offline"));
        if (tb_cycle < wait_until) return;
        if (park) begin
          request_unpark(target);
          current = begin_change(CH_UNPARK, NUM_THREADS'(1) << target);
        end else begin
          thread_back(target);
          set_offline(target, 1'b0);
          current = begin_change(CH_ONLINE, NUM_THREADS'(1) << target);
        end
        phase = 3;
      end
      3: begin
        if (park ? vif.park_ack[target] : vif.offline_ack[target]) return;
        end_change(current);
        round++;
        wait_until = pause(500);
        phase      = 0;
      end
      default: ;
    endcase
  endfunction

  // The flush kill is the first kill after which the model holds no stop
  // of the thread
  function void watch_flush();
    if (flush_at < 0) begin
      if (!vif.kill_valid[target] || sfm_ctl_stop_pending(target) != 0) return;
      flush_at      = tb_cycle;
      flush_entries = walks.dropped[target];
      if (flush_entries > flush_entries_max) flush_entries_max = flush_entries;
      return;
    end
    if (tb_cycle < flush_at + 2) return;
    for (int t = 0; t < NUM_THREADS; t++)
      if (t != target && walks.walking(t)) begin
        overlap_cycles++;
        if (walks.walk_entries(t) > overlap_entries) overlap_entries = walks.walk_entries(t);
        break;
      end
  endfunction

  function void stop_walked();
    longint latency = changes[current].finish - changes[current].start;
    longint flush   = (flush_at >= 0) ? tb_cycle - flush_at : -1;
    stops_done++;
    if (flush_at < 0) tb_error($sformatf("thread %0d stopped with no flush kill seen", target));
    if (flush > flush_worst) flush_worst = flush;
    if (overlap_cycles > 0) begin
      stops_met++;
      overlap_total += 64'(overlap_cycles);
      if (overlap_entries > overlap_entries_max) overlap_entries_max = overlap_entries;
      if (latency > stop_worst_met) stop_worst_met = latency;
    end else if (latency > stop_worst_unmet) begin
      stop_worst_unmet = latency;
    end
    $display("[tb] cycle %0d: stop of thread %0d after %0d cycles, flush kill of %0d entries to acknowledge %0d, %0d cycles beside a walk of up to %0d entries",
               tb_cycle, target, latency, flush_entries, flush, overlap_cycles, overlap_entries);
  endfunction

  // ---------------------------------------------------------------------------
  // Hooks
  // ---------------------------------------------------------------------------
  function void step();
    drive();
    if (!enabled) return;
    arm_mode_stops();
    check_ports();
    check_open_changes();
    check_throughput();
    log_accepted();
    track_weight_apply();
    count_walk_kills();
    if (finished && cut_programs && !windows_pending()) cut();
    if (!state.config_done || finished) return;
    // A share test waits until the programs are past their set-up and a
    // whole window of steady traffic lies behind the first request
    if (wait_until == 0) begin
      if (share_check) wait_until = tb_cycle + 3 * share_window;
      else wait_until = tb_cycle + ((scenario == "offline_div" || scenario == "offline_fdiv") ? 20 : 800);
    end

    case (scenario)
      "mode":           run_mode();
      "mode_pool":      run_mode();
      "park":           run_park();
      "offline_drain":  run_offline(0, 1024, -1);
      "offline_flush":  run_offline(1, 1024, -1);
      "offline_bound":  run_offline(0, 8, -1);
      "offline_div":    run_offline(0, 1024, 0);
      "offline_fdiv":   run_offline(0, 1024, 1);
      "fence":          run_fence();
      "apply":          run_apply();
      "irq":            run_irq();
      "control":        run_control();
      "mix":            run_mix(rounds(EDGE_BUILD ? 32 : 16));
      "busy":           run_busy();
      "pool":           run_pool();
      "offline_park":   run_offline_to_park();
      "offline_hold_park": run_offline_hold_park();
      "status":         run_status();
      "stall_park":     run_stall_park();
      "pool_empty":     run_pool_empty();
      "kill_cancel":    run_kill_cancel();
      "apply_stream":   run_apply_stream();
      "park_stream":    run_park_stream();
      "park_walks":     run_stop_walks(1'b1);
      "offline_walks":  run_stop_walks(1'b0);
      default: begin
        tb_error($sformatf("unknown reconfiguration scenario '%s'", scenario));
        finished = 1'b1;
      end
    endcase
    drive();
  endfunction

  // Long steady programs are cut once the scenario is over, so a test ends
  // with the checks of every op that retired up to then
  // The front ends stop, and the programs are cut once every thread has
  // retired its last op, so the event counters read at the end are settled
  function void cut();
    bit quiet = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      state.hold[t]  = 1'b1;
      first_ready[t] = 1'b0;
      if (tb_cycle - state.last_retire[t] < 200) quiet = 1'b0;
    end

    // A steered refill can be held longer than the quiet interval, and its
    // load keeps every younger op of its thread counted
    foreach (units.ops[i]) if (units.ops[i].held) quiet = 1'b0;
    if (quiet)
      for (int t = 0; t < NUM_THREADS; t++) state.running[t] = 1'b0;
  endfunction

  // The programs are cut only after the last window is measured
  function bit windows_pending();
    foreach (changes[i])
      if (changes[i].open || changes[i].window >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function bit done();
    return finished && apb.idle();
  endfunction

  function void report();
    string build = EDGE_BUILD ? "edge" : "main";
    if (!enabled) return;
    for (int k = 0; k < CH_KINDS; k++) begin
      change_e kind = change_e'(k);
      if (counted[k] == 0) continue;
      $display("MEASURE %s %s change_%s_count %0d worst_cycles %0d", cfg.test_name, build,
               kind.name(), counted[k], worst[k]);
      if (share_count[k] > 0) begin
        $display("MEASURE %s %s change_%s_unnamed_share_min %.1f max %.1f windows %0d",
                 cfg.test_name, build, kind.name(), worst_share[k], best_share[k], share_count[k]);
        $display("MEASURE %s %s change_%s_unnamed_thread_share_min %.1f max %.1f window_cycles %0d",
                 cfg.test_name, build, kind.name(), thread_worst[k], thread_best[k], share_window);
      end
      else if (share_check && eligible[k] > 0)
        tb_error($sformatf("no throughput window was measured for the %s changes", kind.name()));
      if (span_count[k] > 0)
        $display("MEASURE %s %s change_%s_unnamed_span_share_pooled %.1f min %.1f max %.1f spans %0d mean_span_cycles %0d",
                 cfg.test_name, build, kind.name(),
                 100.0 * real'(span_during[k]) / real'(span_before[k]), span_worst[k],
                 span_best[k], span_count[k], span_cycles[k] / 64'(span_count[k]));
    end
    for (int t = 0; t < NUM_THREADS; t++)
      if (sfm_ctl_stops(t) > 0 || sfm_ctl_irqs(t) > 0)
        $display("MEASURE %s %s thread%0d_stop_kills %0d interrupts %0d committed_released %0d taken_by_others %0d",
                 cfg.test_name, build, t, sfm_ctl_stops(t), sfm_ctl_irqs(t), sfm_ctl_released(t),
                 sfm_ctl_reused(t));
    if (refused > 0)
      $display("MEASURE %s %s refused_writes %0d", cfg.test_name, build, refused);

    // Occupancy around the mode changes
    if (mode_settles > 0) begin
      $display("MEASURE %s %s mode_occupancy_threads before %0d after %0d back %0d of %0d raises",
               cfg.test_name, build, mode_reads_before, mode_reads_after, mode_reads_back,
               mode_raises);
      if (mode_reads_after == 0) tb_error("no thread was read offline after a mode change");
      if (mode_raises > 0 && mode_reads_back == 0)
        tb_error("no thread that a mode change brought online was read before its first op");
    end
    if (walk_kills_min > 0) begin
      $display("MEASURE %s %s mispredict_kills_of_others_during_stops %0d least_in_one_stop %0d",
               cfg.test_name, build, walk_kills, stop_kills_least);
      $display("MEASURE %s %s mispredict_kills_of_others_during_releases %0d stops_met %0d",
               cfg.test_name, build, release_kills, stops_release_met);
      if (walk_kills < walk_kills_min)
        tb_error($sformatf("%0d mispredict kills of other threads met the stops, %0d needed",
                           walk_kills, walk_kills_min));
      if (release_kills == 0)
        tb_error("no mispredict kill of another thread came during an offline release");
    end
    if (div_requests > 0)
      $display("MEASURE %s %s stops_with_divide_in_flight %0d", cfg.test_name, build,
               div_requests);
    if (scenario == "mix") begin
      string offsets = "";
      for (int d = DELAY_MIN; d <= DELAY_MAX; d++)
        offsets = {offsets, $sformatf(" %0d:%0d/%0d/%0d", d, mix_offset_aims[d], mix_offset_met[d],
                                      units.trap_delays[d])};
      $display("MEASURE %s %s mix_cycles_during_mode_change %0d exact %0d aimed_writes %0d rounds %0d",
               cfg.test_name, build, mix_cycles, mix_exact, mix_aimed, round);
      $display("MEASURE %s %s mix_offsets_aimed_met_seen%s", cfg.test_name, build, offsets);
      if (mix_cycles == 0)
        tb_error("no cycle met a mispredict kill, an exception kill and a mode change");
      if (mix_exact < mix_exact_min)
        tb_error($sformatf("a mode write acted in the cycle of a mispredict kill and an exception kill %0d times, %0d needed",
                           mix_exact, mix_exact_min));
    end
    if (scenario == "apply") begin
      $display("MEASURE %s %s lowered_limit_occupancy_samples %0d", cfg.test_name, build,
               occ_samples);
      if (occ_samples == 0) tb_error("no occupancy sample after the lowered limit");
    end
    if (scenario == "pool")
      $display("MEASURE %s %s active_int_occupancy_max %0d of %0d", cfg.test_name, build,
               occ_max_sum, pool(RES_IREG));
    if (scenario == "pool_empty") begin
      $display("MEASURE %s %s seed %0d donor_int_occupancy %0d free_at_taker_apply %0d taker_int_limits %0d %0d",
               cfg.test_name, build, cfg.seed, pool_donor_occ, pool_free_taken,
               pool_taker_limit[1], pool_taker_limit[2]);
      $display("MEASURE %s %s free_ireg_read_min %0d zero_reads %0d empty_from %0d to %0d",
               cfg.test_name, build, pool_free_min, pool_zero_reads, pool_first_empty,
               pool_last_empty);
      for (int t = 1; t <= 2; t++) begin
        string line = "";
        for (int s = 1; s <= STALL_REASONS; s++) line = {line, $sformatf(" %0d", stall_delta[t][s])};
        $display("MEASURE %s %s thread%0d_stall_cycles_while_empty%s in %0d cycles", cfg.test_name,
                 build, t, line, stall_window[t]);
      end
      if (pool_zero_reads == 0)
        tb_error($sformatf("FREE_IREG never read zero while thread %0d was parked, the lowest read was %0d",
                           POOL_PARKED, pool_free_min));
    end
    if (scenario == "park_walks" || scenario == "offline_walks") begin
      $display("MEASURE %s %s stops %0d beside_walks %0d overlap_cycles %0d walk_entries_max %0d",
               cfg.test_name, build, stops_done, stops_met, overlap_total, overlap_entries_max);
      $display("MEASURE %s %s stop_worst_beside_walks %0d other_stops %0d flush_kill_to_ack_worst %0d flush_entries_max %0d",
               cfg.test_name, build, stop_worst_met, stop_worst_unmet, flush_worst,
               flush_entries_max);
      $display("MEASURE %s %s other_thread_walks %0d of %0d mispredict_kills entries_max %0d mean %.1f span_max %0d mean %.1f",
               cfg.test_name, build, walks.walks, walks.kills, walks.entries_max,
               walks.walks > 0 ? real'(walks.entries_sum) / real'(walks.walks) : 0.0,
               walks.span_max,
               walks.walks > 0 ? real'(walks.span_sum) / real'(walks.walks) : 0.0);
      if (stops_met < walk_meets_min)
        tb_error($sformatf("%0d of %0d flush stops met a backward walk of another thread, %0d needed",
                           stops_met, stops_done, walk_meets_min));
    end
    if (scenario == "kill_cancel")
      $display("MEASURE %s %s stop_to_flush_kill min %0d max %0d aimed_stops %0d",
               cfg.test_name, build, stop_delay[0], stop_delay[1], stop_aims);
    if (scenario == "fence" && ports_fenced == 0) tb_error("no port was fenced");
    if (scenario == "offline_park") begin
      $display("MEASURE %s %s stops_parked_with_registers %0d stops_through_offline %0d thread_state_samples %0d",
               cfg.test_name, build, stops_parked, stops_offline, state_samples);
      $display("MEASURE %s %s park_reports %0d offline_flushes_parked %0d", cfg.test_name, build,
               stops_reported, stops_unreported_parked);
      if (finished && stops_unreported_parked == 0)
        tb_error("no offline_req fall landed in an offline flush, so no thread parked from one");
    end
    if (scenario == "offline_hold_park") begin
      $display("MEASURE %s %s thread_state_samples_on_return %0d thread_req_samples %0d",
               cfg.test_name, build, state_samples, req_samples);
      if (state_samples == 0) tb_error("THREAD_STATE was never read while a thread returned");
    end
    if (scenario == "status") begin
      $display("MEASURE %s %s fence_state_reads %0d open_port_busy_reads %0d", cfg.test_name,
               build, status_reads, busy_seen);
      if (busy_seen == 0) tb_error("no FENCE_STATE read showed the busy flag of an open port");
    end
    if (scenario == "apply_stream" || scenario == "park_stream") report_stream(build);
    if (!finished) tb_error($sformatf("reconfiguration scenario '%s' did not finish", scenario));
  endfunction

endclass
