// =============================================================================
// sf_tb_cfg.svh : test knobs read from plusargs
// =============================================================================

class sf_tb_cfg;

  string  test_name      = "top";
  string  program_path   = "";
  string  programs [NUM_THREADS];           // commit trace per thread
  int     mode           = 1;               // SMT mode set before traffic
  string  limits   [int];                   // resource index to a list of shadow limits
  string  reserves [int];                   // resource index to a list of shadow reserves
  string  weights        = "";              // list of thread weights
  int     starve_bound   = 0;               // 0 keeps the reset value
  bit     bound_check    = 1'b0;            // waits judged against the bound in force
  int     trickle        = -1;              // thread offered few ops at a time, -1 for none
  int     trickle_rate   = 0;               // permille of cycles it offers its ops
  int     trickle_ops    = 1;               // most ops it offers in one cycle
  bit     keep_limits    = 1'b0;            // raise the mode with the reset partition in force
  int     watch_res      = -1;              // resource whose occupancy is sampled, -1 for none
  int     expect_full    = -1;              // thread that must reach its limit of watch_res
  int     seed           = 1;
  int     lane_hold      = 0;               // permille of cycles with fewer lanes offered
  int     grant_hold     = 0;               // permille of grant bits held back
  int     miss_rate      = 0;               // permille of load responses
  int     bank_rate      = 0;
  int     refill_min     = 6;
  int     refill_max     = 30;
  int     mispredict     = 0;               // extra mispredicts planted, permille of branches
  int     wrong_min      = 1;               // ops fed down each wrong path
  int     wrong_max      = 16;
  int     exceptions     = 0;               // permille of committed-path ops
  string  thread_exc     = "";              // list of per-thread permilles in place of exc
  int     refetches      = 0;
  int     reset_at       = 0;               // cycle of a reset in mid-traffic, 0 for none
  int     reset_length   = 4;
  int     watchdog       = 3000;
  int     max_cycles     = 400000;
  int     max_errors     = 1;               // errors before the test stops
  int     replay_max     = -1;              // permille of issues, -1 for no check
  int     rate_min       = -1;              // renamed ops per thousand cycles, -1 for no check
  int     window_min     = 0;               // shortest rate window in cycles
  bit     read_stalls    = 1'b0;            // read the stall-reason counters at the window end
  bit     window_stop    = 1'b0;            // end the test once the window is window_min long
  string  stall_expect   = "";              // per thread: 0 no check, 1 idle, 2-7 held reason
  int     stall_span     = 4000;            // cycles between the two stall-counter reads
  int     grant_cut_start  = 0;             // cycles after the set-up until grants stop
  int     grant_cut_length = 0;             // cycles without grants, 0 for none
  bit     oracle         = 1'b0;            // front end never mispredicts
  int     predicted_thread = -1;            // one thread that never mispredicts, -1 for none
  bit     no_checkpoints = 1'b0;
  bit     verbose        = 1'b0;
  bit     steer          = 1'b0;            // time exception kills against mispredict kills
  int     steer_max      = 400;             // longest hold of a steered refill
  bit     steer_all      = 1'b0;            // after the first mix, aim kills at every thread only
  int     expect_mix     = 0;               // coincident kills the test must see
  int     expect_all     = 0;
  bit     steer_miss     = 1'b0;            // loads flushed in the next cycle miss
  int     expect_miss_flush = 0;
  int     expect_move_ckpt  = 0;
  bit     resp_in_kill   = 1'b0;            // a load killed in its response cycle is still answered
  int     expect_resp_in_kill = 0;
  int     div_reject     = 0;               // permille of divider reports rejected by an idle divider
  int     expect_div_rejects  = 0;          // rejects each divider must give
  int     aim_exc        = -1;              // thread whose exception kills meet load cancels
  int     expect_exc_meets     = 0;         // kills that met a load cancel of their thread
  int     expect_park_meets    = 0;
  int     expect_offline_meets = 0;
  bit     retire_walk    = 1'b0;            // threads 0 and 1 hold loads for retire walk rounds
  int     expect_rounds  = 0;
  bit     walk_long      = 1'b0;            // one thread holds its loads for deep walk rounds
  int     walk_tid       = 0;
  int     wait_trace     = -1;              // thread whose rename wait cycles are printed
  sf_tb_state state;

  function new();
    string text;

    state = new();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("prog=%s", program_path));
    programs[0] = program_path;
    for (int t = 0; t < 4; t++)
      if ($value$plusargs($sformatf("prog%0d=%%s", t), text)) begin
        if (t < NUM_THREADS) programs[t] = text;
        else $display("[tb] build has %0d threads, +prog%0d ignored", NUM_THREADS, t);
      end
    void'($value$plusargs("mode=%d", mode));
    if (mode > NUM_THREADS) begin
      $display("[tb] build has %0d threads, mode %0d lowered to it", NUM_THREADS, mode);
      mode = NUM_THREADS;
    end
    for (int r = 0; r < NUM_RES; r++) begin
      if ($value$plusargs($sformatf("limit%0d=%%s", r), text)) limits[r] = text;
      if ($value$plusargs($sformatf("reserve%0d=%%s", r), text)) reserves[r] = text;
    end
    void'($value$plusargs("weights=%s", weights));
    void'($value$plusargs("starve_bound=%d", starve_bound));
    bound_check    = $test$plusargs("bound_check");
    if ($value$plusargs("trickle=%s", text))
      if ($sscanf(text, "%d,%d,%d", trickle, trickle_rate, trickle_ops) != 3) begin
        trickle_ops = 1;
        if ($sscanf(text, "%d,%d", trickle, trickle_rate) != 2)
          $fatal(1, "+trickle takes a thread, a permille and an optional op count");
      end
    if (trickle_ops < 1) $fatal(1, "+trickle needs at least one op at a time");
    keep_limits    = $test$plusargs("keep_limits");
    void'($value$plusargs("watch_res=%d", watch_res));
    void'($value$plusargs("expect_full=%d", expect_full));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("lane_hold=%d", lane_hold));
    void'($value$plusargs("grant_hold=%d", grant_hold));
    void'($value$plusargs("miss=%d", miss_rate));
    void'($value$plusargs("bank=%d", bank_rate));
    void'($value$plusargs("refill_min=%d", refill_min));
    void'($value$plusargs("refill_max=%d", refill_max));
    void'($value$plusargs("mispredict=%d", mispredict));
    if ($value$plusargs("wrong_path=%s", text))
      if ($sscanf(text, "%d,%d", wrong_min, wrong_max) != 2 || wrong_min < 1 ||
          wrong_max < wrong_min)
        $fatal(1, "+wrong_path takes a shortest and a longest length, at least 1");
    void'($value$plusargs("exc=%d", exceptions));
    void'($value$plusargs("thread_exc=%s", thread_exc));
    void'($value$plusargs("refetch=%d", refetches));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_length=%d", reset_length));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("replay_max=%d", replay_max));
    void'($value$plusargs("rate_min=%d", rate_min));
    void'($value$plusargs("window_min=%d", window_min));
    read_stalls    = $test$plusargs("read_stalls");
    window_stop    = $test$plusargs("window_stop");
    void'($value$plusargs("stall_expect=%s", stall_expect));
    void'($value$plusargs("stall_span=%d", stall_span));
    if ($value$plusargs("grant_cut=%s", text))
      if ($sscanf(text, "%d,%d", grant_cut_start, grant_cut_length) != 2)
        $fatal(1, "+grant_cut takes a start and a length");
    oracle         = $test$plusargs("oracle");
    void'($value$plusargs("predicted_thread=%d", predicted_thread));
    no_checkpoints = $test$plusargs("no_ckpt");
    verbose        = $test$plusargs("verbose");
    steer          = $test$plusargs("steer");
    void'($value$plusargs("steer_max=%d", steer_max));
    steer_all      = $test$plusargs("steer_all");
    void'($value$plusargs("expect_mix=%d", expect_mix));
    void'($value$plusargs("expect_all=%d", expect_all));
    steer_miss     = $test$plusargs("steer_miss");
    void'($value$plusargs("expect_miss_flush=%d", expect_miss_flush));
    void'($value$plusargs("expect_move_ckpt=%d", expect_move_ckpt));
    resp_in_kill   = $test$plusargs("resp_in_kill");
    void'($value$plusargs("expect_resp_in_kill=%d", expect_resp_in_kill));
    void'($value$plusargs("div_reject=%d", div_reject));
    void'($value$plusargs("expect_div_rejects=%d", expect_div_rejects));
    void'($value$plusargs("aim_exc=%d", aim_exc));
    void'($value$plusargs("expect_exc_meets=%d", expect_exc_meets));
    void'($value$plusargs("expect_park_meets=%d", expect_park_meets));
    void'($value$plusargs("expect_offline_meets=%d", expect_offline_meets));
    retire_walk    = $test$plusargs("retire_walk");
    void'($value$plusargs("expect_rounds=%d", expect_rounds));
    walk_long      = $test$plusargs("walk_long");
    void'($value$plusargs("walk_tid=%d", walk_tid));
    void'($value$plusargs("wait_trace=%d", wait_trace));
  endfunction

endclass

// Comma-separated list of per-thread values; a short list repeats its last
function automatic void sf_tb_parse_list(string text, output int values [NUM_THREADS]);
  int count = 0;
  int start = 0;

  for (int i = 0; i <= text.len(); i++)
    if (i == text.len() || text[i] == ",") begin
      if (count < NUM_THREADS) values[count++] = text.substr(start, i - 1).atoi();
      start = i + 1;
    end
  for (int t = count; t < NUM_THREADS; t++)
    values[t] = (count > 0) ? values[count-1] : 0;
endfunction
