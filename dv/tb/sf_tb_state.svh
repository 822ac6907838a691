// =============================================================================
// sf_tb_state.svh : per-thread traffic state shared by testbench classes
// =============================================================================

// Counts run from the last reset of the engine and are never cleared by a
// thread restart, so a class can take differences over any window.
//
//   accepted     ops the engine took from the thread's input lanes
//   retired      ops of the thread on the retire report
//   kills        kill bus pulses of the thread
//   last_retire  cycle of the thread's latest retire
//   hold         the front end offers nothing for the thread while set
//   running      the thread has a program that the verdict waits for
//   may_accept   in_ready of the thread may be high; a class that changes
//                thread states keeps this up to date
//   config_done  the mode and partition set-up after reset has completed
//   mode         SMT mode written by the set-up
//   steer_kill_at  cycle of the next kills that the kill steering aims
//   mispredict_due cycle of the thread's next mispredict kill, announced by
//                its branch resolution two cycles ahead
//   mix_at       last cycle with a mispredict kill and an exception kill
//                of another thread
//   stop_at      cycle in which a park request of the thread went out, -1
//                for none
//   stop_kill_at cycle of the first kill of the thread after it
//   stop_staged  staging held ops in the thread's last ACTIVE cycle
//   stop_report  that kill came with the park trap report
//   refill_hold  refills of the thread's load misses are held back
//
// restart() starts a thread's program again from its first op with every
// register zero, as the engine does when the thread comes online. Call it
// while the thread is offline, before its in_ready can rise again.
class sf_tb_state;

  longint accepted    [NUM_THREADS];
  longint retired     [NUM_THREADS];
  longint kills       [NUM_THREADS];
  longint last_retire [NUM_THREADS];
  bit     hold        [NUM_THREADS];
  bit     running     [NUM_THREADS];
  bit     may_accept  [NUM_THREADS];
  bit     config_done;
  int     mode;
  int     restarts    [NUM_THREADS];
  longint steer_kill_at;
  longint mix_at;
  longint mispredict_due [NUM_THREADS];
  longint stop_at        [NUM_THREADS];
  longint stop_kill_at   [NUM_THREADS];
  bit     stop_staged    [NUM_THREADS];
  bit     stop_report    [NUM_THREADS];
  bit     refill_hold    [NUM_THREADS];

  function void reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      accepted[t]    = 0;
      retired[t]     = 0;
      kills[t]       = 0;
      last_retire[t] = tb_cycle;
      hold[t]        = 1'b0;
      may_accept[t]  = (t == 0);
      mispredict_due[t] = -1;
      stop_at[t]        = -1;
      stop_kill_at[t]   = -1;
      stop_staged[t]    = 1'b0;
      stop_report[t]    = 1'b0;
      refill_hold[t]    = 1'b0;
    end
    config_done   = 1'b0;
    steer_kill_at = -1;
    mix_at        = -1;
  endfunction

  function void restart(int tid);
    sfm_restart_thread(tid);
    restarts[tid]++;
    last_retire[tid] = tb_cycle;
  endfunction

  function longint total_accepted();
    longint sum = 0;
    foreach (accepted[t]) sum += accepted[t];
    return sum;
  endfunction

  function longint total_kills();
    longint sum = 0;
    foreach (kills[t]) sum += kills[t];
    return sum;
  endfunction

  function longint total_retired();
    longint sum = 0;
    foreach (retired[t]) sum += retired[t];
    return sum;
  endfunction

endclass
