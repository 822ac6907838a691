// =============================================================================
// sf_tb_pkg.sv : testbench classes and reference model imports
// =============================================================================

package sf_tb_pkg;

  import sf_build_pkg::*;
  import sf_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function int  sfm_init(int threads, int width, int seq_w, int int_pregs,
                                        int fp_pregs, int move_elim, int edge_build, int seed);
  import "DPI-C" function void sfm_set_knobs(int mispredict_rate, int exception_rate,
                                             int refetch_rate);
  import "DPI-C" function void sfm_set_thread_exc(int tid, int exception_rate);
  import "DPI-C" function void sfm_set_oracle(int oracle);
  import "DPI-C" function void sfm_set_oracle_thread(int tid, int oracle);
  import "DPI-C" function void sfm_set_wrong_path(int shortest, int longest);
  import "DPI-C" function void sfm_set_port_classes(int port, int classes);
  import "DPI-C" function int  sfm_load_trace(int tid, string path);
  import "DPI-C" function void sfm_reset();
  import "DPI-C" function void sfm_restart_thread(int tid);
  import "DPI-C" function void sfm_set_cycle(longint cycle);
  import "DPI-C" function int  sfm_fe_avail(int tid);
  import "DPI-C" function void sfm_fe_uop(int tid, int lane, output int cls, output int func,
                                          output int src1, output int src2, output int src3,
                                          output int dst, output int use_imm, output int imm,
                                          output int br_tag);
  import "DPI-C" function void sfm_fe_accept(int tid, int count);
  import "DPI-C" function int  sfm_fe_remaining(int tid);
  import "DPI-C" function int  sfm_in_flight(int tid);
  import "DPI-C" function int  sfm_serial_in_flight(int tid);
  import "DPI-C" function void sfm_kill(int tid, int kseq, int trap);
  import "DPI-C" function void sfm_trap(int tid, int kind, int cause, int tseq, int brtag,
                                        int kill_same_cycle, int kseq);
  import "DPI-C" function void sfm_end_cycle();
  import "DPI-C" function int  sfm_issue(int port, int tid, int seq, int cls, int func,
                                         int s1v, int s1fp, int s1p, int s2v, int s2fp, int s2p,
                                         int s3v, int s3fp, int s3p, int dv, int dfp, int dp);
  import "DPI-C" function int  sfm_rec_latency(int id);
  import "DPI-C" function int  sfm_rec_mispredict(int id);
  import "DPI-C" function int  sfm_force_mispredict(int id);
  import "DPI-C" function int  sfm_is_oldest(int tid, int seq);
  import "DPI-C" function int  sfm_op_uop(int tid, int seq, output int cls, output int dst);
  import "DPI-C" function void sfm_branch_ckpt(int tid, int seq, int ckpt_valid);
  import "DPI-C" function int  sfm_fallbacks(int tid);
  import "DPI-C" function int  sfm_killed_issued(int tid);
  import "DPI-C" function int  sfm_killed_branches(int tid);
  import "DPI-C" function void sfm_set_wait_limit(int tid, int res, int value);
  import "DPI-C" function void sfm_set_wait_reserve(int tid, int res, int value);
  import "DPI-C" function int  sfm_wait_scan(int tid, int active, int first_back,
                                             int last_back, int queue_lag);
  import "DPI-C" function int  sfm_rec_exc(int id);
  import "DPI-C" function int  sfm_rec_fflags(int id);
  import "DPI-C" function int  sfm_rec_replay(int id);
  import "DPI-C" function int  sfm_branch_resolve(int id);
  import "DPI-C" function void sfm_write(int id);
  import "DPI-C" function void sfm_cancel(int id);
  import "DPI-C" function void sfm_complete(int id, int exc);
  import "DPI-C" function void sfm_resolved_mispredict(int id, int on_checkpoint);
  import "DPI-C" function void sfm_credit_grant(int kind, int count);
  import "DPI-C" function void sfm_credit_fill(int kind, int tid, int seq);
  import "DPI-C" function void sfm_credit_free(int kind);
  import "DPI-C" function int  sfm_retire(int tid, int seq, int br_tag, int dst, int pdst,
                                          int store, int load, int fflags);
  import "DPI-C" function int  sfm_done(int tid);
  import "DPI-C" function int  sfm_retired(int tid);
  import "DPI-C" function int  sfm_errors();
  import "DPI-C" function int  sfm_moves_across_mispredict(int tid);
  import "DPI-C" function void sfm_report();
  import "DPI-C" function void sfm_describe_oldest(int tid);
  import "DPI-C" function int  sfm_committed_regs(int tid, int fp);
  import "DPI-C" function int  sfm_committed_preg(int tid, int areg);
  import "DPI-C" function longint sfm_committed_value(int tid, int areg);

  // ---------------------------------------------------------------------------
  // Register map from the register header
  // ---------------------------------------------------------------------------
  import "DPI-C" function int    sfr_select(int edge_build);
  import "DPI-C" function int    sfr_const(string name);
  import "DPI-C" function int    sfr_addr(string name, int thread, int index);
  import "DPI-C" function int    sfr_thread_addr(string block, int thread, int index);
  import "DPI-C" function int    sfr_misses_count();
  import "DPI-C" function int    sfr_mapped(int addr);
  import "DPI-C" function int    sfr_access(int addr);
  import "DPI-C" function int    sfr_bits(int addr);
  import "DPI-C" function int    sfr_w1c(int addr);
  import "DPI-C" function int    sfr_reset(int addr);
  import "DPI-C" function int    sfr_dynamic(int addr);
  import "DPI-C" function int    sfr_thread(int addr);
  import "DPI-C" function int    sfr_index(int addr);
  import "DPI-C" function string sfr_name(int addr);
  import "DPI-C" function int    sfr_pool(int res);
  import "DPI-C" function int    sfr_floor(int res);
  import "DPI-C" function int    sfr_thread_state_shift(int thread);
  import "DPI-C" function int    sfr_weight_shift(int thread);

  // Thread control
  import "DPI-C" function void    sfm_ctl_reset();
  import "DPI-C" function void    sfm_ctl_stop(int tid, int report);
  import "DPI-C" function void    sfm_ctl_stop_cancel(int tid);
  import "DPI-C" function int     sfm_ctl_stop_pending(int tid);
  import "DPI-C" function longint sfm_ctl_stops(int tid);
  import "DPI-C" function void    sfm_ctl_irq(int tid, int level);
  import "DPI-C" function int     sfm_ctl_irq_taken(int tid);
  import "DPI-C" function longint sfm_ctl_irqs(int tid);
  import "DPI-C" function void    sfm_ctl_online(int tid);
  import "DPI-C" function void    sfm_ctl_settle(int tid, int offline);
  import "DPI-C" function longint sfm_ctl_released(int tid);
  import "DPI-C" function longint sfm_ctl_reused(int tid);

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  int     tb_errors = 0;
  longint tb_cycle  = 0;

  function automatic void tb_error(string msg);
    tb_errors++;
    $display("ERROR [tb] cycle %0d: %s", tb_cycle, msg);
  endfunction

  function automatic bit chance(int permille);
    return $urandom_range(999, 0) < permille;
  endfunction

  `include "sf_tb_state.svh"
  `include "sf_tb_cfg.svh"
  `include "sf_tb_frontend.svh"
  `include "sf_tb_lsq.svh"
  `include "sf_tb_apb.svh"
  `include "sf_tb_exec.svh"
  `include "sf_tb_retire.svh"
  `include "sf_tb_retire_walk.svh"
  `include "sf_tb_walks.svh"
  `include "sf_tb_bound_regs.svh"
  `include "sf_tb_starve.svh"
  `include "sf_tb_walk_long.svh"
  `include "sf_tb_replay_mon.svh"
  `include "sf_tb_retire_mispredict.svh"
  `include "sf_tb_replay_count.svh"
  `include "sf_tb_stall.svh"
  `include "sf_tb_reconfig.svh"
  `include "sf_tb_kill_cancel.svh"
  `include "sf_tb_regs.svh"
  `include "sf_tb_acct.svh"
  `include "sf_tb_rob_limit.svh"
  `include "sf_tb_zero_refill.svh"
  `include "sf_tb_long_refill.svh"
  `include "sf_tb_rob_kill.svh"
  `include "sf_tb_env.svh"

endpackage
