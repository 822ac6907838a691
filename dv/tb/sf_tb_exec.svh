// =============================================================================
// sf_tb_exec.svh : execution units, dividers and load pipelines
// =============================================================================

class sf_tb_op;

  int        id;
  int        port;
  int        tid;
  seq_t      seq;
  rob_id_t   rob;
  op_class_e cls;
  shadow_t   shadow;
  logic      ckpt_valid;
  ckpt_id_t  ckpt;
  ptag_t     dst;
  longint    issued;
  longint    write_at;
  longint    done_at;
  longint    refill_at;
  int        exc;
  bit        missed;
  bit        div_wait;
  bit        held;
  bit        pair_wait;
  longint    miss_cycle;
  int        force_kind;

endclass

typedef struct {
  int     tid;
  seq_t   seq;
  longint at;
} released_t;

class sf_tb_exec;

  localparam int TRAP_DELAY_MIN = 1;
  localparam int TRAP_DELAY_MAX = 7;
  localparam int RELEASE_FOLLOW = 256;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_lsq        lsq;
  bit              zero_pair;

  sf_tb_op         ops [$];
  sf_tb_op         div_busy;
  sf_tb_op         fdiv_busy;
  longint          div_free_at;
  longint          fdiv_free_at;

  longint          issues;
  longint          replays;
  longint          replays_of [NUM_THREADS];
  longint          drops_shadow;
  longint          drops_kill;
  longint          stale_shadow;
  longint          hits;
  longint          misses;
  longint          bank_conflicts;
  longint          div_accepts;
  longint          div_rejects;
  longint          rejects_of [2];
  longint          div_reissues;
  longint          div_reissues_of [NUM_THREADS];
  longint          div_taken_until [2];
  bit              div_forced [2];
  longint          div_owed [int];
  longint          kill_responses;
  longint          excs_planted;

  // Kill steering
  sf_tb_op         new_branches [$];
  sf_tb_op         new_loads [$];
  longint          mispredict_kill_at [NUM_THREADS];
  seq_t            mispredict_kill_seq [NUM_THREADS];
  bit              mispredict_kill_ckpt [NUM_THREADS];
  longint          miss_flush_cycles;
  longint          held_pair_cycles;
  longint          steered_holds;
  longint          steered_releases;
  longint          forced_mispredicts;
  longint          mix_cycles;
  longint          all_kill_cycles;
  longint          all_kill_aims;

  // Refill-to-trap offsets, swept over the aims and seen on every release
  released_t       releases [$];
  longint          trap_delays [TRAP_DELAY_MAX+1];
  longint          offset_aims [TRAP_DELAY_MAX+1];
  longint          offset_hits [TRAP_DELAY_MAX+1];
  int              sweep_next;
  longint          aim_count;
  int              aim_offset;
  longint          aim_kill_at;
  longint          pick_at;
  bit              pick_all;
  bit              aim_released [NUM_THREADS];
  int              aim_mispredicts;
  int              requested_offset;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_lsq lsq);
    this.vif = vif;
    this.cfg = cfg;
    this.lsq = lsq;
  endfunction

  // Counts restart with the engine
  function void reset();
    ops.delete();
    div_busy       = null;
    fdiv_busy      = null;
    issues         = 0;
    replays        = 0;
    foreach (replays_of[t]) replays_of[t] = 0;
    drops_shadow   = 0;
    drops_kill     = 0;
    stale_shadow   = 0;
    hits           = 0;
    misses         = 0;
    bank_conflicts = 0;
    div_accepts    = 0;
    div_rejects    = 0;
    rejects_of     = '{0, 0};
    div_reissues   = 0;
    foreach (div_reissues_of[t]) div_reissues_of[t] = 0;
    div_taken_until = '{-1, -1};
    div_forced      = '{1'b0, 1'b0};
    div_owed.delete();
    kill_responses = 0;
    excs_planted   = 0;
    releases.delete();
    trap_delays        = '{default: 0};
    offset_aims        = '{default: 0};
    offset_hits        = '{default: 0};
    sweep_next         = TRAP_DELAY_MIN;
    aim_count          = 0;
    aim_offset         = -1;
    aim_kill_at        = -1;
    pick_at            = -1;
    pick_all           = 1'b0;
    aim_mispredicts    = 0;
    requested_offset   = -1;
    steered_holds      = 0;
    steered_releases   = 0;
    forced_mispredicts = 0;
    mix_cycles         = 0;
    all_kill_cycles    = 0;
    all_kill_aims      = 0;
    miss_flush_cycles  = 0;
    held_pair_cycles   = 0;
    foreach (mispredict_kill_at[t]) mispredict_kill_at[t] = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Port tables
  // ---------------------------------------------------------------------------
  static function int ld_lane(int port);
    for (int i = 0; i < NUM_LD_PORTS; i++)
      if (LD_PORT[i] == port) return i;
    return -1;
  endfunction

  static function int br_lane(int port);
    for (int i = 0; i < NUM_BR_PORTS; i++)
      if (BR_PORT[i] == port) return i;
    return -1;
  endfunction

  static function int fixed_latency(op_class_e cls);
    case (cls)
      OC_MUL:  return LAT_MUL;
      OC_FPU:  return LAT_FMA;
      default: return LAT_ALU;
    endcase
  endfunction

  function bit killed(sf_tb_op op);
    return vif.kill_valid[op.tid] && seq_at_or_after(op.seq, vif.kill_seq[op.tid]);
  endfunction

  // Applies in the cycle a packet is on its port only. The engine reuses
  // shadow bits while older packets in flight still carry stale copies.
  function bit shadow_killed(sf_tb_op op);
    return (op.shadow & vif.skill_mask) != '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Idle inputs
  // ---------------------------------------------------------------------------
  function void clear_inputs();
    vif.wb_valid      = '0;
    vif.wb_tid        = '0;
    vif.wb_rob        = '0;
    vif.wb_exc        = '0;
    vif.wb_cause      = '0;
    vif.wb_fflags     = '0;
    vif.ld_resp_valid = '0;
    vif.ld_resp_kind  = '{default: LR_HIT};
    vif.ld_resp_tid   = '0;
    vif.ld_resp_rob   = '0;
    vif.ld_resp_exc   = '0;
    vif.ld_resp_cause = '0;
    vif.refill_valid  = '0;
    vif.refill_tid    = '0;
    vif.refill_rob    = '0;
    vif.refill_tag    = '0;
    vif.refill_exc    = '0;
    vif.refill_cause  = '0;
    vif.div_acc       = 1'b0;
    vif.div_acc_lat   = '0;
    vif.div_rej       = 1'b0;
    vif.fdiv_acc      = 1'b0;
    vif.fdiv_acc_lat  = '0;
    vif.fdiv_rej      = 1'b0;
    vif.br_valid      = '0;
    vif.br_tid        = '0;
    vif.br_seq        = '0;
    vif.br_rob        = '0;
    vif.br_ckpt_valid = '0;
    vif.br_ckpt       = '0;
    vif.br_mispredict = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  function void step();
    sf_tb_op keep [$];
    int      refills;

    clear_inputs();
    if (cfg.verbose && vif.skill_mask != '0)
      $display("[tb] cycle %0d: skill_mask %b", tb_cycle, vif.skill_mask);

    // Drops in flight, by the kill bus only
    foreach (ops[i]) begin
      sf_tb_op op = ops[i];
      if (killed(op)) begin
        drops_kill++;
        free_divider(op);

        // The load's shadow kill and its own kill meet in this cycle
        if (op.missed && op.miss_cycle == tb_cycle - 1) miss_flush_cycles++;

        if (cfg.resp_in_kill && op.cls inside {OC_LOAD, OC_AMO} && !op.missed &&
            tb_cycle == op.issued + 3)
          respond_in_kill(op);
      end else begin
        if (shadow_killed(op)) stale_shadow++;
        keep.push_back(op);
      end
    end
    ops = keep;

    count_kills();
    follow_rejects();

    // New packets
    new_branches.delete();
    new_loads.delete();
    for (int p = 0; p < NUM_PORTS; p++)
      if (vif.is_valid[p]) accept_packet(p);
    if (cfg.steer) steer();

    // Steered refills go first, so that no other refill takes their lane
    keep.delete();
    refills = 0;
    foreach (ops[i]) begin
      sf_tb_op op = ops[i];
      if (op.held && op.refill_at <= tb_cycle && refills < NUM_LD_PORTS) begin
        refill(op, refills);
        refills++;
      end else begin
        keep.push_back(op);
      end
    end
    ops = keep;

    // Due events in issue order
    keep.delete();
    foreach (ops[i]) begin
      sf_tb_op op = ops[i];
      bit      done = 1'b0;

      if (op.div_wait && tb_cycle == op.issued + 1) divider_report(op, done);
      if (!done && op.cls inside {OC_LOAD, OC_AMO} && !op.missed && tb_cycle == op.issued + 3)
        load_response(op, done);
      if (!done && op.missed && !op.held && op.refill_at <= tb_cycle &&
          refills < NUM_LD_PORTS && !cfg.state.refill_hold[op.tid]) begin
        refill(op, refills);
        refills++;
        done = 1'b1;
      end
      if (!done && op.write_at == tb_cycle) sfm_write(op.id);
      if (!done && op.done_at == tb_cycle) begin
        complete(op);
        done = 1'b1;
      end
      if (!done) keep.push_back(op);
    end
    ops = keep;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  function void accept_packet(int p);
    pkt_t    k = vif.is_pkt[p];
    sf_tb_op op = new();

    op.port       = p;
    op.tid        = int'(k.tid);
    op.seq        = k.seq;
    op.rob        = k.rob;
    op.cls        = k.cls;
    op.shadow     = k.shadow;
    op.ckpt_valid = k.ckpt_valid;
    op.ckpt       = k.ckpt;
    op.dst        = k.dst.tag;
    op.issued     = tb_cycle;
    op.write_at   = -1;
    op.done_at    = -1;
    op.missed     = 1'b0;
    op.div_wait   = 1'b0;
    op.held       = 1'b0;
    op.pair_wait  = 1'b0;
    op.force_kind = -1;

    if (op.tid >= NUM_THREADS) begin
      tb_error($sformatf("port %0d: packet of thread %0d", p, op.tid));
      return;
    end
    if (killed(op)) begin
      drops_kill++;
      return;
    end

    issues++;
    if (op.cls inside {OC_DIV, OC_FDIV} && div_owed.exists(sf_tb_lsq::key(op.tid, int'(op.seq)))) begin
      div_owed.delete(sf_tb_lsq::key(op.tid, int'(op.seq)));
      div_reissues++;
      div_reissues_of[op.tid]++;
    end
    if (cfg.verbose)
      $display("[tb] cycle %0d: port %0d issues thread %0d seq %0d class %s dst %0d shadow %b",
               tb_cycle, p, op.tid, op.seq, op.cls.name(), k.dst.tag.preg, op.shadow);
    op.id = sfm_issue(p, op.tid, int'(k.seq), int'(k.cls), int'(k.func),
                      int'(k.src1.valid), int'(k.src1.tag.fp), int'(k.src1.tag.preg),
                      int'(k.src2.valid), int'(k.src2.tag.fp), int'(k.src2.tag.preg),
                      int'(k.src3.valid), int'(k.src3.tag.fp), int'(k.src3.tag.preg),
                      int'(k.dst.valid), int'(k.dst.tag.fp), int'(k.dst.tag.preg));
    if (op.id < 0) return;
    op.exc = sfm_rec_exc(op.id);
    if (sfm_rec_replay(op.id) != 0) begin
      replays++;
      replays_of[op.tid]++;
    end

    if (shadow_killed(op)) begin
      drops_shadow++;
      if (cfg.verbose)
        $display("[tb] cycle %0d: shadow kill drops seq %0d on port %0d", tb_cycle, op.seq, p);
      sfm_cancel(op.id);
      return;
    end

    // A packet that survives its port cycle fills its load or store slot
    case (op.cls)
      OC_LOAD, OC_AMO:   lsq.fill_load(op.tid, int'(op.seq));
      OC_STA, OC_STORE:  lsq.fill_store(op.tid, int'(op.seq));
      default: ;
    endcase

    case (op.cls)
      OC_LOAD, OC_AMO: new_loads.push_back(op);
      OC_DIV, OC_FDIV: op.div_wait = 1'b1;
      OC_BRANCH: begin
        op.write_at = op.issued;
        op.done_at  = op.issued + 1;
        new_branches.push_back(op);
      end
      OC_STA, OC_STD, OC_STORE: op.done_at = op.issued + 1;
      default: begin
        op.write_at = op.issued + 64'(fixed_latency(op.cls)) - 1;
        op.done_at  = op.issued + 64'(fixed_latency(op.cls));
      end
    endcase
    ops.push_back(op);
  endfunction

  // ---------------------------------------------------------------------------
  // Kill steering
  // ---------------------------------------------------------------------------
  // A load that carries a planted exception is answered with a miss and its
  // refill is held. Once the load is the oldest op of its thread, its refill
  // is released so that its trap may land in the cycle of a mispredict kill
  // of another thread. That kill comes three cycles after its branch packet
  // is on its port, which the interface fixes, but the refill-to-trap delay
  // is the engine's own. Each aim therefore assumes one delay, taken in turn
  // from TRAP_DELAY_MIN to TRAP_DELAY_MAX on odd aims and the delay seen most
  // often so far on even ones, and the kill bus tells whether it landed. An
  // assumed delay of up to three cycles releases the refill after the branch
  // is picked, and a longer one releases it first and picks the branch later.
  localparam int BRANCH_TO_KILL = 3;

  function int next_offset();
    longint most = 0;
    int     seen = -1;
    for (int d = TRAP_DELAY_MIN; d <= TRAP_DELAY_MAX; d++)
      if (trap_delays[d] > most) begin
        most = trap_delays[d];
        seen = d;
      end
    if (aim_count % 2 == 1 && seen >= 0) return seen;
    return sweep_next;
  endfunction

  function void take_offset(int offset);
    if (aim_count % 2 == 0 || offset == sweep_next)
      sweep_next = (sweep_next >= TRAP_DELAY_MAX) ? TRAP_DELAY_MIN : sweep_next + 1;
    aim_count++;
    aim_offset      = offset;
    aim_mispredicts = 0;
    offset_aims[offset]++;
  endfunction

  function void steer();
    sf_tb_op held [NUM_THREADS];
    sf_tb_op pick [NUM_THREADS];
    int      held_count = 0;
    int      pick_count = 0;
    int      threads    = cfg.state.mode;
    int      offset;
    longint  release_at;

    if (pick_at == tb_cycle) begin
      pick_branches();
      return;
    end
    if (aim_kill_at >= tb_cycle) return;

    foreach (held[t]) begin
      held[t] = null;
      pick[t] = null;
    end
    foreach (ops[i])
      if (ops[i].held && ops[i].refill_at > tb_cycle) begin
        if (sfm_is_oldest(ops[i].tid, int'(ops[i].seq)) != 0 && held[ops[i].tid] == null) begin
          held[ops[i].tid] = ops[i];
          held_count++;
        end
      end
    if (held_count == 0) return;

    // Refills first, branches picked later. A caller that times its own
    // event to the aim may ask for the assumed delay.
    offset = (requested_offset >= 0) ? requested_offset : next_offset();
    if (offset > BRANCH_TO_KILL) begin
      int lanes = NUM_LD_PORTS;
      take_offset(offset);
      foreach (held[t]) begin
        aim_released[t] = held[t] != null && lanes > 0;
        if (aim_released[t]) begin
          release_refill(held[t], tb_cycle);
          lanes--;
        end
      end
      aim_kill_at = tb_cycle + 64'(offset);
      pick_at     = aim_kill_at - 64'(BRANCH_TO_KILL);
      pick_all    = cfg.steer_all && mix_cycles > 0;
      return;
    end

    release_at = tb_cycle + 64'(BRANCH_TO_KILL) - 64'(offset);
    if (cfg.steer_all && mix_cycles > 0) begin
      aim_all(held, release_at, offset);
      return;
    end

    // One branch per thread without a held load
    foreach (new_branches[i]) begin
      sf_tb_op b = new_branches[i];
      if (held[b.tid] == null && pick[b.tid] == null && b.id >= 0) begin
        pick[b.tid] = b;
        pick_count++;
      end
    end
    if (pick_count == 0) return;
    if (held_count >= 2) held_pair_cycles++;

    // Kills on every thread need the two refill lanes and the two branch
    // lanes in the four-thread build. Short of that, a pair is taken now
    // and then, or at once for a caller waiting on an aim.
    if (held_count + pick_count < threads && mix_cycles > 0 && requested_offset < 0 &&
        !chance(100))
      return;
    take_offset(offset);
    foreach (pick[t])
      if (pick[t] != null) force_mispredict(pick[t]);
    foreach (held[t])
      if (held[t] != null && steered_count_at(release_at) < NUM_LD_PORTS)
        release_refill(held[t], release_at);
    aim_kill_at = tb_cycle + 64'(BRANCH_TO_KILL);
    cfg.state.steer_kill_at = aim_kill_at;
  endfunction

  // Second half of an aim whose refills went out first
  function void pick_branches();
    sf_tb_op pick [NUM_THREADS];
    int      covered = 0;

    foreach (pick[t]) begin
      pick[t] = null;
      if (aim_released[t]) covered++;
    end
    foreach (new_branches[i]) begin
      sf_tb_op b = new_branches[i];
      if (!aim_released[b.tid] && pick[b.tid] == null && b.id >= 0) begin
        pick[b.tid] = b;
        covered++;
      end
    end
    pick_at = -1;
    if (pick_all && covered >= cfg.state.mode) all_kill_aims++;
    foreach (pick[t])
      if (pick[t] != null) force_mispredict(pick[t]);
    if (covered > 0) cfg.state.steer_kill_at = aim_kill_at;
  endfunction

  // Every thread at once. Held loads take the free refill lanes, and each
  // thread left over needs a branch on its port now, a held thread's own
  // younger branch included. Loads stay held until such a set comes up, or
  // until their hold runs out.
  function void aim_all(sf_tb_op held [NUM_THREADS], longint release_at, int offset);
    sf_tb_op pick [NUM_THREADS];
    bit      released [NUM_THREADS];
    int      lanes   = NUM_LD_PORTS - steered_count_at(release_at);
    int      covered = 0;

    foreach (held[t]) begin
      pick[t]     = null;
      released[t] = held[t] != null && lanes > 0;
      if (released[t]) begin
        lanes--;
        covered++;
      end
    end
    foreach (new_branches[i]) begin
      sf_tb_op b = new_branches[i];
      if (!released[b.tid] && pick[b.tid] == null && b.id >= 0) begin
        pick[b.tid] = b;
        covered++;
      end
    end
    if (covered < cfg.state.mode) return;

    take_offset(offset);
    all_kill_aims++;
    foreach (pick[t])
      if (pick[t] != null) force_mispredict(pick[t]);
    foreach (held[t])
      if (released[t]) release_refill(held[t], release_at);
    aim_kill_at = tb_cycle + 64'(BRANCH_TO_KILL);
    cfg.state.steer_kill_at = aim_kill_at;
  endfunction

  // The model refuses a jump and a branch on a wrong path, so an aim can
  // end with no mispredict
  function void force_mispredict(sf_tb_op b);
    if (sfm_rec_mispredict(b.id) != 0) begin
      aim_mispredicts++;
    end else if (sfm_force_mispredict(b.id) != 0) begin
      forced_mispredicts++;
      aim_mispredicts++;
    end
  endfunction

  function int steered_count_at(longint cycle);
    int count = 0;
    foreach (ops[i]) if (ops[i].held && ops[i].refill_at == cycle) count++;
    return count;
  endfunction

  function void release_refill(sf_tb_op op, longint cycle);
    released_t r;
    op.refill_at = cycle;
    steered_releases++;
    r.tid = op.tid;
    r.seq = op.seq;
    r.at  = cycle;
    releases.push_back(r);
  endfunction

  // Trap of a released refill, or its end by another kill
  function void follow_releases();
    released_t keep [$];
    foreach (releases[i]) begin
      released_t r = releases[i];
      int        t = r.tid;
      if (r.at <= tb_cycle && vif.trap_valid[t] && vif.trap_kind[t] == TRAP_EXC &&
          vif.trap_seq[t] == r.seq) begin
        if (tb_cycle - r.at <= 64'(TRAP_DELAY_MAX)) trap_delays[int'(tb_cycle - r.at)]++;
        continue;
      end
      if (vif.kill_valid[t] && seq_at_or_after(r.seq, vif.kill_seq[t])) continue;
      if (tb_cycle - r.at > 64'(RELEASE_FOLLOW)) continue;
      keep.push_back(r);
    end
    releases = keep;
  endfunction

  // Coincident kills, counted at the kill bus. A mispredict kill comes two
  // cycles after its resolution, and an exception kill with its trap report.
  function void count_kills();
    bit mispredict_kill [NUM_THREADS];
    bit exception_kill  [NUM_THREADS];
    int killed = 0;
    bit mix    = 1'b0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      mispredict_kill[t] = vif.kill_valid[t] && mispredict_kill_at[t] == tb_cycle;
      exception_kill[t]  = vif.kill_valid[t] && vif.trap_valid[t] && vif.trap_kind[t] == TRAP_EXC;
      if (vif.kill_valid[t]) killed++;
    end
    follow_releases();
    for (int t = 0; t < NUM_THREADS; t++)
      for (int u = 0; u < NUM_THREADS; u++)
        if (t != u && mispredict_kill[t] && exception_kill[u]) mix = 1'b1;
    if (mix) begin
      mix_cycles++;
      cfg.state.mix_at = tb_cycle;
      if (tb_cycle == aim_kill_at && aim_offset >= 0) offset_hits[aim_offset]++;
    end
    if (cfg.state.mode > 1 && killed == cfg.state.mode) all_kill_cycles++;
  endfunction

  // ---------------------------------------------------------------------------
  // Dividers
  // ---------------------------------------------------------------------------
  function void free_divider(sf_tb_op op);
    if (div_busy == op) div_busy = null;
    if (fdiv_busy == op) fdiv_busy = null;
  endfunction

  // Reached the divider in S+1 and reports in S+2. A divide accepted in S
  // holds the divider until S+L.
  //
  // With +div_reject an idle divider is now and then taken by another user
  // for a few cycles, which the engine cannot see, and rejects meanwhile.
  function void divider_report(sf_tb_op op, output bit done);
    bit fp   = (op.cls == OC_FDIV);
    bit busy = fp ? (fdiv_busy != null && op.issued < fdiv_free_at)
                  : (div_busy != null && op.issued < div_free_at);
    int lat;

    done = 1'b0;
    if (!busy && cfg.div_reject > 0) begin
      if (div_taken_until[fp] < tb_cycle && chance(cfg.div_reject))
        div_taken_until[fp] = tb_cycle + 64'($urandom_range(8, 1));

      // Every other divide is taken while the test still owes rejects, so
      // that a short program reaches +expect_div_rejects by construction
      if (div_taken_until[fp] < tb_cycle && rejects_of[fp] < 64'(cfg.expect_div_rejects) &&
          !div_forced[fp])
        div_taken_until[fp] = tb_cycle + 64'($urandom_range(8, 1));
      busy = div_taken_until[fp] >= tb_cycle;
      div_forced[fp] = busy && !div_forced[fp];
    end
    if (cfg.verbose)
      $display("[tb] cycle %0d: divider %s seq %0d", tb_cycle, busy ? "rejects" : "accepts",
               op.seq);
    if (busy) begin
      div_rejects++;
      rejects_of[fp]++;
      if (fp) vif.fdiv_rej = 1'b1;
      else vif.div_rej = 1'b1;
      div_owed[sf_tb_lsq::key(op.tid, int'(op.seq))] = tb_cycle;
      sfm_cancel(op.id);
      done = 1'b1;
      return;
    end

    lat = sfm_rec_latency(op.id);
    div_accepts++;
    if (fp) begin
      vif.fdiv_acc     = 1'b1;
      vif.fdiv_acc_lat = lat_t'(lat);
      fdiv_busy        = op;
      fdiv_free_at     = op.issued - 1 + 64'(lat);
    end else begin
      vif.div_acc      = 1'b1;
      vif.div_acc_lat  = lat_t'(lat);
      div_busy         = op;
      div_free_at      = op.issued - 1 + 64'(lat);
    end
    op.div_wait = 1'b0;
    op.write_at = op.issued - 1 + 64'(lat);
    op.done_at  = op.issued + 64'(lat);
  endfunction

  // A rejected divide is issued again unless a kill removes it
  localparam int REISSUE_BOUND = 2048;

  function void follow_rejects();
    int keys [$];
    foreach (div_owed[k]) begin
      int   tid = k / 1024;
      seq_t seq = seq_t'(k % 1024);
      if (vif.kill_valid[tid] && seq_at_or_after(seq, vif.kill_seq[tid])) keys.push_back(k);
      else if (tb_cycle - div_owed[k] > 64'(REISSUE_BOUND)) begin
        tb_error($sformatf("divide thread %0d seq %0d rejected in cycle %0d was not issued again",
                           tid, seq, div_owed[k]));
        keys.push_back(k);
      end
    end
    foreach (keys[i]) div_owed.delete(keys[i]);
  endfunction

  // ---------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------
  // A load killed in the cycle of its response is answered as a miss, as a
  // load-store queue that sees the kill only afterwards would. The engine
  // must ignore the response and replay nothing.
  function void respond_in_kill(sf_tb_op op);
    int lane = ld_lane(op.port);
    if (lane < 0) return;
    kill_responses++;
    vif.ld_resp_valid[lane] = 1'b1;
    vif.ld_resp_kind[lane]  = LR_MISS;
    vif.ld_resp_tid[lane]   = tid_t'(op.tid);
    vif.ld_resp_rob[lane]   = op.rob;
    if (cfg.verbose)
      $display("[tb] cycle %0d: killed load seq %0d answered as a miss on lane %0d", tb_cycle,
               op.seq, lane);
  endfunction

  function void load_response(sf_tb_op op, output bit done);
    int lane = ld_lane(op.port);
    int roll = $urandom_range(999, 0);

    done = 1'b1;
    if (lane < 0) begin
      tb_error($sformatf("load on port %0d, which has no response lane", op.port));
      return;
    end
    vif.ld_resp_valid[lane] = 1'b1;
    vif.ld_resp_tid[lane]   = tid_t'(op.tid);
    vif.ld_resp_rob[lane]   = op.rob;

    if ((cfg.retire_walk && cfg.state.config_done && op.tid < 2) ||
        (cfg.walk_long && cfg.state.config_done && op.tid == cfg.walk_tid &&
         !cfg.state.hold[op.tid])) begin
      vif.ld_resp_kind[lane] = LR_MISS;
      op.missed    = 1'b1;
      op.held      = 1'b1;
      op.refill_at = tb_cycle + 64'(cfg.max_cycles);
      done = 1'b0;
    end else if ((cfg.steer || cfg.aim_exc == op.tid) && op.exc >= 0 &&
                 op.exc != int'(CAUSE_REFETCH)) begin
      steered_holds++;
      vif.ld_resp_kind[lane] = LR_MISS;
      op.missed    = 1'b1;
      op.held      = 1'b1;
      op.refill_at = tb_cycle + 64'(cfg.steer_max);
      done = 1'b0;
    end else if (zero_pair && cfg.state.config_done && op.dst == TAG_ZERO) begin
      misses++;
      op.miss_cycle = tb_cycle;
      vif.ld_resp_kind[lane] = LR_MISS;
      op.missed    = 1'b1;
      op.held      = 1'b1;
      op.pair_wait = 1'b1;
      op.refill_at = tb_cycle + 64'(cfg.max_cycles);
      done = 1'b0;
    end else if (op.force_kind == int'(LR_BANK) || (op.force_kind < 0 && roll < cfg.bank_rate)) begin
      bank_conflicts++;
      vif.ld_resp_kind[lane] = LR_BANK;
      sfm_cancel(op.id);
    end else if (op.force_kind == int'(LR_MISS) || (op.force_kind < 0 && roll < cfg.bank_rate + cfg.miss_rate) ||
                 flush_next(op) || lsq.hold_wanted(op.tid)) begin
      misses++;
      op.miss_cycle = tb_cycle;
      vif.ld_resp_kind[lane] = LR_MISS;
      op.missed    = 1'b1;
      op.refill_at = lsq.hold_wanted(op.tid) ? lsq.hold_load(op.tid, int'(op.seq))
                                             : tb_cycle + 64'($urandom_range(cfg.refill_max, cfg.refill_min));
      done = 1'b0;
    end else begin
      hits++;
      vif.ld_resp_kind[lane] = LR_HIT;
      if (op.exc >= 0) begin
        excs_planted++;
        vif.ld_resp_exc[lane]   = 1'b1;
        vif.ld_resp_cause[lane] = cause_t'(op.exc);
      end
      sfm_write(op.id);
      sfm_complete(op.id, op.exc);
    end
    if (cfg.verbose)
      $display("[tb] cycle %0d: load seq %0d responds %s on lane %0d", tb_cycle, op.seq,
               vif.ld_resp_kind[lane].name(), lane);
  endfunction

  // A load that a mispredict kill removes in the next cycle is made to miss
  function bit flush_next(sf_tb_op op);
    return cfg.steer_miss && mispredict_kill_at[op.tid] == tb_cycle + 1 &&
           seq_at_or_after(op.seq, mispredict_kill_seq[op.tid]);
  endfunction

  function void refill(sf_tb_op op, int lane);
    vif.refill_valid[lane] = 1'b1;
    vif.refill_tid[lane]   = tid_t'(op.tid);
    vif.refill_rob[lane]   = op.rob;
    vif.refill_tag[lane]   = op.dst;
    if (op.exc >= 0) begin
      excs_planted++;
      vif.refill_exc[lane]   = 1'b1;
      vif.refill_cause[lane] = cause_t'(op.exc);
    end
    sfm_write(op.id);
    sfm_complete(op.id, op.exc);
  endfunction

  // ---------------------------------------------------------------------------
  // Completion lanes
  // ---------------------------------------------------------------------------
  function void complete(sf_tb_op op);
    if (op.cls == OC_BRANCH) begin
      int lane = br_lane(op.port);
      bit mispredict = sfm_branch_resolve(op.id) != 0;
      if (lane < 0) begin
        tb_error($sformatf("branch on port %0d, which has no resolution lane", op.port));
        return;
      end
      vif.br_valid[lane]      = 1'b1;
      vif.br_tid[lane]        = tid_t'(op.tid);
      vif.br_seq[lane]        = op.seq;
      vif.br_rob[lane]        = op.rob;
      vif.br_ckpt_valid[lane] = op.ckpt_valid;
      vif.br_ckpt[lane]       = op.ckpt;
      vif.br_mispredict[lane] = mispredict;
      if (mispredict) begin
        sfm_resolved_mispredict(op.id, int'(op.ckpt_valid));
        mispredict_kill_at[op.tid]  = tb_cycle + 2;
        mispredict_kill_seq[op.tid] = op.seq + 1'b1;
        mispredict_kill_ckpt[op.tid] = op.ckpt_valid;
        cfg.state.mispredict_due[op.tid] = tb_cycle + 2;
      end
      if (cfg.verbose)
        $display("[tb] cycle %0d: branch seq %0d resolves%s", tb_cycle, op.seq,
                 mispredict ? " mispredicted" : "");
      sfm_complete(op.id, -1);
      return;
    end

    if (vif.wb_valid[op.port]) begin
      tb_error($sformatf("two completions on port %0d in one cycle", op.port));
      return;
    end
    vif.wb_valid[op.port]  = 1'b1;
    vif.wb_tid[op.port]    = tid_t'(op.tid);
    vif.wb_rob[op.port]    = op.rob;
    vif.wb_fflags[op.port] = fflags_t'(sfm_rec_fflags(op.id));
    if (op.exc >= 0) begin
      excs_planted++;
      vif.wb_exc[op.port]   = 1'b1;
      vif.wb_cause[op.port] = cause_t'(op.exc);
    end
    sfm_complete(op.id, op.exc);
  endfunction

endclass
