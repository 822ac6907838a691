// =============================================================================
// tb_freelist.sv : free list unit testbench against a queue model
// =============================================================================

module tb_freelist;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int FILES = 2;
  localparam int RC_MAX = 7;
  localparam int PHASE_LEN = 300;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  sf_rename_if rename_bus ();
  sf_release_if release_bus ();
  sf_regcnt_if regcnt_bus ();
  sf_ctl_if ctl_bus ();

  sf_freelist u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rename     (rename_bus.fl),
      .release_bus(release_bus.fl),
      .regcnt     (regcnt_bus.fl),
      .ctl        (ctl_bus.unit)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int fifo               [FILES] [          $];
  int pend               [FILES] [          $];
  int count              [FILES] [         ];
  int occ                [FILES] [NUM_THREADS];
  int pregs              [FILES];
  int errors;
  int checks;

  // traffic seen, so that a run that never reached a case fails
  int seen_empty;
  int seen_full;
  int seen_multi_release;
  int seen_set_inc;
  int seen_two_pushes;

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  task automatic model_reset();
    for (int f = 0; f < FILES; f++) begin
      fifo[f].delete();
      pend[f].delete();
      count[f] = new[pregs[f]];
      for (int r = 0; r < pregs[f]; r++) count[f][r] = 0;
      for (int r = 1; r < pregs[f]; r++) fifo[f].push_back(r);
      for (int t = 0; t < NUM_THREADS; t++) occ[f][t] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus of one cycle
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] s_alloc_valid;
  logic [WIDTH-1:0] s_alloc_fp;
  int               s_alloc_tid   [WIDTH];
  logic [WIDTH-1:0] s_inc_valid;
  logic [WIDTH-1:0] s_inc_fp;
  int               s_inc_preg    [WIDTH];
  logic [WIDTH-1:0] s_rc_fp;
  int               s_rc_preg     [WIDTH];
  logic [WIDTH-1:0] s_rel_valid;
  logic [WIDTH-1:0] s_rel_fp;
  int               s_rel_preg    [WIDTH];
  logic [WIDTH-1:0] s_occ_valid;
  logic [WIDTH-1:0] s_occ_fp;
  int               s_occ_tid     [WIDTH];

  task automatic clear_stimulus();
    s_alloc_valid = '0;
    s_alloc_fp    = '0;
    s_inc_valid   = '0;
    s_inc_fp      = '0;
    s_rc_fp       = '0;
    s_rel_valid   = '0;
    s_rel_fp      = '0;
    s_occ_valid   = '0;
    s_occ_fp      = '0;
    for (int i = 0; i < WIDTH; i++) begin
      s_alloc_tid[i] = 0;
      s_inc_preg[i]  = 0;
      s_rc_preg[i]   = 0;
      s_rel_preg[i]  = 0;
      s_occ_tid[i]   = 0;
    end
  endtask

  task automatic apply_stimulus();
    for (int i = 0; i < WIDTH; i++) begin
      rename_bus.alloc_valid[i]   = s_alloc_valid[i];
      rename_bus.alloc_fp[i]      = s_alloc_fp[i];
      rename_bus.alloc_tid[i]     = tid_t'(s_alloc_tid[i]);
      rename_bus.inc_valid[i]     = s_inc_valid[i];
      rename_bus.inc_tag[i].fp    = s_inc_fp[i];
      rename_bus.inc_tag[i].preg  = preg_t'(s_inc_preg[i]);
      rename_bus.rc_tag[i].fp     = s_rc_fp[i];
      rename_bus.rc_tag[i].preg   = preg_t'(s_rc_preg[i]);
      release_bus.rel_valid[i]    = s_rel_valid[i];
      release_bus.rel_tag[i].fp   = s_rel_fp[i];
      release_bus.rel_tag[i].preg = preg_t'(s_rel_preg[i]);
      release_bus.occ_valid[i]    = s_occ_valid[i];
      release_bus.occ_fp[i]       = s_occ_fp[i];
      release_bus.occ_tid[i]      = tid_t'(s_occ_tid[i]);
    end
  endtask

  // Working counts of this cycle, used to keep the random traffic legal
  int work [FILES][];
  int seton[FILES][];

  task automatic work_begin();
    for (int f = 0; f < FILES; f++) begin
      work[f]  = new[pregs[f]];
      seton[f] = new[pregs[f]];
      for (int r = 0; r < pregs[f]; r++) begin
        work[f][r]  = count[f][r];
        seton[f][r] = 0;
      end
    end
  endtask

  function automatic int pick_mapped(int f, int floor);
    int tries;
    int r;
    for (tries = 0; tries < 64; tries++) begin
      r = 1 + int'($urandom % (pregs[f] - 1));
      if (work[f][r] >= floor && seton[f][r] == 0) return r;
    end
    for (r = 1; r < pregs[f]; r++) begin
      if (work[f][r] >= floor && seton[f][r] == 0) return r;
    end
    return 0;
  endfunction

  // percentages for allocation, increment, release and occupancy lanes
  int p_alloc;
  int p_inc;
  int p_rel;
  int p_occ;

  task automatic random_stimulus();
    int n_alloc[FILES];
    int room   [FILES];
    int f;
    int r;
    clear_stimulus();
    work_begin();

    // allocations, lanes in any position
    for (f = 0; f < FILES; f++) begin
      n_alloc[f] = 0;
      room[f]    = min_int(fifo[f].size(), WIDTH);
    end
    for (int i = 0; i < WIDTH; i++) begin
      if (int'($urandom % 100) < p_alloc) begin
        f = int'($urandom % FILES);
        if (n_alloc[f] < room[f]) begin
          s_alloc_valid[i] = 1'b1;
          s_alloc_fp[i]    = f[0];
          s_alloc_tid[i]   = int'($urandom % NUM_THREADS);
          r                = fifo[f][n_alloc[f]];
          work[f][r]       = 1;
          seton[f][r]      = 1;
          n_alloc[f]++;
        end
      end
    end

    // increments, some on registers set in this cycle
    for (int i = 0; i < WIDTH; i++) begin
      if (int'($urandom % 100) < p_inc) begin
        f = int'($urandom % FILES);
        r = 0;
        if (n_alloc[f] > 0 && $urandom % 3 == 0) begin
          r = fifo[f][$urandom%n_alloc[f]];
        end else begin
          r = pick_mapped(f, 1);
        end
        if (r != 0 && work[f][r] < RC_MAX) begin
          s_inc_valid[i] = 1'b1;
          s_inc_fp[i]    = f[0];
          s_inc_preg[i]  = r;
          work[f][r]++;
        end
      end
    end

    // releases, often several of one register
    for (int i = 0; i < WIDTH; i++) begin
      if (int'($urandom % 100) < p_rel) begin
        f = int'($urandom % FILES);
        r = 0;
        if (i > 0 && s_rel_valid[i-1] && $urandom % 3 == 0) begin
          f = s_rel_fp[i-1] ? 1 : 0;
          r = s_rel_preg[i-1];
          if (work[f][r] < 1) r = 0;
        end
        if (r == 0) r = pick_mapped(f, 1);
        if (r != 0) begin
          s_rel_valid[i] = 1'b1;
          s_rel_fp[i]    = f[0];
          s_rel_preg[i]  = r;
          work[f][r]--;
        end else if ($urandom % 8 == 0) begin
          // p0 is released like any committed mapping and must be ignored
          s_rel_valid[i] = 1'b1;
          s_rel_fp[i]    = f[0];
          s_rel_preg[i]  = 0;
        end
      end
    end

    // occupancy releases
    begin
      int left[FILES][NUM_THREADS];
      for (f = 0; f < FILES; f++) begin
        for (int t = 0; t < NUM_THREADS; t++) left[f][t] = occ[f][t];
      end
      for (int i = 0; i < WIDTH; i++) begin
        if (int'($urandom % 100) < p_occ) begin
          int t;
          f = int'($urandom % FILES);
          t = int'($urandom % NUM_THREADS);
          if (left[f][t] > 0) begin
            s_occ_valid[i] = 1'b1;
            s_occ_fp[i]    = f[0];
            s_occ_tid[i]   = t;
            left[f][t]--;
          end
        end
      end
    end

    // count reads, and lanes of empty slots holding any tag
    for (int i = 0; i < WIDTH; i++) begin
      f            = int'($urandom % FILES);
      s_rc_fp[i]   = f[0];
      s_rc_preg[i] = ($urandom % 4 == 0) ? int'($urandom % pregs[f]) : pick_mapped(f, 1);
      if ($urandom % 8 == 0) s_rc_preg[i] = any_tag();
    end
  endtask

  function automatic int any_tag();
    return int'($urandom % (1 << PREG_W));
  endfunction

  // ---------------------------------------------------------------------------
  // Checks against the model before the clock edge
  // ---------------------------------------------------------------------------
  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("%0t ERROR %s", $time, what);
  endtask

  task automatic check_outputs();
    int avail[FILES];
    avail[0] = min_int(fifo[0].size(), WIDTH);
    avail[1] = min_int(fifo[1].size(), WIDTH);
    checks++;
    if (int'(rename_bus.int_avail) != avail[0])
      fail($sformatf("int_avail %0d expected %0d", rename_bus.int_avail, avail[0]));
    if (int'(rename_bus.fp_avail) != avail[1])
      fail($sformatf("fp_avail %0d expected %0d", rename_bus.fp_avail, avail[1]));
    for (int i = 0; i < avail[0]; i++) begin
      if (int'(rename_bus.int_head[i]) != fifo[0][i])
        fail($sformatf("int_head[%0d] p%0d expected p%0d", i, rename_bus.int_head[i], fifo[0][i]));
    end
    for (int i = 0; i < avail[1]; i++) begin
      if (int'(rename_bus.fp_head[i]) != fifo[1][i])
        fail($sformatf("fp_head[%0d] p%0d expected p%0d", i, rename_bus.fp_head[i], fifo[1][i]));
    end
    for (int i = 0; i < WIDTH; i++) begin
      int f;
      int extra;
      f = s_rc_fp[i] ? 1 : 0;
      // references beyond the first, zero for a free register, and no read
      // for a tag past the file
      if (s_rc_preg[i] >= pregs[f]) continue;
      extra = (count[f][s_rc_preg[i]] > 0) ? count[f][s_rc_preg[i]] - 1 : 0;
      if (int'(rename_bus.rc_extra[i]) != extra)
        fail($sformatf(
             "rc_extra[%0d] of %s p%0d is %0d expected %0d",
             i,
             (f != 0) ? "fp" : "int",
             s_rc_preg[i],
             rename_bus.rc_extra[i],
             extra
             ));
    end
    if (int'(regcnt_bus.int_free) != fifo[0].size())
      fail($sformatf("int_free %0d expected %0d", regcnt_bus.int_free, fifo[0].size()));
    if (int'(regcnt_bus.fp_free) != fifo[1].size())
      fail($sformatf("fp_free %0d expected %0d", regcnt_bus.fp_free, fifo[1].size()));
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (int'(regcnt_bus.int_occ[t]) != occ[0][t])
        fail($sformatf("int_occ[%0d] %0d expected %0d", t, regcnt_bus.int_occ[t], occ[0][t]));
      if (int'(regcnt_bus.fp_occ[t]) != occ[1][t])
        fail($sformatf("fp_occ[%0d] %0d expected %0d", t, regcnt_bus.fp_occ[t], occ[1][t]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model update at the clock edge
  // ---------------------------------------------------------------------------
  task automatic model_step();
    int n_alloc[FILES];
    int next   [FILES] [];
    int rels   [FILES] [];
    int zeroed [FILES] [$ ];

    for (int f = 0; f < FILES; f++) begin
      n_alloc[f] = 0;
      next[f]    = new[pregs[f]];
      rels[f]    = new[pregs[f]];
      for (int r = 0; r < pregs[f]; r++) begin
        next[f][r] = count[f][r];
        rels[f][r] = 0;
      end
    end

    for (int i = 0; i < WIDTH; i++) begin
      if (s_alloc_valid[i]) begin
        int f;
        f = s_alloc_fp[i] ? 1 : 0;
        next[f][fifo[f][n_alloc[f]]] = 1;
        n_alloc[f]++;
        occ[f][s_alloc_tid[i]]++;
      end
    end
    for (int i = 0; i < WIDTH; i++) begin
      int f;
      f = s_inc_fp[i] ? 1 : 0;
      if (s_inc_valid[i] && s_inc_preg[i] != 0) next[f][s_inc_preg[i]]++;
      f = s_rel_fp[i] ? 1 : 0;
      if (s_rel_valid[i] && s_rel_preg[i] != 0) begin
        next[f][s_rel_preg[i]]--;
        rels[f][s_rel_preg[i]]++;
      end
      f = s_occ_fp[i] ? 1 : 0;
      if (s_occ_valid[i]) occ[f][s_occ_tid[i]]--;
    end

    // a register is pushed once, in the order of the first lane releasing it
    for (int i = 0; i < WIDTH; i++) begin
      int   f;
      int   r;
      logic seen;
      f    = s_rel_fp[i] ? 1 : 0;
      r    = s_rel_preg[i];
      seen = 1'b0;
      for (int k = 0; k < i; k++) begin
        if (s_rel_valid[k] && s_rel_fp[k] == s_rel_fp[i] && s_rel_preg[k] == r) seen = 1'b1;
      end
      if (s_rel_valid[i] && r != 0 && !seen && next[f][r] == 0) zeroed[f].push_back(r);
    end

    for (int f = 0; f < FILES; f++) begin
      if (fifo[f].size() == 0) seen_empty++;
      if (fifo[f].size() == pregs[f] - 1) seen_full++;
      if (zeroed[f].size() >= 2) seen_two_pushes++;
      for (int r = 1; r < pregs[f]; r++) begin
        if (rels[f][r] >= 2) seen_multi_release++;
      end
      for (int i = 0; i < WIDTH; i++) begin
        for (int n = 0; n < n_alloc[f]; n++) begin
          if (s_inc_valid[i] && (s_inc_fp[i] ? 1 : 0) == f && s_inc_preg[i] == fifo[f][n])
            seen_set_inc++;
        end
      end
      for (int n = 0; n < n_alloc[f]; n++) void'(fifo[f].pop_front());
      foreach (pend[f][n]) fifo[f].push_back(pend[f][n]);
      pend[f] = zeroed[f];
      for (int r = 0; r < pregs[f]; r++) begin
        if (next[f][r] < 0 || next[f][r] > RC_MAX) begin
          fail($sformatf("testbench drove file %0d p%0d to count %0d", f, r, next[f][r]));
        end
        count[f][r] = next[f][r];
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------
  // outputs seen in the last cycle, for directed checks
  preg_t [WIDTH-1:0] last_int_head;
  preg_t [WIDTH-1:0] last_fp_head;
  int                last_int_avail;
  int                last_int_free;
  int                last_fp_free;
  int                last_rc_extra;

  // One process runs every cycle, so the model and checks are built once
  // rather than at every call site.
  logic              cycle_request = 1'b0;

  task automatic cycle();
    cycle_request = 1'b1;
    wait (cycle_request == 1'b0);
  endtask

  initial begin : cycle_runner
    forever begin
      wait (cycle_request == 1'b1);
      cycle_body();
      cycle_request = 1'b0;
    end
  end

  task automatic cycle_body();
    apply_stimulus();
    #2;
    check_outputs();
    last_int_head  = rename_bus.int_head;
    last_fp_head   = rename_bus.fp_head;
    last_int_avail = int'(rename_bus.int_avail);
    last_int_free  = int'(regcnt_bus.int_free);
    last_fp_free   = int'(regcnt_bus.fp_free);
    last_rc_extra  = int'(rename_bus.rc_extra[0]);
    @(posedge clk);
    model_step();
    #1;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    clear_stimulus();
    apply_stimulus();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
  endtask

  // every tag of the rename and release lanes at any value, no lane valid
  task automatic stale_tags();
    clear_stimulus();
    for (int i = 0; i < WIDTH; i++) begin
      s_inc_fp[i]   = 1'($urandom);
      s_inc_preg[i] = any_tag();
      s_rc_fp[i]    = 1'($urandom);
      s_rc_preg[i]  = any_tag();
      s_rel_fp[i]   = 1'($urandom);
      s_rel_preg[i] = any_tag();
    end
  endtask

  // Power-up reset of n cycles from the flop values drawn at start, with the
  // lanes of an engine whose rename slots are not yet written
  task automatic powerup(int n);
    rst_n = 1'b0;
    stale_tags();
    apply_stimulus();
    repeat (n) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    repeat (16) begin
      stale_tags();
      cycle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  int pass_marks;

  task automatic expect_value(string what, int got, int want);
    if (got != want) fail($sformatf("%s is %0d, expected %0d", what, got, want));
    else pass_marks++;
  endtask

  // allocate n integer registers to thread 0 and return them
  task automatic take_int(int n, output int taken[$]);
    clear_stimulus();
    taken.delete();
    for (int i = 0; i < n; i++) begin
      s_alloc_valid[i] = 1'b1;
      taken.push_back(fifo[0][i]);
    end
    cycle();
  endtask

  task automatic read_count(int f, int r, output int value);
    clear_stimulus();
    s_rc_fp[0]   = f[0];
    s_rc_preg[0] = r;
    cycle();
    value = last_rc_extra;
  endtask

  task automatic directed();
    int regs[$];
    int more[$];
    int value;
    int free_before;

    // no allocation since reset: p1 upwards at the heads
    clear_stimulus();
    cycle();
    for (int i = 0; i < WIDTH; i++) begin
      expect_value($sformatf("int_head[%0d] after reset", i), int'(last_int_head[i]), i + 1);
      expect_value($sformatf("fp_head[%0d] after reset", i), int'(last_fp_head[i]), i + 1);
    end
    expect_value("int_free after reset", last_int_free, INT_PREGS - 1);
    expect_value("fp_free after reset", last_fp_free, FP_PREGS - 1);

    // a set and an increment of one register in one cycle
    clear_stimulus();
    s_alloc_valid[0] = 1'b1;
    s_inc_valid[3]   = 1'b1;
    s_inc_preg[3]    = fifo[0][0];
    regs.delete();
    regs.push_back(fifo[0][0]);
    cycle();
    read_count(0, regs[0], value);
    expect_value("extra references after set and increment", value, 1);

    // three releases of one register in one cycle, one push
    clear_stimulus();
    s_inc_valid[0] = 1'b1;
    s_inc_preg[0]  = regs[0];
    cycle();
    read_count(0, regs[0], value);
    expect_value("extra references before triple release", value, 2);
    free_before = fifo[0].size();
    clear_stimulus();
    for (int i = 1; i < 4; i++) begin
      s_rel_valid[i] = 1'b1;
      s_rel_preg[i]  = regs[0];
    end
    cycle();
    clear_stimulus();
    cycle();
    clear_stimulus();
    cycle();
    expect_value("free count after one push", last_int_free, free_before + 1);

    // an increment and releases of one register in one cycle
    take_int(2, regs);
    clear_stimulus();
    s_inc_valid[0] = 1'b1;
    s_inc_preg[0]  = regs[0];
    s_inc_valid[1] = 1'b1;
    s_inc_preg[1]  = regs[0];
    cycle();
    clear_stimulus();
    s_inc_valid[WIDTH-1] = 1'b1;
    s_inc_preg[WIDTH-1] = regs[0];
    s_rel_valid[0] = 1'b1;
    s_rel_preg[0] = regs[0];
    s_rel_valid[2] = 1'b1;
    s_rel_preg[2] = regs[0];
    cycle();
    read_count(0, regs[0], value);
    expect_value("extra references after increment and two releases", value, 1);

    // two registers reach zero in one cycle, pushed in lane order
    clear_stimulus();
    s_rel_valid[WIDTH-1] = 1'b1;
    s_rel_preg[WIDTH-1]  = regs[0];
    s_rel_valid[1]       = 1'b1;
    s_rel_preg[1]        = regs[1];
    s_rel_valid[2]       = 1'b1;
    s_rel_preg[2]        = regs[0];
    s_rel_valid[0]       = 1'b1;
    s_rel_preg[0]        = 0;
    cycle();
    clear_stimulus();
    cycle();
    expect_value("second last free register", fifo[0][fifo[0].size()-2], regs[1]);
    expect_value("last free register", fifo[0][fifo[0].size()-1], regs[0]);

    // p0 is never counted or pushed
    clear_stimulus();
    s_inc_valid[0] = 1'b1;
    s_inc_preg[0]  = 0;
    s_rel_valid[1] = 1'b1;
    s_rel_preg[1]  = 0;
    s_rel_valid[2] = 1'b1;
    s_rel_preg[2]  = 0;
    s_rel_fp[2]    = 1'b1;
    cycle();
    read_count(0, 0, value);
    expect_value("extra references of p0", value, 0);
    clear_stimulus();
    cycle();

    // drain the integer list to empty and refill it
    while (fifo[0].size() > 0) begin
      take_int(min_int(fifo[0].size(), WIDTH), more);
    end
    clear_stimulus();
    cycle();
    expect_value("int_avail when empty", last_int_avail, 0);
    for (int r = 1; r < INT_PREGS; r += WIDTH) begin
      clear_stimulus();
      for (int i = 0; i < WIDTH; i++) begin
        if (r + i < INT_PREGS && count[0][r+i] == 1) begin
          s_rel_valid[i] = 1'b1;
          s_rel_preg[i]  = r + i;
        end
      end
      cycle();
    end
    clear_stimulus();
    cycle();
    cycle();
  endtask

  // A thread going offline returns its 63 committed mappings, six lanes a
  // cycle, while another thread keeps allocating. Some mappings are moved
  // registers shared with a second mapping, and some are still p0.
  task automatic directed_offline();
    int mapping[FILES][$];
    int shared[FILES][$];
    int distinct[FILES];
    int free_start[FILES];
    int other_occ[FILES];
    int other_taken[FILES];

    // committed mappings of thread 2: x1-x31 and f0-f31
    for (int f = 0; f < FILES; f++) begin
      int wanted;
      wanted = (f == 0) ? NUM_AREGS - 1 : NUM_AREGS;
      distinct[f] = 0;
      while (mapping[f].size() < wanted) begin
        int n;
        int k;
        n = min_int(WIDTH, wanted - mapping[f].size());
        k = 0;
        clear_stimulus();
        for (int i = 0; i < n && mapping[f].size() < wanted; i++) begin
          int r;
          // every seventh mapping is left at p0, and every fifth register
          // is also the target of a move
          if (mapping[f].size() % 7 == 6) begin
            mapping[f].push_back(0);
            continue;
          end
          r = fifo[f][k];
          k++;
          s_alloc_valid[i] = 1'b1;
          s_alloc_fp[i]    = f[0];
          s_alloc_tid[i]   = 2 % NUM_THREADS;
          mapping[f].push_back(r);
          distinct[f]++;
          if (distinct[f] % 5 == 0 && mapping[f].size() < wanted) begin
            s_inc_valid[i] = 1'b1;
            s_inc_fp[i]    = f[0];
            s_inc_preg[i]  = r;
            mapping[f].push_back(r);
            shared[f].push_back(r);
          end
        end
        cycle();
      end
    end
    clear_stimulus();
    cycle();
    expect_value("shared integer registers", int'(shared[0].size() > 0), 1);
    expect_value("shared FP registers", int'(shared[1].size() > 0), 1);
    for (int f = 0; f < FILES; f++) begin
      foreach (shared[f][k]) begin
        expect_value($sformatf("count of shared file %0d p%0d", f, shared[f][k]),
                     count[f][shared[f][k]], 2);
      end
    end

    // the release walk, with thread 1 allocating integer registers throughout
    for (int f = 0; f < FILES; f++) begin
      free_start[f]  = fifo[f].size();
      other_occ[f]   = occ[f][1%NUM_THREADS];
      other_taken[f] = 0;
    end
    while (mapping[0].size() + mapping[1].size() > 0) begin
      clear_stimulus();
      for (int i = 0; i < WIDTH; i++) begin
        int f;
        f = (mapping[0].size() > 0) ? 0 : 1;
        if (mapping[f].size() == 0) break;
        s_rel_valid[i] = 1'b1;
        s_rel_fp[i]    = f[0];
        s_rel_preg[i]  = mapping[f].pop_front();
      end
      if (fifo[0].size() >= 2) begin
        s_alloc_valid[0] = 1'b1;
        s_alloc_tid[0]   = 1 % NUM_THREADS;
        s_alloc_valid[1] = 1'b1;
        s_alloc_tid[1]   = 1 % NUM_THREADS;
        other_taken[0] += 2;
      end
      cycle();
    end
    clear_stimulus();
    cycle();
    cycle();
    for (int f = 0; f < FILES; f++) begin
      expect_value($sformatf("file %0d registers back after offline", f),
                   fifo[f].size() - free_start[f] + other_taken[f], distinct[f]);
      expect_value($sformatf("file %0d occupancy of the other thread", f), occ[f][1%NUM_THREADS],
                   other_occ[f] + other_taken[f]);
    end
    expect_value("int_free after offline", last_int_free, fifo[0].size());
    expect_value("fp_free after offline", last_fp_free, fifo[1].size());
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int          cycles;
  int          reset_cycles;

  initial begin
    pregs[0] = INT_PREGS;
    pregs[1] = FP_PREGS;
    errors = 0;
    checks = 0;
    pass_marks = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'd1234;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 0;
    seen_empty = 0;
    seen_full = 0;
    seen_multi_release = 0;
    seen_set_inc = 0;
    seen_two_pushes = 0;
    void'($urandom(seed));
    clear_stimulus();
    for (int f = 0; f < FILES; f++) begin
      count[f] = new[pregs[f]];
      work[f]  = new[pregs[f]];
      seton[f] = new[pregs[f]];
    end

    if (reset_cycles > 0) powerup(reset_cycles);
    else do_reset();
    directed();
    directed_offline();

    // random traffic in phases that drain, hold and fill the lists
    for (int c = 0; c < cycles; c++) begin
      if (c % PHASE_LEN == 0) begin
        case ($urandom % 4)
          0: begin
            p_alloc = 90;
            p_inc   = 20;
            p_rel   = 10;
            p_occ   = 30;
          end
          1: begin
            p_alloc = 20;
            p_inc   = 10;
            p_rel   = 90;
            p_occ   = 60;
          end
          2: begin
            p_alloc = 50;
            p_inc   = 40;
            p_rel   = 55;
            p_occ   = 40;
          end
          default: begin
            p_alloc = 70;
            p_inc   = 60;
            p_rel   = 70;
            p_occ   = 50;
          end
        endcase
      end
      if (c == cycles / 2) begin
        // reset in mid-traffic, then traffic from the first cycle after it
        do_reset();
      end
      random_stimulus();
      cycle();
    end

    $display("tb_freelist: seed %0d, reset %0d cycles, %0d cycles checked, %0d directed checks, %0d errors",
             seed, (reset_cycles > 0) ? reset_cycles : 3, checks, pass_marks, errors);
    $display(
        "tb_freelist: cycles with an empty list %0d, full list %0d, multiple releases %0d, set with increment %0d, two pushes %0d",
        seen_empty, seen_full, seen_multi_release, seen_set_inc, seen_two_pushes);
    if (seen_empty == 0 || seen_full == 0 || seen_multi_release == 0 || seen_set_inc == 0 ||
        seen_two_pushes == 0) begin
      fail("random traffic missed a required case");
    end
    if (errors != 0) $fatal(1, "tb_freelist FAILED");
    $display("tb_freelist PASSED");
    $finish;
  end

endmodule
