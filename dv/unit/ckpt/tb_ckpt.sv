// =============================================================================
// tb_ckpt.sv : checkpoint store testbench with reference model
// =============================================================================

module tb_ckpt;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int CYCLES = 30000;
  localparam int RESET_AT = 12000;
  localparam int RESOLVE_AGE = 4;
  localparam int MAX_SPAN = 200;

  typedef preg_t [MAP_ENTRIES-1:0] map_t;

  typedef enum int {
    BR_RN2,
    BR_LIVE,
    BR_MISPREDICTED,
    BR_RESOLVED
  } branch_state_e;

  typedef struct {
    int   due;
    tid_t tid;
    logic commit;
    int   id;
  } restore_t;

  // ---------------------------------------------------------------------------
  // Engine side
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  sf_ts_if ts_bus ();
  sf_ckpt_if ckpt_bus ();
  sf_recov_if recov ();
  sf_kill_if kill_bus ();

  sf_ckpt u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ts   (ts_bus.dst),
      .ckpt (ckpt_bus.ckpt),
      .recov(recov.ckpt),
      .kill (kill_bus.dst)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  bit                        m_used           [      CKPTS];
  tid_t                      m_tid            [      CKPTS];
  seq_t                      m_seq            [      CKPTS];
  map_t                      m_map            [      CKPTS];
  branch_state_e             m_state          [      CKPTS];
  int                        m_born           [      CKPTS];

  seq_t                      next_seq         [NUM_THREADS];
  int                        held_until       [NUM_THREADS];
  bit                        recovering       [NUM_THREADS];
  bit                        kill_due         [NUM_THREADS];
  seq_t                      kill_due_seq     [NUM_THREADS];
  restore_t                  restores         [          $];
  int                        freed_last       [NUM_THREADS];
  int                        snap_due         [          $];

  // expectations for the next cycle
  logic          [WIDTH-1:0] exp_rn2;
  tid_t          [WIDTH-1:0] exp_rn2_tid;
  seq_t          [WIDTH-1:0] exp_rn2_seq;
  logic                      exp_rs_valid;
  tid_t                      exp_rs_tid;
  map_t                      exp_rs_map;

  int                        errors;
  int                        cycle;

  // event counts that show the test reached its cases
  int                        n_alloc;
  int                        n_pair;
  int                        n_kill_rn1;
  int                        n_kill_rn2;
  int                        n_kill_live;
  int                        n_correct;
  int                        n_restore_ckpt;
  int                        n_restore_commit;
  int                        n_store_full;
  int                        n_restore_late;

  function automatic map_t random_map();
    map_t value;
    for (int a = 0; a < MAP_ENTRIES; a++) begin
      value[a] = preg_t'($urandom);
    end
    return value;
  endfunction

  function automatic int free_ids();
    int count;
    count = 0;
    for (int c = 0; c < CKPTS; c++) begin
      if (!m_used[c]) count++;
    end
    return count;
  endfunction

  // no older branch of the thread holds a checkpoint, so a committed-table
  // restore is what the engine would use once the branch retires
  function automatic bit oldest_live(tid_t t, seq_t s);
    for (int c = 0; c < CKPTS; c++) begin
      if (m_used[c] && m_tid[c] == t && seq_older(m_seq[c], s)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit killed(tid_t t, seq_t s);
    return kill_bus.valid[t] && seq_at_or_after(s, kill_bus.seq[t]);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic model_reset();
    for (int c = 0; c < CKPTS; c++) begin
      m_used[c] = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      next_seq[t]   = seq_t'($urandom);
      held_until[t] = 0;
      recovering[t] = 1'b0;
      kill_due[t]   = 1'b0;
      freed_last[t] = 0;
    end
    restores.delete();
    snap_due.delete();
    exp_rn2      = '0;
    exp_rs_valid = 1'b0;
  endtask

  task automatic drive_idle();
    ts_bus.valid         = '0;
    ts_bus.ckpt          = '0;
    ts_bus.tid           = '0;
    ts_bus.seq           = '0;
    ts_bus.uop           = '0;
    ts_bus.queue         = '0;
    ts_bus.port          = '0;
    kill_bus.valid       = '0;
    kill_bus.seq         = '0;
    recov.req_valid      = 1'b0;
    recov.req_tid        = '0;
    recov.req_commit     = 1'b0;
    recov.req_ckpt       = '0;
    recov.cm_map         = '0;
    recov.res_valid      = '0;
    recov.res_tid        = '0;
    recov.res_seq        = '0;
    recov.res_mispredict = '0;
    recov.res_ckpt_valid = '0;
    recov.res_ckpt       = '0;
    recov.undo_valid     = '0;
    recov.undo_tid       = '0;
    recov.undo_areg      = '0;
    recov.undo_preg      = '0;
    recov.hold           = '0;
    ckpt_bus.snap_valid  = '0;
    ckpt_bus.snap_tid    = '0;
    ckpt_bus.snap_seq    = '0;
    ckpt_bus.snap_id     = '0;
    ckpt_bus.snap_map    = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of the outputs of the last cycle
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    int owned[NUM_THREADS];

    // ids handed to the RN2 group
    for (int i = 0; i < WIDTH; i++) begin
      if (ckpt_bus.rn2_valid[i] !== exp_rn2[i]) begin
        fail($sformatf("rn2_valid[%0d] %b, model %b", i, ckpt_bus.rn2_valid[i], exp_rn2[i]));
      end else if (exp_rn2[i]) begin
        int id;
        id = int'(ckpt_bus.rn2_id[i]);
        if (m_used[id]) fail($sformatf("slot %0d got id %0d that is still in use", i, id));
        m_used[id]  = 1'b1;
        m_tid[id]   = exp_rn2_tid[i];
        m_seq[id]   = exp_rn2_seq[i];
        m_state[id] = BR_RN2;
        m_born[id]  = cycle;
        n_alloc++;
      end
    end
    if ($countones(exp_rn2) == 2) n_pair++;

    // restore port
    if (ckpt_bus.rs_valid !== exp_rs_valid) begin
      fail($sformatf("rs_valid %b, model %b", ckpt_bus.rs_valid, exp_rs_valid));
    end else if (exp_rs_valid) begin
      if (ckpt_bus.rs_tid !== exp_rs_tid) fail("rs_tid differs from the model");
      if (ckpt_bus.rs_map !== exp_rs_map) fail("rs_map differs from the model");
    end

    // occupancy after the allocations of the last cycle, and the frees of the
    // cycle before, since the counts take a free one cycle late
    for (int t = 0; t < NUM_THREADS; t++) owned[t] = freed_last[t];
    for (int c = 0; c < CKPTS; c++) begin
      if (m_used[c]) owned[m_tid[c]]++;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (int'(ckpt_bus.occ[t]) != owned[t]) begin
        fail($sformatf("occ[%0d] %0d, model %0d", t, ckpt_bus.occ[t], owned[t]));
      end
    end
    begin
      int lagged;
      lagged = 0;
      for (int t = 0; t < NUM_THREADS; t++) lagged += freed_last[t];
      if (int'(ckpt_bus.free_cnt) != free_ids() - lagged) begin
        fail($sformatf("free_cnt %0d, model %0d", ckpt_bus.free_cnt, free_ids() - lagged));
      end
    end
    if (free_ids() == 0) n_store_full++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and model update for one cycle
  // ---------------------------------------------------------------------------
  task automatic drive_cycle();
    int port;
    int resolve_pct;
    int marks;
    int free_now;
    logic [NUM_THREADS-1:0] killed_now;

    drive_idle();
    exp_rn2      = '0;
    exp_rs_valid = 1'b0;

    // kills due from last cycle's mispredictions, or a random exception flush
    killed_now   = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill_due[t]) begin
        kill_bus.valid[t] = 1'b1;
        kill_bus.seq[t]   = kill_due_seq[t];
        kill_due[t]       = 1'b0;
        killed_now[t]     = 1'b1;
      end else if (!recovering[t] && $urandom_range(99) < 2 && (cycle / 1500) % 3 != 2) begin
        seq_t oldest;
        restore_t rq;
        // flush from before the oldest live branch, as a retire-time flush would
        oldest = next_seq[t] - seq_t'($urandom_range(8));
        for (int c = 0; c < CKPTS; c++) begin
          if (m_used[c] && m_tid[c] == tid_t'(t) && seq_older(m_seq[c], oldest)) oldest = m_seq[c];
        end
        kill_bus.valid[t] = 1'b1;
        kill_bus.seq[t]   = oldest - seq_t'($urandom_range(3));
        killed_now[t]     = 1'b1;
        recovering[t]     = 1'b1;
        rq.due            = cycle + int'($urandom_range(3));
        rq.tid            = tid_t'(t);
        rq.commit         = 1'b1;
        rq.id             = 0;
        restores.push_back(rq);
      end
    end

    // resolutions of live branches, rare in some stretches so the store fills
    resolve_pct = ((cycle / 1500) % 3 == 2) ? 1 : 25;
    port = 0;
    for (int c = 0; c < CKPTS && port < NUM_BR_PORTS; c++) begin
      int pick;
      pick = int'($urandom_range(CKPTS - 1));
      if (m_used[pick] && m_state[pick] == BR_LIVE && !recovering[m_tid[pick]] &&
          !killed_now[m_tid[pick]] &&
          (cycle - m_born[pick] >= RESOLVE_AGE) &&
          ($urandom_range(
              99
          ) < resolve_pct || int'(seq_t'(next_seq[m_tid[pick]] - m_seq[pick])) > MAX_SPAN)) begin
        recov.res_valid[port]      = 1'b1;
        recov.res_tid[port]        = m_tid[pick];
        recov.res_seq[port]        = m_seq[pick];
        recov.res_ckpt_valid[port] = 1'b1;
        recov.res_ckpt[port]       = ckpt_id_t'(pick);
        if ($urandom_range(99) < 30) begin
          restore_t rq;
          recov.res_mispredict[port] = 1'b1;
          m_state[pick] = BR_MISPREDICTED;
          recovering[m_tid[pick]] = 1'b1;
          kill_due[m_tid[pick]] = 1'b1;
          kill_due_seq[m_tid[pick]] = m_seq[pick] + 1'b1;
          rq.due = cycle + 1 + int'($urandom_range(3));
          rq.tid = m_tid[pick];
          rq.commit = oldest_live(m_tid[pick], m_seq[pick]) && ($urandom_range(99) < 50);
          rq.id = pick;
          restores.push_back(rq);
        end else begin
          m_state[pick] = BR_RESOLVED;
        end
        port++;
      end
    end

    // a resolution of a branch that took no checkpoint
    if (port < NUM_BR_PORTS && $urandom_range(99) < 10) begin
      recov.res_valid[port] = 1'b1;
      recov.res_tid[port]   = tid_t'($urandom_range(NUM_THREADS - 1));
      recov.res_seq[port]   = seq_t'($urandom);
    end

    // one restore a cycle, in request order
    if (restores.size() > 0 && restores[0].due <= cycle) begin
      restore_t rq;
      rq                 = restores.pop_front();
      recov.req_valid    = 1'b1;
      recov.req_tid      = rq.tid;
      recov.req_commit   = rq.commit;
      recov.req_ckpt     = ckpt_id_t'(rq.id);
      recov.cm_map       = random_map();
      exp_rs_valid       = 1'b1;
      exp_rs_tid         = rq.tid;
      exp_rs_map         = rq.commit ? recov.cm_map : m_map[rq.id];
      held_until[rq.tid] = cycle + 2;
      recovering[rq.tid] = 1'b0;
      if (rq.commit) n_restore_commit++;
      else n_restore_ckpt++;
      if (rq.due < cycle) n_restore_late++;
    end

    // snapshots of last cycle's RN2 group arrive in DS
    port = 0;
    foreach (snap_due[k]) begin
      int id;
      id                        = snap_due[k];
      ckpt_bus.snap_valid[port] = 1'b1;
      ckpt_bus.snap_tid[port]   = m_tid[id];
      ckpt_bus.snap_seq[port]   = m_seq[id];
      ckpt_bus.snap_id[port]    = ckpt_id_t'(id);
      ckpt_bus.snap_map[port]   = random_map();
      m_map[id]                 = ckpt_bus.snap_map[port];
      port++;
    end
    snap_due.delete();

    // branches of this RN2 group that keep their snapshot for DS
    for (int i = 0; i < WIDTH; i++) begin
      if (ckpt_bus.rn2_valid[i]) begin
        int id;
        id = int'(ckpt_bus.rn2_id[i]);
        if (killed(m_tid[id], m_seq[id])) n_kill_rn2++;
        else if (snap_due.size() < 2) snap_due.push_back(id);
      end
    end

    // RN1 group: threads held by recovery are not picked
    marks    = 0;
    free_now = free_ids();
    for (int i = 0; i < WIDTH; i++) begin
      tid_t t;
      t = tid_t'($urandom_range(NUM_THREADS - 1));
      if ((recovering[t] && !killed_now[t]) || held_until[t] > cycle || $urandom_range(99) < 15)
        continue;
      ts_bus.valid[i] = 1'b1;
      ts_bus.tid[i]   = t;
      ts_bus.seq[i]   = next_seq[t];
      next_seq[t]     = next_seq[t] + 1'b1;
      if (marks < 2 && marks < free_now && $urandom_range(99) < 40) begin
        ts_bus.ckpt[i] = 1'b1;
        marks++;
        if (killed(t, ts_bus.seq[i])) begin
          n_kill_rn1++;
        end else begin
          exp_rn2[i]     = 1'b1;
          exp_rn2_tid[i] = t;
          exp_rn2_seq[i] = ts_bus.seq[i];
        end
      end
    end

    // frees of this cycle
    for (int t = 0; t < NUM_THREADS; t++) freed_last[t] = 0;
    for (int c = 0; c < CKPTS; c++) begin
      bit release_it;
      release_it = 1'b0;
      if (m_used[c]) begin
        if (killed(m_tid[c], m_seq[c])) begin
          release_it = 1'b1;
          if (m_state[c] != BR_RN2) n_kill_live++;
        end
        if (recov.req_valid && recov.req_tid == m_tid[c] &&
            (recov.req_commit || int'(recov.req_ckpt) == c)) begin
          release_it = 1'b1;
        end
        for (int p = 0; p < NUM_BR_PORTS; p++) begin
          if (recov.res_valid[p] && recov.res_ckpt_valid[p] && !recov.res_mispredict[p] &&
              int'(recov.res_ckpt[p]) == c) begin
            release_it = 1'b1;
            n_correct++;
          end
        end
      end
      if (release_it) begin
        m_used[c] = 1'b0;
        freed_last[m_tid[c]]++;
      end else if (m_used[c] && m_state[c] == BR_RN2) m_state[c] = BR_LIVE;
    end

    // a killed thread renames again from its kill point
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (kill_bus.valid[t]) next_seq[t] = kill_bus.seq[t];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    drive_idle();
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // traffic from the first cycle after reset
    for (cycle = 1; cycle <= CYCLES; cycle++) begin
      check_outputs();
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        drive_idle();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        model_reset();
        check_outputs();
      end
      drive_cycle();
      @(negedge clk);
    end

    $display("allocations %0d, pairs %0d, kills in RN1 %0d, RN2 %0d, later %0d", n_alloc, n_pair,
             n_kill_rn1, n_kill_rn2, n_kill_live);
    $display(
        "correct frees %0d, restores from checkpoints %0d (late %0d), committed %0d, full store %0d cycles",
        n_correct, n_restore_ckpt, n_restore_late, n_restore_commit, n_store_full);
    if (n_pair == 0 || n_kill_rn1 == 0 || n_kill_rn2 == 0 || n_kill_live == 0 ||
        n_correct == 0 || n_restore_ckpt == 0 || n_restore_commit == 0 ||
        n_store_full == 0 || n_restore_late == 0) begin
      fail("a case was never reached");
    end
    if (errors != 0) begin
      $display("FAIL tb_ckpt: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_ckpt");
    $finish;
  end

endmodule

