// =============================================================================
// sf_tb_cfg.svh : test knobs read from plusargs
// =============================================================================

class sf_tb_cfg;

  string  test_name      = "top";
  string  program_path   = "";
  int     seed           = 1;
  int     lane_hold      = 0;               // permille of cycles with fewer lanes offered
  int     grant_hold     = 0;               // permille of grant bits held back
  int     miss_rate      = 0;               // permille of load responses
  int     bank_rate      = 0;
  int     refill_min     = 6;
  int     refill_max     = 30;
  int     mispredict     = 0;               // extra mispredicts planted, permille of branches
  int     exceptions     = 0;               // permille of committed-path ops
  int     refetches      = 0;
  int     reset_at       = 0;               // cycle of a reset in mid-traffic, 0 for none
  int     reset_length   = 4;
  int     watchdog       = 3000;
  int     max_cycles     = 400000;
  int     max_errors     = 1;               // errors before the test stops
  int     replay_max     = -1;              // permille of issues, -1 for no check
  bit     oracle         = 1'b0;            // front end never mispredicts
  bit     no_checkpoints = 1'b0;
  bit     verbose        = 1'b0;

  function new();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("prog=%s", program_path));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("lane_hold=%d", lane_hold));
    void'($value$plusargs("grant_hold=%d", grant_hold));
    void'($value$plusargs("miss=%d", miss_rate));
    void'($value$plusargs("bank=%d", bank_rate));
    void'($value$plusargs("refill_min=%d", refill_min));
    void'($value$plusargs("refill_max=%d", refill_max));
    void'($value$plusargs("mispredict=%d", mispredict));
    void'($value$plusargs("exc=%d", exceptions));
    void'($value$plusargs("refetch=%d", refetches));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_length=%d", reset_length));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("replay_max=%d", replay_max));
    oracle         = $test$plusargs("oracle");
    no_checkpoints = $test$plusargs("no_ckpt");
    verbose        = $test$plusargs("verbose");
  endfunction

endclass
