// =============================================================================
// sf_tb_starve.svh : worst wait of a ready thread for a rename slot
// =============================================================================

// Rename slots are not visible at the ports, so a wait is read from the
// input lanes. A thread counts as ready and waiting in a cycle when it is
// active and not held, its front end offers ops, in_ready is low (so its
// staging buffer holds more than a rename group), it had no kill in the last
// cycles, no serializing op of it is in flight, and its ops in flight beyond
// that staging are fewer than its smallest limit. The last three rules keep
// out stalls on the thread's own recovery, serialization and limits, which
// the starvation bound does not cover. A mispredict resolved without a
// checkpoint starts a backward walk of up to 32 entries, which shares the
// walker and the release ports with other threads, so the recovery rule
// then holds for longer. The wait ends in the first
// cycle in which in_ready is high again.
//
// A thread with 32 ops taken past its oldest unresolved branch that may
// hold no checkpoint waits on its own branch cap, which the bound does not
// cover either. A branch is taken to hold none until a packet of it shows
// a checkpoint, so the rule leaves out more cycles than the cap holds.
//
// Where the test holds back load-store grants, a cycle counts only when
// every slot the load-store queue had free was granted in the last
// CREDIT_LAG cycles, because an empty credit pool is not a wait that the
// bound covers.
class sf_tb_starve;

  localparam int RECOVERY_CYCLES = 16;
  localparam int WALK_CYCLES     = 64;
  localparam int CREDIT_LAG      = 8;
  localparam int BRANCH_CAP      = 32;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_frontend   front_end;
  sf_tb_lsq        lsq;
  int              limit_min [NUM_THREADS];
  int              wait_now  [NUM_THREADS];
  int              wait_max  [NUM_THREADS];
  longint          last_kill [NUM_THREADS];
  longint          walk_until [NUM_THREADS];
  longint          wait_end  [NUM_THREADS];

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_frontend front_end, sf_tb_lsq lsq);
    this.vif       = vif;
    this.cfg       = cfg;
    this.front_end = front_end;
    this.lsq       = lsq;
    foreach (limit_min[t]) limit_min[t] = 0;
  endfunction

  function void reset();
    foreach (wait_now[t]) begin
      wait_now[t]  = 0;
      wait_max[t]  = 0;
      last_kill[t] = -RECOVERY_CYCLES;
      walk_until[t] = -1;
      wait_end[t]  = -1;
    end
  endfunction

  function void step();
    for (int p = 0; p < NUM_PORTS; p++)
      if (vif.is_valid[p] && vif.is_pkt[p].cls == OC_BRANCH && int'(vif.is_pkt[p].tid) < NUM_THREADS)
        sfm_branch_ckpt(int'(vif.is_pkt[p].tid), int'(vif.is_pkt[p].seq),
                        int'(vif.is_pkt[p].ckpt_valid));

    for (int b = 0; b < NUM_BR_PORTS; b++)
      if (vif.br_valid[b] && vif.br_mispredict[b] && !vif.br_ckpt_valid[b])
        walk_until[vif.br_tid[b]] = tb_cycle + WALK_CYCLES;

    for (int t = 0; t < NUM_THREADS; t++) begin
      bit waiting;

      if (vif.kill_valid[t]) last_kill[t] = tb_cycle;
      waiting = cfg.state.config_done && cfg.state.may_accept[t] && !cfg.state.hold[t] &&
                front_end.offered[t] > 0 && !vif.in_ready[t] &&
                tb_cycle - last_kill[t] > RECOVERY_CYCLES && tb_cycle > walk_until[t] &&
                sfm_in_flight(t) - (WIDTH + 1) < limit_min[t] && !sfm_serial_in_flight(t) &&
                (cfg.grant_hold == 0 || tb_cycle - lsq.short_at > CREDIT_LAG) &&
                sfm_cap_depth(t) < BRANCH_CAP;
      if (waiting) begin
        wait_now[t]++;
        if (wait_now[t] > wait_max[t]) begin
          wait_max[t] = wait_now[t];
          wait_end[t] = tb_cycle;
        end
      end else begin
        wait_now[t] = 0;
      end
    end
  endfunction

  // A grant cut starves every thread of credits, which the bound does not
  // cover, so no wait counts until the pool has refilled
  function void hold_off(longint end_cycle);
    foreach (walk_until[t]) if (walk_until[t] < end_cycle) walk_until[t] = end_cycle;
  endfunction

  function int worst();
    int value = 0;
    foreach (wait_max[t]) if (wait_max[t] > value) value = wait_max[t];
    return value;
  endfunction

endclass
