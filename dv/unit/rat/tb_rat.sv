// =============================================================================
// tb_rat.sv : rename unit testbench against an in-order model
// =============================================================================

module tb_rat;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int RC_MAX = 7;
  localparam int FILES = 2;
  localparam int ENTRIES = MAP_ENTRIES;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  sf_ts_if ts_bus ();
  sf_rename_if rename_bus ();
  sf_ckpt_if ckpt_bus ();
  sf_recov_if recov_bus ();
  sf_kill_if kill_bus ();
  sf_ctl_if ctl_bus ();
  sf_rn_if rn_bus ();

  sf_rat u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .ts    (ts_bus.dst),
      .rename(rename_bus.rat),
      .ckpt  (ckpt_bus.rat),
      .recov (recov_bus.rat),
      .kill  (kill_bus.dst),
      .ctl   (ctl_bus.unit),
      .rn    (rn_bus.ds)
  );

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  int errors;
  int directed_checks;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("%0t ERROR %s", $time, what);
  endtask

  task automatic expect_int(string what, int got, int want);
    directed_checks++;
    if (got != want) fail($sformatf("%s is %0d, expected %0d", what, got, want));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus of one cycle
  // ---------------------------------------------------------------------------
  logic  [      WIDTH-1:0] st_valid;
  int                      st_tid      [      WIDTH];
  int                      st_seq      [      WIDTH];
  uop_t                    st_uop      [      WIDTH];
  logic  [      WIDTH-1:0] st_ckpt;
  logic  [NUM_THREADS-1:0] st_kill;
  int                      st_kill_seq [NUM_THREADS];
  logic                    st_rs;
  int                      st_rs_tid;
  int                      st_rs_map   [    ENTRIES];
  logic  [      WIDTH-1:0] st_undo;
  int                      st_undo_tid;
  areg_t                   st_undo_areg[      WIDTH];
  int                      st_undo_preg[      WIDTH];
  logic  [NUM_THREADS-1:0] st_init;

  function automatic areg_t areg(logic fp, int idx);
    areg_t a;
    a.valid = 1'b1;
    a.fp    = fp;
    a.idx   = AREG_W'(idx);
    return a;
  endfunction

  function automatic uop_t nop_uop();
    uop_t u;
    u     = '0;
    u.cls = OC_ALU;
    return u;
  endfunction

  task automatic clear_stimulus();
    st_valid    = '0;
    st_ckpt     = '0;
    st_kill     = '0;
    st_rs       = 1'b0;
    st_undo     = '0;
    st_init     = '0;
    st_rs_tid   = 0;
    st_undo_tid = 0;
    for (int i = 0; i < WIDTH; i++) begin
      st_tid[i]       = 0;
      st_seq[i]       = 0;
      st_uop[i]       = nop_uop();
      st_undo_areg[i] = '0;
      st_undo_preg[i] = 0;
    end
    for (int t = 0; t < NUM_THREADS; t++) st_kill_seq[t] = 0;
    for (int e = 0; e < ENTRIES; e++) st_rs_map[e] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Free list stand-in
  // ---------------------------------------------------------------------------
  // Heads walk round each file, and counts are whatever the test chooses, so
  // a count of seven can be placed on any register.
  int head_ptr[FILES];
  int pregs   [FILES];
  int rc_env  [FILES] [];

  function automatic int head_of(int f, int i);
    return 1 + (head_ptr[f] + i) % (pregs[f] - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // The model renames the ops of RN2 one at a time in slot order against a
  // copy of the tables, so the bypasses of the design are not copied here.
  int               mmap        [NUM_THREADS] [ENTRIES];
  logic [WIDTH-1:0] m_valid;
  int               m_tid       [      WIDTH];
  int               m_seq       [      WIDTH];
  uop_t             m_uop       [      WIDTH];
  logic [WIDTH-1:0] m_ckpt;
  int               m_ckpt_id   [      WIDTH];

  // results for the RN2 cycle
  logic [WIDTH-1:0] e_live;
  logic [WIDTH-1:0] e_alloc;
  logic [WIDTH-1:0] e_alloc_fp;
  logic [WIDTH-1:0] e_inc;
  int               e_inc_preg  [      WIDTH];
  logic [WIDTH-1:0] e_rc_check;
  int               e_rc_preg   [      WIDTH];
  logic [WIDTH-1:0] e_elim;
  logic [WIDTH-1:0] e_zero;
  logic [WIDTH-1:0] e_writes;
  int               e_src       [      WIDTH] [      3];
  int               e_dst       [      WIDTH];
  int               e_old       [      WIDTH];
  int               e_snaps;
  int               e_snap_port [      WIDTH];
  logic [      1:0] e_snap_live;
  int               e_snap_slot [          2];
  int               e_snap_map  [          2] [ENTRIES];
  int               work        [NUM_THREADS] [ENTRIES];
  int               e_n_alloc   [      FILES];

  // expected DS outputs, carried into the next cycle
  logic [WIDTH-1:0] x_valid;
  int               x_tid       [      WIDTH];
  int               x_seq       [      WIDTH];
  uop_t             x_uop       [      WIDTH];
  int               x_src       [      WIDTH] [      3];
  logic [WIDTH-1:0] x_writes;
  int               x_dst       [      WIDTH];
  int               x_old       [      WIDTH];
  logic [WIDTH-1:0] x_alloc;
  logic [WIDTH-1:0] x_elim;
  logic [WIDTH-1:0] x_zero;
  logic [WIDTH-1:0] x_inc;
  int               x_inc_preg  [      WIDTH];
  logic [WIDTH-1:0] x_inc_fp;
  logic [      1:0] x_snap_live;
  int               x_snap_tid  [          2];
  int               x_snap_seq  [          2];
  int               x_snap_id   [          2];
  int               x_snap_map  [          2] [ENTRIES];

  function automatic int entry_of(areg_t a);
    return (a.fp ? 32 : 0) + int'(a.idx);
  endfunction

  function automatic logic hit(logic [NUM_THREADS-1:0] kv, int kseq[NUM_THREADS], int tid, int seq);
    return kv[tid] && seq_at_or_after(seq_t'(seq), seq_t'(kseq[tid]));
  endfunction

  task automatic model_reset();
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < ENTRIES; e++) mmap[t][e] = 0;
    end
    m_valid     = '0;
    x_valid     = '0;
    x_inc       = '0;
    x_snap_live = '0;
  endtask

  // traffic seen, so that a run that never reached a case fails
  int wrote_cycle        [NUM_THREADS][ENTRIES];
  int seen_elim;
  int seen_elim_p0;
  int seen_count_full;
  int seen_move_of_move;
  int seen_move_of_new;
  int seen_group_source;
  int seen_ahead_source;
  int seen_snap_older;
  int seen_kill_rn1;
  int seen_kill_rn2;
  int seen_snap_dropped;
  int seen_full_by_ahead;
  int seen_undo_same;
  int seen_restore;
  int seen_init;

  // Rename the RN2 group in slot order.
  task automatic model_rn2();
    int   prod     [NUM_THREADS] [ENTRIES];
    logic prod_move[      WIDTH];
    int   incs     [int];

    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        work[t][e] = mmap[t][e];
        prod[t][e] = -1;
      end
    end
    e_n_alloc[0] = 0;
    e_n_alloc[1] = 0;
    e_snaps      = 0;
    e_snap_live  = '0;

    // increments of the group ahead are not in the counts yet
    for (int m = 0; m < WIDTH; m++) begin
      if (x_inc[m]) begin
        int key;
        key       = (x_inc_fp[m] ? 1024 : 0) + x_inc_preg[m];
        incs[key] = (incs.exists(key) ? incs[key] : 0) + 1;
      end
    end

    for (int j = 0; j < WIDTH; j++) begin
      uop_t u;
      int   t;
      int   de;
      logic move;
      u             = m_uop[j];
      t             = m_tid[j];
      e_live[j]     = m_valid[j] && !hit(st_kill, st_kill_seq, m_tid[j], m_seq[j]);
      e_alloc[j]    = 1'b0;
      e_alloc_fp[j] = 1'b0;
      e_inc[j]      = 1'b0;
      e_rc_check[j] = 1'b0;
      e_elim[j]     = 1'b0;
      e_zero[j]     = 1'b0;
      e_writes[j]   = 1'b0;
      e_dst[j]      = 0;
      e_old[j]      = 0;
      prod_move[j]  = 1'b0;
      for (int s = 0; s < 3; s++) e_src[j][s] = 0;
      // every marked branch takes a port, and a killed one leaves it empty
      e_snap_port[j] = -1;
      if (m_ckpt[j] && e_snaps < 2) begin
        e_snap_port[j]       = e_snaps;
        e_snap_slot[e_snaps] = j;
        e_snaps++;
      end
      if (m_valid[j] && !e_live[j]) seen_kill_rn2++;
      if (!e_live[j]) continue;

      begin
        areg_t srcs[3];
        srcs[0] = u.src1;
        srcs[1] = u.src2;
        srcs[2] = u.src3;
        for (int s = 0; s < 3; s++) begin
          if (srcs[s].valid && entry_of(srcs[s]) != 0) begin
            if (prod[t][entry_of(srcs[s])] >= 0) seen_group_source++;
            else if (wrote_cycle[t][entry_of(srcs[s])] == cyc - 1) seen_ahead_source++;
          end
        end
      end

      if (u.src1.valid) e_src[j][0] = work[t][entry_of(u.src1)];
      if (u.src2.valid) e_src[j][1] = work[t][entry_of(u.src2)];
      if (u.src3.valid) e_src[j][2] = work[t][entry_of(u.src3)];

      e_writes[j] = uop_writes_int(u) || uop_writes_fp(u);
      de          = entry_of(u.dst);
      if (e_writes[j]) e_old[j] = work[t][de];
      e_zero[j] = uop_is_zero_idiom(u);
      move      = uop_is_move(u) && e_writes[j];

      // elimination rule
      if (move) begin
        int e1;
        int pk;
        int key;
        e1  = entry_of(u.src1);
        pk  = prod[t][e1];
        key = (u.dst.fp ? 1024 : 0) + e_src[j][0];
        if (pk >= 0 && prod_move[pk]) begin
          e_elim[j] = 1'b0;
          seen_move_of_move++;
        end else if (e_src[j][0] == 0) begin
          e_elim[j] = 1'b1;
          seen_elim_p0++;
        end else if (pk >= 0) begin
          e_elim[j] = 1'b1;
          e_inc[j]  = 1'b1;
          seen_move_of_new++;
        end else begin
          int have;
          have          = incs.exists(key) ? incs[key] : 0;
          e_rc_check[j] = 1'b1;
          e_rc_preg[j]  = e_src[j][0];
          if (rc_env[u.dst.fp?1 : 0][e_src[j][0]] + have + 1 <= RC_MAX) begin
            e_elim[j] = 1'b1;
            e_inc[j]  = 1'b1;
            seen_elim++;
          end else begin
            int ahead;
            ahead = 0;
            for (int m = 0; m < WIDTH; m++) begin
              if (x_inc[m] && (x_inc_fp[m] ? 1024 : 0) + x_inc_preg[m] == key) ahead++;
            end
            if (rc_env[u.dst.fp?1 : 0][e_src[j][0]] + have - ahead + 1 <= RC_MAX) begin
              seen_full_by_ahead++;
            end
            seen_count_full++;
          end
        end
        if (e_inc[j]) begin
          incs[key]     = (incs.exists(key) ? incs[key] : 0) + 1;
          e_inc_preg[j] = e_src[j][0];
        end
      end

      if (e_zero[j]) begin
        e_dst[j] = 0;
      end else if (e_elim[j]) begin
        e_dst[j] = e_src[j][0];
      end else if (e_writes[j]) begin
        int f;
        f             = u.dst.fp ? 1 : 0;
        e_alloc[j]    = 1'b1;
        e_alloc_fp[j] = u.dst.fp;
        e_dst[j]      = head_of(f, e_n_alloc[f]);
        e_n_alloc[f]++;
      end

      if (e_writes[j]) begin
        work[t][de]  = e_dst[j];
        prod[t][de]  = j;
        prod_move[j] = move;
      end

      if (e_snap_port[j] >= 0) begin
        for (int m = 0; m < j; m++) begin
          if (e_live[m] && e_writes[m] && m_tid[m] == t) begin
            seen_snap_older++;
            break;
          end
        end
        e_snap_live[e_snap_port[j]] = 1'b1;
        for (int e = 0; e < ENTRIES; e++) e_snap_map[e_snap_port[j]][e] = work[t][e];
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Comparisons
  // ---------------------------------------------------------------------------
  int cyc;

  task automatic check_rn2();
    for (int j = 0; j < WIDTH; j++) begin
      if (rename_bus.alloc_valid[j] !== e_alloc[j]) begin
        fail($sformatf(
             "cycle %0d slot %0d alloc_valid %0b expected %0b",
             cyc,
             j,
             rename_bus.alloc_valid[j],
             e_alloc[j]
             ));
      end else if (e_alloc[j]) begin
        if (rename_bus.alloc_fp[j] !== e_alloc_fp[j])
          fail($sformatf("cycle %0d slot %0d alloc_fp", cyc, j));
        if (int'(rename_bus.alloc_tid[j]) != m_tid[j])
          fail($sformatf("cycle %0d slot %0d alloc_tid", cyc, j));
      end
      if (e_rc_check[j] && (int'(rename_bus.rc_tag[j].preg) != e_rc_preg[j] ||
                            rename_bus.rc_tag[j].fp !== m_uop[j].src1.fp)) begin
        fail($sformatf(
             "cycle %0d slot %0d rc_tag p%0d expected p%0d",
             cyc,
             j,
             rename_bus.rc_tag[j].preg,
             e_rc_preg[j]
             ));
      end
    end

  endtask

  function automatic logic src_ok(psrc_t got, areg_t a, int preg);
    if (!a.valid) return !got.valid;
    return got.valid && got.tag.fp == a.fp && int'(got.tag.preg) == preg;
  endfunction

  // snapshots of the group renamed last cycle, which leave from a register
  task automatic check_snap();
    for (int p = 0; p < 2; p++) begin
      logic want;
      want = x_snap_live[p];
      if (ckpt_bus.snap_valid[p] !== want) begin
        fail($sformatf(
             "cycle %0d snap_valid[%0d] %0b expected %0b", cyc, p, ckpt_bus.snap_valid[p], want));
      end else if (want) begin
        if (int'(ckpt_bus.snap_tid[p]) != x_snap_tid[p] ||
            int'(ckpt_bus.snap_seq[p]) != x_snap_seq[p] || int'(ckpt_bus.snap_id[p]) != x_snap_id[p])
          fail($sformatf("cycle %0d snapshot %0d names the wrong branch", cyc, p));
        if (ckpt_bus.snap_map[p][0] != '0)
          fail($sformatf("cycle %0d snapshot %0d entry 0 not p0", cyc, p));
        for (int e = 1; e < ENTRIES; e++) begin
          if (int'(ckpt_bus.snap_map[p][e]) != x_snap_map[p][e]) begin
            fail($sformatf(
                 "cycle %0d snapshot %0d entry %0d p%0d expected p%0d",
                 cyc,
                 p,
                 e,
                 ckpt_bus.snap_map[p][e],
                 x_snap_map[p][e]
                 ));
            break;
          end
        end
      end
    end
  endtask

  task automatic check_ds();
    // increments leave for the free list in DS, killed or not
    for (int j = 0; j < WIDTH; j++) begin
      if (rename_bus.inc_valid[j] !== x_inc[j]) begin
        fail($sformatf(
             "cycle %0d slot %0d inc_valid %0b expected %0b",
             cyc,
             j,
             rename_bus.inc_valid[j],
             x_inc[j]
             ));
      end else if (x_inc[j]) begin
        if (int'(rename_bus.inc_tag[j].preg) != x_inc_preg[j] ||
            rename_bus.inc_tag[j].fp !== x_inc_fp[j])
          fail($sformatf(
               "cycle %0d slot %0d inc_tag p%0d expected p%0d",
               cyc,
               j,
               rename_bus.inc_tag[j].preg,
               x_inc_preg[j]
               ));
      end
    end
    for (int j = 0; j < WIDTH; j++) begin
      if (rn_bus.valid[j] !== x_valid[j]) begin
        fail($sformatf(
             "cycle %0d DS slot %0d valid %0b expected %0b", cyc, j, rn_bus.valid[j], x_valid[j]));
        continue;
      end
      if (!x_valid[j]) continue;
      if (int'(rn_bus.tid[j]) != x_tid[j] || int'(rn_bus.seq[j]) != x_seq[j] ||
          rn_bus.uop[j] != x_uop[j])
        fail($sformatf("cycle %0d DS slot %0d carries the wrong op", cyc, j));
      if (!src_ok(rn_bus.src1[j], x_uop[j].src1, x_src[j][0]))
        fail($sformatf(
             "cycle %0d DS slot %0d src1 p%0d expected p%0d",
             cyc,
             j,
             rn_bus.src1[j].tag.preg,
             x_src[j][0]
             ));
      if (!src_ok(rn_bus.src2[j], x_uop[j].src2, x_src[j][1]))
        fail($sformatf(
             "cycle %0d DS slot %0d src2 p%0d expected p%0d",
             cyc,
             j,
             rn_bus.src2[j].tag.preg,
             x_src[j][1]
             ));
      if (!src_ok(rn_bus.src3[j], x_uop[j].src3, x_src[j][2]))
        fail($sformatf(
             "cycle %0d DS slot %0d src3 p%0d expected p%0d",
             cyc,
             j,
             rn_bus.src3[j].tag.preg,
             x_src[j][2]
             ));
      if (rn_bus.dst[j].valid !== x_writes[j])
        fail($sformatf("cycle %0d DS slot %0d dst valid", cyc, j));
      else if (x_writes[j] && (int'(rn_bus.dst[j].tag.preg) != x_dst[j] ||
                               rn_bus.dst[j].tag.fp !== x_uop[j].dst.fp))
        fail(
            $sformatf(
            "cycle %0d DS slot %0d dst p%0d expected p%0d", cyc, j, rn_bus.dst[j].tag.preg, x_dst[j]
            ));
      if (int'(rn_bus.old[j]) != x_old[j])
        fail($sformatf(
             "cycle %0d DS slot %0d old p%0d expected p%0d", cyc, j, rn_bus.old[j], x_old[j]));
      if (rn_bus.alloc[j] !== x_alloc[j] || rn_bus.elim[j] !== x_elim[j] ||
          rn_bus.zero[j] !== x_zero[j])
        fail($sformatf(
             "cycle %0d DS slot %0d flags alloc %0b elim %0b zero %0b expected %0b %0b %0b",
             cyc,
             j,
             rn_bus.alloc[j],
             rn_bus.elim[j],
             rn_bus.zero[j],
             x_alloc[j],
             x_elim[j],
             x_zero[j]
             ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model commit at the clock edge
  // ---------------------------------------------------------------------------
  task automatic model_commit();
    // DS outputs of the group just renamed
    for (int j = 0; j < WIDTH; j++) begin
      x_valid[j]  = e_live[j];
      x_tid[j]    = m_tid[j];
      x_seq[j]    = m_seq[j];
      x_uop[j]    = m_uop[j];
      x_writes[j] = e_writes[j];
      x_dst[j]    = e_dst[j];
      x_old[j]    = e_old[j];
      x_alloc[j]  = e_alloc[j];
      x_elim[j]   = e_elim[j];
      x_zero[j]   = e_zero[j];
      for (int s = 0; s < 3; s++) x_src[j][s] = e_src[j][s];
    end
    // free list stand-in: last cycle's increments land now
    for (int j = 0; j < WIDTH; j++) begin
      if (x_inc[j]) begin
        int f;
        f = x_inc_fp[j] ? 1 : 0;
        rc_env[f][x_inc_preg[j]]++;
        if (rc_env[f][x_inc_preg[j]] > RC_MAX)
          fail($sformatf("model count of p%0d wrapped", x_inc_preg[j]));
      end
    end
    for (int j = 0; j < WIDTH; j++) begin
      x_inc[j]      = e_inc[j];
      x_inc_preg[j] = e_inc_preg[j];
      x_inc_fp[j]   = m_uop[j].dst.fp;
    end
    x_snap_live = e_snap_live;
    if (e_snaps == 2 && !e_snap_live[0] && e_snap_live[1]) seen_snap_dropped++;
    for (int p = 0; p < 2; p++) begin
      if (e_snap_live[p]) begin
        x_snap_tid[p] = m_tid[e_snap_slot[p]];
        x_snap_seq[p] = m_seq[e_snap_slot[p]];
        x_snap_id[p]  = m_ckpt_id[e_snap_slot[p]];
        for (int e = 0; e < ENTRIES; e++) x_snap_map[p][e] = e_snap_map[p][e];
      end
    end

    // tables: rename, then undo lanes in order, then restore, then init
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < ENTRIES; e++) mmap[t][e] = work[t][e];
    end
    for (int j = 0; j < WIDTH; j++) begin
      if (e_live[j] && e_writes[j]) wrote_cycle[m_tid[j]][entry_of(m_uop[j].dst)] = cyc;
      if (st_valid[j] && hit(st_kill, st_kill_seq, st_tid[j], st_seq[j])) seen_kill_rn1++;
      for (int l = 0; l < j; l++) begin
        if (st_undo[j] && st_undo[l] && st_undo_areg[j] == st_undo_areg[l]) seen_undo_same++;
      end
    end
    if (st_rs) seen_restore++;
    if (st_init != '0) seen_init++;
    for (int l = 0; l < WIDTH; l++) begin
      if (st_undo[l] && st_undo_areg[l].valid && entry_of(st_undo_areg[l]) != 0)
        mmap[st_undo_tid][entry_of(st_undo_areg[l])] = st_undo_preg[l];
    end
    if (st_rs) begin
      for (int e = 1; e < ENTRIES; e++) mmap[st_rs_tid][e] = st_rs_map[e];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (st_init[t]) begin
        for (int e = 0; e < ENTRIES; e++) mmap[t][e] = 0;
      end
    end

    // free list stand-in: sets land at once
    for (int j = 0; j < WIDTH; j++) begin
      if (e_alloc[j]) rc_env[e_alloc_fp[j]?1 : 0][e_dst[j]] = 1;
    end
    for (int f = 0; f < FILES; f++) head_ptr[f] = (head_ptr[f] + e_n_alloc[f]) % (pregs[f] - 1);

    // RN1 to RN2, without the ops killed in RN1
    for (int j = 0; j < WIDTH; j++) begin
      m_valid[j]   = st_valid[j] && !hit(st_kill, st_kill_seq, st_tid[j], st_seq[j]);
      m_tid[j]     = st_tid[j];
      m_seq[j]     = st_seq[j];
      m_uop[j]     = st_uop[j];
      m_ckpt[j]    = st_ckpt[j] && m_valid[j];
      m_ckpt_id[j] = int'($urandom % CKPTS);
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  task automatic drive();
    for (int i = 0; i < WIDTH; i++) begin
      ts_bus.valid[i]         = st_valid[i];
      ts_bus.tid[i]           = tid_t'(st_tid[i]);
      ts_bus.seq[i]           = seq_t'(st_seq[i]);
      ts_bus.uop[i]           = st_uop[i];
      ts_bus.ckpt[i]          = st_ckpt[i];
      ts_bus.queue[i]         = '0;
      ts_bus.port[i]          = '0;
      rename_bus.int_head[i]  = preg_t'(head_of(0, i));
      rename_bus.fp_head[i]   = preg_t'(head_of(1, i));
      ckpt_bus.rn2_valid[i]   = m_ckpt[i];
      ckpt_bus.rn2_id[i]      = ckpt_id_t'(m_ckpt_id[i]);
      recov_bus.undo_valid[i] = st_undo[i];
      recov_bus.undo_areg[i]  = st_undo_areg[i];
      recov_bus.undo_preg[i]  = preg_t'(st_undo_preg[i]);
    end
    rename_bus.int_avail = (SLOT_W + 1)'(WIDTH);
    rename_bus.fp_avail  = (SLOT_W + 1)'(WIDTH);
    recov_bus.undo_tid   = tid_t'(st_undo_tid);
    for (int t = 0; t < NUM_THREADS; t++) begin
      kill_bus.valid[t] = st_kill[t];
      kill_bus.seq[t]   = seq_t'(st_kill_seq[t]);
    end
    ckpt_bus.rs_valid = st_rs;
    ckpt_bus.rs_tid   = tid_t'(st_rs_tid);
    for (int e = 0; e < ENTRIES; e++) ckpt_bus.rs_map[e] = preg_t'(st_rs_map[e]);
    ctl_bus.init = st_init;
  endtask

  // RN2 outputs of the last cycle, for directed checks
  int                           last_allocs;
  logic  [1:0]                  last_snap_valid;
  preg_t [1:0][MAP_ENTRIES-1:0] last_snap_map;

  // One process runs every cycle, so the model and checks are built once
  // rather than at every call site.
  logic                         cycle_request = 1'b0;

  task automatic run_cycle();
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

  // Called one time unit after a rising edge with the stimulus filled in.
  task automatic cycle_body();
    check_ds();
    check_snap();
    drive();
    #1;
    // counts are read for tags that come from registers only
    for (int i = 0; i < WIDTH; i++) begin
      int f;
      f = rename_bus.rc_tag[i].fp ? 1 : 0;
      rename_bus.rc_extra[i] = (rc_env[f][rename_bus.rc_tag[i].preg%pregs[f]] > 0) ?
          3'(rc_env[f][rename_bus.rc_tag[i].preg%pregs[f]] - 1) : '0;
    end
    #1;
    model_rn2();
    check_rn2();
    last_allocs = $countones(rename_bus.alloc_valid);
    @(posedge clk);
    model_commit();
    cyc++;
    #1;
    last_snap_valid = ckpt_bus.snap_valid;
    last_snap_map   = ckpt_bus.snap_map;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    clear_stimulus();
    drive();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  int next_seq[NUM_THREADS];
  int blocked [NUM_THREADS];

  function automatic int pick_idx(logic fp);
    int r;
    r = int'($urandom % 16);
    if (r < 12) return fp ? int'($urandom % 6) : int'($urandom % 8);
    return int'($urandom % 32);
  endfunction

  function automatic uop_t random_uop(output logic branch);
    uop_t u;
    int   kind;
    u      = '0;
    branch = 1'b0;
    kind   = int'($urandom % 100);
    u.func = func_t'($urandom % 64);
    u.imm  = ($urandom % 4 == 0) ? '0 : $urandom;
    if (kind < 25) begin
      // integer move
      u.cls     = OC_ALU;
      u.func    = F_ADD;
      u.use_imm = 1'b1;
      u.imm     = '0;
      u.src1    = areg(1'b0, pick_idx(1'b0));
      u.dst     = areg(1'b0, pick_idx(1'b0));
    end else if (kind < 35) begin
      // FP move
      u.cls  = OC_FPU;
      u.func = F_FSGNJ_D;
      u.src1 = areg(1'b1, pick_idx(1'b1));
      u.src2 = u.src1;
      u.dst  = areg(1'b1, pick_idx(1'b1));
    end else if (kind < 43) begin
      // zero idioms
      u.cls  = OC_ALU;
      u.dst  = areg(1'b0, pick_idx(1'b0));
      u.src1 = areg(1'b0, pick_idx(1'b0));
      case ($urandom % 3)
        0: begin
          u.func = F_XOR;
          u.src2 = u.src1;
        end
        1: begin
          u.func = F_SUB;
          u.src2 = u.src1;
        end
        default: begin
          u.func = F_ADD;
          u.use_imm = 1'b1;
          u.imm = '0;
          u.src1.idx = '0;
        end
      endcase
    end else if (kind < 65) begin
      // integer op
      u.cls        = ($urandom % 2 == 0) ? OC_ALU : OC_MUL;
      u.use_imm    = $urandom % 3 == 0;
      u.src1       = areg(1'b0, pick_idx(1'b0));
      u.src2       = areg(1'b0, pick_idx(1'b0));
      u.src2.valid = !u.use_imm;
      u.dst        = areg(1'b0, pick_idx(1'b0));
    end else if (kind < 77) begin
      // FP op with three sources
      u.cls = OC_FPU;
      u.src1 = areg(1'b1, pick_idx(1'b1));
      u.src2 = areg(1'b1, pick_idx(1'b1));
      u.src3 = areg(1'b1, pick_idx(1'b1));
      u.src3.valid = $urandom % 2 == 0;
      u.dst = areg(1'b1, pick_idx(1'b1));
    end else if (kind < 90) begin
      // branches, a JALR with a link register
      u.cls  = OC_BRANCH;
      branch = 1'b1;
      u.src1 = areg(1'b0, pick_idx(1'b0));
      u.src2 = areg(1'b0, pick_idx(1'b0));
      if ($urandom % 3 == 0) begin
        u.func       = F_JALR;
        u.src2.valid = 1'b0;
        u.dst        = areg(1'b0, pick_idx(1'b0));
      end
    end else begin
      // loads and stores, FP loads too
      u.cls  = ($urandom % 2 == 0) ? OC_LOAD : OC_STORE;
      u.src1 = areg(1'b0, pick_idx(1'b0));
      if (u.cls == OC_LOAD) u.dst = areg($urandom % 3 == 0, pick_idx(1'b0));
      else u.src2 = areg($urandom % 3 == 0, pick_idx(1'b0));
    end
    return u;
  endfunction

  function automatic logic rn2_holds(int t);
    for (int j = 0; j < WIDTH; j++) begin
      if (m_valid[j] && m_tid[j] == t) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic random_table_event();
    int t;
    int kind;
    t = int'($urandom % NUM_THREADS);
    if (rn2_holds(t)) return;
    blocked[t] = 1;
    kind = int'($urandom % 6);
    if (kind <= 1 || kind == 5) begin
      // undo lanes aimed at a few registers, so lane order matters
      st_undo_tid = t;
      for (int l = 0; l < WIDTH; l++) begin
        if ($urandom % 4 != 0) begin
          st_undo[l]      = 1'b1;
          st_undo_areg[l] = areg($urandom % 3 == 0, int'($urandom % 4));
          if ($urandom % 10 == 0) st_undo_areg[l].valid = 1'b0;
          st_undo_preg[l] = int'($urandom % pregs[st_undo_areg[l].fp?1 : 0]);
        end
      end
    end
    if (kind >= 2 && kind <= 5) begin
      st_rs     = 1'b1;
      st_rs_tid = t;
      for (int e = 0; e < ENTRIES; e++) st_rs_map[e] = int'($urandom % pregs[e>=32?1 : 0]);
    end
    if (kind == 3 || kind == 4) begin
      int other;
      other = int'($urandom % NUM_THREADS);
      if (kind == 4) other = t;
      if (!rn2_holds(other)) begin
        blocked[other] = 1;
        st_init[other] = 1'b1;
      end
    end
  endtask

  task automatic random_stimulus();
    int marks;
    clear_stimulus();
    for (int t = 0; t < NUM_THREADS; t++) blocked[t] = 0;

    if ($urandom % 16 == 0) random_table_event();

    // kill an op in flight now and then
    if ($urandom % 24 == 0) begin
      int t;
      int j;
      t = int'($urandom % NUM_THREADS);
      j = int'($urandom % WIDTH);
      st_kill[t] = 1'b1;
      if (m_valid[j] && m_tid[j] == t) st_kill_seq[t] = m_seq[j];
      else st_kill_seq[t] = next_seq[t] - int'($urandom % 8);
      st_kill_seq[t] = st_kill_seq[t] & ((1 << SEQ_W) - 1);
    end

    marks = 0;
    for (int i = 0; i < WIDTH; i++) begin
      int   t;
      logic branch;
      if ($urandom % 8 == 0) continue;
      t = int'($urandom % NUM_THREADS);
      if ($urandom % 2 == 0 && i > 0 && st_valid[i-1]) t = st_tid[i-1];
      if (blocked[t] != 0) continue;
      st_valid[i] = 1'b1;
      st_tid[i]   = t;
      st_seq[i]   = next_seq[t];
      next_seq[t] = (next_seq[t] + 1) % (1 << SEQ_W);
      st_uop[i]   = random_uop(branch);
      if (branch && marks < 2 && $urandom % 2 == 0) begin
        st_ckpt[i] = 1'b1;
        marks++;
      end
    end

    // picks after a kill restart at the killed sequence number
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (st_kill[t]) next_seq[t] = st_kill_seq[t];
    end
    // counts now and then pushed to six or seven
    if ($urandom % 2 == 0) begin
      int f;
      int r;
      f = int'($urandom % FILES);
      r = 1 + int'($urandom % (pregs[f] - 1));
      set_count(f, r, 1 + int'($urandom % RC_MAX));
      for (int k = 0; k < 3; k++) begin
        int t;
        int e;
        t = int'($urandom % NUM_THREADS);
        e = 1 + int'($urandom % 8);
        if (mmap[t][e] != 0) set_count(0, mmap[t][e], 5 + int'($urandom % 3));
        e = 32 + int'($urandom % 6);
        if (mmap[t][e] != 0) set_count(1, mmap[t][e], 5 + int'($urandom % 3));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  int dslot;

  task automatic put(int t, uop_t u, logic mark = 1'b0);
    st_valid[dslot] = 1'b1;
    st_tid[dslot]   = t;
    st_seq[dslot]   = next_seq[t];
    st_uop[dslot]   = u;
    st_ckpt[dslot]  = mark;
    next_seq[t]     = (next_seq[t] + 1) % (1 << SEQ_W);
    dslot++;
  endtask

  task automatic begin_group();
    clear_stimulus();
    dslot = 0;
  endtask

  function automatic uop_t op_add(int rd, int rs1, int rs2);
    uop_t u;
    u      = nop_uop();
    u.func = F_ADD;
    u.src1 = areg(1'b0, rs1);
    u.src2 = areg(1'b0, rs2);
    u.dst  = areg(1'b0, rd);
    return u;
  endfunction

  function automatic uop_t op_mv(int rd, int rs);
    uop_t u;
    u         = nop_uop();
    u.func    = F_ADD;
    u.use_imm = 1'b1;
    u.src1    = areg(1'b0, rs);
    u.dst     = areg(1'b0, rd);
    return u;
  endfunction

  function automatic uop_t op_fmv(int fd, int fs);
    uop_t u;
    u      = nop_uop();
    u.cls  = OC_FPU;
    u.func = F_FSGNJ_D;
    u.src1 = areg(1'b1, fs);
    u.src2 = areg(1'b1, fs);
    u.dst  = areg(1'b1, fd);
    return u;
  endfunction

  function automatic uop_t op_branch(int rs1, int rs2);
    uop_t u;
    u      = nop_uop();
    u.cls  = OC_BRANCH;
    u.func = 6'd2;
    u.src1 = areg(1'b0, rs1);
    u.src2 = areg(1'b0, rs2);
    return u;
  endfunction

  function automatic uop_t op_jalr(int rd, int rs1);
    uop_t u;
    u      = op_branch(rs1, 0);
    u.func = F_JALR;
    u.src2 = '0;
    u.dst  = areg(1'b0, rd);
    return u;
  endfunction

  // A count set by the environment leaves room for the increments still on
  // their way from DS, as a real count would.
  task automatic set_count(int f, int r, int value);
    int pending;
    pending = 0;
    for (int m = 0; m < WIDTH; m++) begin
      if (x_inc[m] && (x_inc_fp[m] ? 1 : 0) == f && x_inc_preg[m] == r) pending++;
    end
    rc_env[f][r] = (value + pending > RC_MAX) ? RC_MAX - pending : value;
  endtask

  task automatic idle(int n);
    repeat (n) begin
      clear_stimulus();
      run_cycle();
    end
  endtask

  // run the staged group through RN1 and RN2, leaving it in DS
  task automatic send();
    run_cycle();
    clear_stimulus();
    run_cycle();
  endtask

  task automatic directed_moves();
    int reg3;
    int reg9;
    int elim_on;
    elim_on = MOVE_ELIM ? 1 : 0;

    // x3 and x9 of thread 0 get registers of their own
    begin_group();
    put(0, op_add(3, 1, 2));
    put(0, op_add(9, 1, 2));
    send();
    reg3 = mmap[0][3];
    reg9 = mmap[0][9];
    expect_int("x3 mapped after an add", int'(reg3 != 0), 1);

    // three moves from one register in one group: count 5 leaves room for two
    idle(1);
    rc_env[0][reg3] = 5;
    begin_group();
    put(0, op_mv(4, 3));
    put(0, op_mv(5, 3));
    put(0, op_mv(6, 3));
    send();
    expect_int("first of three moves eliminated", int'(rn_bus.elim[0]), elim_on);
    expect_int("second of three moves eliminated", int'(rn_bus.elim[1]), elim_on);
    expect_int("third of three moves eliminated", int'(rn_bus.elim[2]), 0);
    expect_int("third of three moves allocates", int'(rn_bus.alloc[2]), 1);
    idle(1);
    expect_int("count after the group", rc_env[0][reg3], MOVE_ELIM ? 7 : 5);

    // the same at count 4: all three fit
    rc_env[0][reg9] = 4;
    begin_group();
    put(0, op_mv(10, 9));
    put(0, op_mv(11, 9));
    put(0, op_mv(12, 9));
    send();
    expect_int("three moves eliminated at count 4", int'(rn_bus.elim[2:0]), 7 * elim_on);

    // moves in two groups in flight, the second sees the first's increments
    idle(1);
    rc_env[0][reg9] = 4;
    begin_group();
    put(0, op_mv(13, 9));
    put(0, op_mv(14, 9));
    run_cycle();
    begin_group();
    put(0, op_mv(15, 9));
    put(0, op_mv(16, 9));
    run_cycle();
    expect_int("moves of the first group eliminated", int'(rn_bus.elim[1:0]), 3 * elim_on);
    clear_stimulus();
    run_cycle();
    expect_int("second group, first move eliminated at 6", int'(rn_bus.elim[0]), elim_on);
    expect_int("second group, second move eliminated at 7", int'(rn_bus.elim[1]), 0);
    expect_int("second group, second move allocates", int'(rn_bus.alloc[1]), 1);

    // a move whose count is seven runs as an ordinary op with its own register
    idle(1);
    rc_env[0][reg3] = 7;
    begin_group();
    put(0, op_mv(17, 3));
    send();
    expect_int("move at count 7 eliminated", int'(rn_bus.elim[0]), 0);
    expect_int("move at count 7 allocates", int'(rn_bus.alloc[0]), 1);
    expect_int("move at count 7 gets a new register", int'(rn_bus.dst[0].tag.preg != preg_t'(reg3)),
               1);
    expect_int("move at count 7 reads its source", int'(rn_bus.src1[0].tag.preg), reg3);

    // allocation and increment of one register in one cycle
    begin_group();
    put(1, op_add(7, 1, 2));
    put(1, op_mv(8, 7));
    send();
    expect_int("producer allocates", int'(rn_bus.alloc[0]), 1);
    expect_int("move of a same-group result eliminated", int'(rn_bus.elim[1]), elim_on);
    expect_int("move shares the new register",
               int'(rn_bus.dst[1].tag.preg == rn_bus.dst[0].tag.preg), elim_on);

    // a move of a move in one group runs as an ordinary op
    begin_group();
    put(1, op_mv(20, 7));
    put(1, op_mv(21, 20));
    send();
    expect_int("move of a move eliminated", int'(rn_bus.elim[1]), 0);
    expect_int("move of a move allocates", int'(rn_bus.alloc[1]), 1);

    // moves from registers still at p0
    begin_group();
    put(1, op_fmv(1, 2));
    put(1, op_mv(4, 5));
    send();
    expect_int("FP move from p0 eliminated", int'(rn_bus.elim[0]), elim_on);
    expect_int("integer move from p0 eliminated", int'(rn_bus.elim[1]), elim_on);
    expect_int("FP move from p0 maps to p0", int'(rn_bus.dst[0].tag.preg == '0), elim_on);
  endtask

  task automatic directed_kill();
    int before5;
    int before6;
    int seq_kill;

    // thread 0 group in RN2 and a mixed group in RN1 when the kill comes
    begin_group();
    put(0, op_add(5, 1, 2));
    seq_kill = next_seq[0];
    put(0, op_add(6, 1, 2));
    put(0, op_branch(1, 2), 1'b1);
    put(1, op_add(6, 1, 2));
    before5 = mmap[0][5];
    before6 = mmap[0][6];
    run_cycle();
    begin_group();
    put(0, op_add(7, 1, 2));
    put(1, op_add(8, 1, 2));
    st_kill[0]     = 1'b1;
    st_kill_seq[0] = seq_kill;
    run_cycle();
    expect_int("allocations in the kill cycle", last_allocs, 2);
    expect_int("snapshot of the branch killed in RN2", int'(last_snap_valid), 0);
    expect_int("DS slots after the kill", int'(rn_bus.valid[3:0]), 9);
    expect_int("x6 of thread 0 keeps its mapping", mmap[0][6], before6);
    expect_int("x5 of thread 0 takes its new mapping", int'(mmap[0][5] != before5), 1);
    clear_stimulus();
    run_cycle();
    expect_int("allocations of the group killed in RN1", last_allocs, 1);
    expect_int("killed RN1 op absent from DS", int'(rn_bus.valid[0]), 0);
    expect_int("thread 1 op of the killed cycle reaches DS", int'(rn_bus.valid[1]), 1);
    next_seq[0] = seq_kill;
  endtask

  task automatic directed_snapshots();
    int old1;
    int old6;
    // two branches of thread 0 with older and younger writes around them
    old1 = mmap[0][1];
    old6 = mmap[0][6];
    begin_group();
    put(0, op_add(5, 1, 2));
    put(0, op_branch(5, 0), 1'b1);
    put(0, op_add(6, 5, 5));
    put(0, op_jalr(1, 6), 1'b1);
    send();
    expect_int("two snapshots", int'(last_snap_valid), 3);
    expect_int("first snapshot holds the older x5 write", int'(last_snap_map[0][5]),
               int'(rn_bus.dst[0].tag.preg));
    expect_int("first snapshot leaves the younger x6 write out", int'(last_snap_map[0][6]), old6);
    expect_int("first snapshot leaves the link register out", int'(last_snap_map[0][1]), old1);
    expect_int("second snapshot holds x6", int'(last_snap_map[1][6]), int'(rn_bus.dst[2].tag.preg));
    expect_int("second snapshot holds the link register", int'(last_snap_map[1][1]),
               int'(rn_bus.dst[3].tag.preg));
  endtask

  // A move shares x3's register with x4 before a checkpointed branch, x3 is
  // written after the branch, and the branch mispredicts. The restore must
  // bring both names back to the shared register while thread 1 renames in
  // the same cycles, and thread 1's own x3 must not move.
  task automatic directed_moved_ckpt();
    int elim_on;
    int other;
    int shared;
    int moved;
    int other_x3;
    int snap[ENTRIES];
    elim_on = MOVE_ELIM ? 1 : 0;
    other   = 1 % NUM_THREADS;

    begin_group();
    put(0, op_add(3, 1, 2));
    put(other, op_add(3, 2, 1));
    send();
    shared   = mmap[0][3];
    other_x3 = mmap[other][3];
    idle(1);
    rc_env[0][shared] = 1;

    begin_group();
    put(0, op_mv(4, 3));
    put(0, op_branch(4, 0), 1'b1);
    put(0, op_add(3, 5, 6));
    put(other, op_add(9, 3, 3));
    send();
    moved = int'(rn_bus.dst[0].tag.preg);
    expect_int("move before the branch eliminated", int'(rn_bus.elim[0]), elim_on);
    expect_int("snapshot taken", int'(last_snap_valid), 1);
    expect_int("snapshot x3 is the shared register", int'(last_snap_map[0][3]), shared);
    expect_int("snapshot x4 is the moved register", int'(last_snap_map[0][4]), moved);
    if (MOVE_ELIM) expect_int("moved register is shared", moved, shared);
    expect_int("x3 renamed past the branch", int'(mmap[0][3] != shared), 1);
    expect_int("thread 1 reads its own x3", int'(rn_bus.src1[3].tag.preg), other_x3);
    for (int e = 0; e < ENTRIES; e++) snap[e] = int'(last_snap_map[0][e]);

    // restore thread 0 while thread 1 writes its x3 and x4
    begin_group();
    st_rs     = 1'b1;
    st_rs_tid = 0;
    for (int e = 0; e < ENTRIES; e++) st_rs_map[e] = snap[e];
    put(other, op_add(3, 3, 4));
    put(other, op_mv(4, 9));
    send();
    expect_int("thread 1 x3 read during the restore", int'(rn_bus.src1[0].tag.preg), other_x3);
    other_x3 = int'(rn_bus.dst[0].tag.preg);
    expect_int("thread 1 x3 written during the restore", mmap[other][3], other_x3);

    begin_group();
    put(0, op_add(8, 3, 4));
    put(other, op_add(8, 3, 4));
    send();
    expect_int("x3 after the restore", int'(rn_bus.src1[0].tag.preg), shared);
    expect_int("x4 after the restore", int'(rn_bus.src2[0].tag.preg), moved);
    expect_int("thread 1 keeps its x3", int'(rn_bus.src1[1].tag.preg), other_x3);
  endtask

  task automatic directed_restore();
    // undo lanes on one register, highest lane wins
    clear_stimulus();
    st_undo_tid = 0;
    for (int l = 0; l < WIDTH; l++) begin
      st_undo[l]      = 1'b1;
      st_undo_areg[l] = areg(1'b0, 3);
      st_undo_preg[l] = 100 + l;
    end
    st_undo_areg[1] = areg(1'b1, 3);
    st_undo_preg[1] = 50;
    run_cycle();
    begin_group();
    put(0, op_add(1, 3, 4));
    send();
    expect_int("x3 read after undo, highest lane wins", int'(rn_bus.src1[0].tag.preg),
               100 + WIDTH - 1);

    // restore and undo of one thread in one cycle: the restore wins
    clear_stimulus();
    st_undo_tid     = 0;
    st_undo[0]      = 1'b1;
    st_undo_areg[0] = areg(1'b0, 4);
    st_undo_preg[0] = 77;
    st_rs           = 1'b1;
    st_rs_tid       = 0;
    for (int e = 0; e < ENTRIES; e++) st_rs_map[e] = e + 1;
    run_cycle();
    begin_group();
    put(0, op_add(1, 3, 4));
    put(0, op_fmv(5, 3));
    send();
    expect_int("x3 read after restore", int'(rn_bus.src1[0].tag.preg), 4);
    expect_int("x4 read after restore beats undo", int'(rn_bus.src2[0].tag.preg), 5);
    expect_int("f3 read after restore", int'(rn_bus.src1[1].tag.preg), 36);

    // init of a restored thread in the same cycle: init wins
    clear_stimulus();
    st_rs     = 1'b1;
    st_rs_tid = NUM_THREADS - 1;
    for (int e = 0; e < ENTRIES; e++) st_rs_map[e] = e + 2;
    st_init[NUM_THREADS-1] = 1'b1;
    run_cycle();
    begin_group();
    put(NUM_THREADS - 1, op_add(1, 9, 3));
    send();
    expect_int("x9 read after init", int'(rn_bus.src1[0].tag.preg), 0);
    expect_int("x3 read after init", int'(rn_bus.src2[0].tag.preg), 0);
  endtask

  task automatic directed_bypass();
    // a group reads the writes of the group one cycle ahead, same thread only
    begin_group();
    put(0, op_add(9, 1, 2));
    put(1, op_add(9, 1, 2));
    run_cycle();
    begin_group();
    put(0, op_add(10, 9, 0));
    put(1, op_add(10, 9, 9));
    put(0, op_mv(11, 9));
    run_cycle();
    clear_stimulus();
    run_cycle();
    expect_int("x0 source reads p0", int'(rn_bus.src2[0].tag.preg), 0);
    expect_int("thread 0 reads its own x9", int'(rn_bus.src1[0].tag.preg), mmap[0][9]);
    expect_int("thread 1 reads its own x9", int'(rn_bus.src1[1].tag.preg), mmap[1][9]);
    expect_int("the two x9 differ", int'(mmap[0][9] != mmap[1][9]), 1);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int          cycles;

  initial begin
    errors             = 0;
    seen_elim          = 0;
    seen_elim_p0       = 0;
    seen_count_full    = 0;
    seen_move_of_move  = 0;
    seen_move_of_new   = 0;
    seen_group_source  = 0;
    seen_ahead_source  = 0;
    seen_snap_older    = 0;
    seen_kill_rn1      = 0;
    seen_kill_rn2      = 0;
    seen_snap_dropped  = 0;
    seen_full_by_ahead = 0;
    seen_undo_same     = 0;
    seen_restore       = 0;
    seen_init          = 0;
    directed_checks    = 0;
    cyc                = 0;
    pregs[0]           = INT_PREGS;
    pregs[1]           = FP_PREGS;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'd4321;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    for (int f = 0; f < FILES; f++) begin
      head_ptr[f] = 0;
      rc_env[f]   = new[pregs[f]];
      for (int r = 0; r < pregs[f]; r++) rc_env[f][r] = 1;
      // the count of p0 is never read, so it is left at the top
      rc_env[f][0] = RC_MAX;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      next_seq[t] = 0;
      for (int e = 0; e < ENTRIES; e++) wrote_cycle[t][e] = -10;
    end
    for (int j = 0; j < WIDTH; j++) begin
      m_tid[j] = 0;
      m_seq[j] = 0;
      m_uop[j] = nop_uop();
      m_ckpt_id[j] = 0;
    end
    m_ckpt = '0;

    do_reset();
    directed_moves();
    directed_kill();
    directed_snapshots();
    directed_restore();
    directed_moved_ckpt();
    directed_bypass();
    idle(2);

    for (int c = 0; c < cycles; c++) begin
      if (c == cycles / 2) begin
        // reset in mid-traffic, then a group in the first cycle after it
        do_reset();
        for (int t = 0; t < NUM_THREADS; t++) next_seq[t] = 0;
      end
      random_stimulus();
      run_cycle();
    end
    idle(2);

    $display("tb_rat: eliminated %0d, from p0 %0d, count full %0d", seen_elim, seen_elim_p0,
             seen_count_full);
    $display("tb_rat: move of a move %0d, move of a new register %0d", seen_move_of_move,
             seen_move_of_new);
    $display("tb_rat: sources from the group %0d, from the group ahead %0d", seen_group_source,
             seen_ahead_source);
    $display("tb_rat: snapshots with older writes %0d, kills in RN1 %0d, kills in RN2 %0d",
             seen_snap_older, seen_kill_rn1, seen_kill_rn2);
    $display("tb_rat: second snapshot kept after the first was killed %0d", seen_snap_dropped);
    $display("tb_rat: moves kept by increments of the group ahead %0d", seen_full_by_ahead);
    $display("tb_rat: undo lanes on one register %0d, restores %0d, inits %0d", seen_undo_same,
             seen_restore, seen_init);
    if (seen_group_source == 0 || seen_ahead_source == 0 || seen_snap_older == 0 ||
        seen_kill_rn1 == 0 || seen_kill_rn2 == 0 || seen_undo_same == 0 ||
        seen_snap_dropped == 0 ||
        seen_restore == 0 || seen_init == 0) begin
      fail("random traffic missed a required case");
    end
    if (MOVE_ELIM && (seen_elim == 0 || seen_elim_p0 == 0 || seen_count_full == 0 ||
                      seen_move_of_move == 0 || seen_move_of_new == 0 ||
                      seen_full_by_ahead == 0)) begin
      fail("random traffic missed a required move case");
    end
    $display("tb_rat: seed %0d, %0d cycles, %0d directed checks, %0d errors", seed, cyc,
             directed_checks, errors);
    if (errors != 0) $fatal(1, "tb_rat FAILED");
    $display("tb_rat PASSED");
    $finish;
  end

endmodule
