// =============================================================================
// sf_tb_slots.svh : rename slots, port busy and queue hold over the window
// =============================================================================

// The bound monitors count at the rising edge and the testbench reads them
// at the falling edge, where they cover the cycles before the current one.
// The counts are taken at the first cycle of the window and in the cycle
// after its last, and the difference is reported.
class sf_tb_slots;

  localparam int CAUSES = sf_slots_pkg::CAUSES;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;

  bit              enabled;
  longint          first;
  longint          last;
  bit              opened;
  bit              closed;

  longint          cycles_at    [2];
  longint          slots_at     [2][CAUSES];
  longint          own_at       [2][NUM_RES];
  longint          behind_at    [2][CAUSES];
  longint          reason_at    [2][16][CAUSES+1];
  longint          unseen_at    [2];
  longint          misaligned_at [2];
  longint          issues_at    [2][NUM_QUEUES];
  longint          wait_at      [2][NUM_QUEUES];
  longint          frees_at     [2][NUM_QUEUES];
  longint          after_at     [2][NUM_QUEUES];
  longint          unissued_at  [2][NUM_QUEUES];
  longint          port_packets [NUM_PORTS];
  longint          port_cycles;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    enabled  = $test$plusargs("slots");
    sf_slots_pkg::enabled = enabled;
  endfunction

  function void reset();
    first       = -1;
    last        = -1;
    opened      = 1'b0;
    closed      = 1'b0;
    port_cycles = 0;
    foreach (port_packets[p]) port_packets[p] = 0;
  endfunction

  function void take(int at);
    cycles_at[at] = sf_slots_pkg::cycles;
    unseen_at[at] = sf_slots_pkg::unseen;
    misaligned_at[at] = sf_slots_pkg::misaligned;
    foreach (reason_at[at][s, c]) reason_at[at][s][c] = sf_slots_pkg::by_reason[s][c];
    foreach (slots_at[at][c]) begin
      slots_at[at][c]  = sf_slots_pkg::slots[c];
      behind_at[at][c] = sf_slots_pkg::behind[c];
    end
    foreach (own_at[at][r]) own_at[at][r] = sf_slots_pkg::own_by_res[r];
    for (int q = 0; q < NUM_QUEUES; q++) begin
      issues_at[at][q]   = sf_slots_pkg::issue_count[q];
      wait_at[at][q]     = sf_slots_pkg::wait_sum[q];
      frees_at[at][q]    = sf_slots_pkg::free_count[q];
      after_at[at][q]    = sf_slots_pkg::after_sum[q];
      unissued_at[at][q] = sf_slots_pkg::unissued[q];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, with the window's first cycle and its last once known
  // ---------------------------------------------------------------------------
  function void step(longint window_first, longint window_last);
    if (!enabled) return;
    first = window_first;
    last  = window_last;
    if (!opened && first >= 0 && tb_cycle == first) begin
      take(0);
      opened = 1'b1;
    end
    if (opened && !closed && last >= 0 && tb_cycle == last + 1) begin
      take(1);
      closed = 1'b1;
    end

    // Ports are sampled in the cycle itself
    if (first >= 0 && tb_cycle >= first && (last < 0 || tb_cycle <= last)) begin
      port_cycles++;
      for (int p = 0; p < NUM_PORTS; p++) port_packets[p] += longint'(vif.is_valid[p]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  function void report(string build, longint window_first, longint window_last);
    longint cycles;
    longint total = 0;
    longint own   = 0;
    string  line;

    if (!enabled) return;
    if (!opened) begin
      tb_error("slot accounting: the window never opened");
      return;
    end

    // A window cut short by the end of the test closes at the last count
    if (!closed) begin
      take(1);
      window_last = tb_cycle - 1;
      $display("[tb] slot accounting: window closed at cycle %0d by the end of the test",
               window_last);
    end
    cycles = window_last - window_first + 1;

    // Every slot of every cycle once
    for (int c = 0; c < CAUSES; c++) total += slots_at[1][c] - slots_at[0][c];
    if (cycles_at[1] - cycles_at[0] != cycles)
      tb_error($sformatf("slot accounting: %0d cycles counted, the window has %0d",
                         cycles_at[1] - cycles_at[0], cycles));
    if (total != cycles * WIDTH)
      tb_error($sformatf("slot accounting: causes sum to %0d slots, the window has %0d",
                         total, cycles * WIDTH));

    $display("MEASURE %s %s slot_window cycles %0d slots %0d", cfg.test_name, build, cycles,
             cycles * WIDTH);
    for (int c = 0; c < CAUSES; c++) begin
      longint n = slots_at[1][c] - slots_at[0][c];
      if (c >= int'(sf_slots_pkg::C_QUEUE0) + NUM_QUEUES && c <= int'(sf_slots_pkg::C_QUEUE4))
        continue;
      $display("MEASURE %s %s slot_cause %-16s %9d %6.2f%%", cfg.test_name, build,
               sf_slots_pkg::cause_name(c), n, 100.0 * real'(n) / real'(cycles * WIDTH));
    end
    $display("MEASURE %s %s slot_cause %-16s %9d %6.2f%%", cfg.test_name, build, "total", total,
             100.0 * real'(total) / real'(cycles * WIDTH));

    line = "";
    for (int r = 0; r < NUM_RES; r++) begin
      longint n = own_at[1][r] - own_at[0][r];
      own += n;
      if (n > 0) line = {line, $sformatf(" %s %0d", sf_slots_pkg::res_name(r), n)};
    end
    $display("MEASURE %s %s slot_own_limit_by_resource%s", cfg.test_name, build,
             (own > 0) ? line : " none");
    if (own != slots_at[1][sf_slots_pkg::C_OWN] - slots_at[0][sf_slots_pkg::C_OWN])
      tb_error("slot accounting: own-limit slots do not sum over the resources");
    $display("MEASURE %s %s slot_next_op_not_in_window %0d", cfg.test_name, build,
             unseen_at[1] - unseen_at[0]);

    // Packing slots by the cause that stopped the threads in the group
    line = "";
    for (int c = 0; c < CAUSES; c++) begin
      longint n = behind_at[1][c] - behind_at[0][c];
      if (n > 0) line = {line, $sformatf(" %s %0d", sf_slots_pkg::cause_name(c), n)};
    end
    $display("MEASURE %s %s slot_packing_behind%s", cfg.test_name, build,
             (line != "") ? line : " none");

    // Thread cycles of each stall reason by the cause found for the thread
    for (int reason = 2; reason < 16; reason++) begin
      line = "";
      for (int c = 0; c <= CAUSES; c++) begin
        longint n = reason_at[1][reason][c] - reason_at[0][reason][c];
        if (n > 0) line = {line, $sformatf(" %s %0d", (c == CAUSES) ? "nothing_staged" :
                                           sf_slots_pkg::cause_name(c), n)};
      end
      if (line != "")
        $display("MEASURE %s %s slot_stall_reason%0d_as%s", cfg.test_name, build, reason, line);
    end

    // The ops of each thread in the group must be the head of its window
    if (misaligned_at[1] != misaligned_at[0])
      tb_error($sformatf("slot accounting: %0d ops of the group were not at the head of their window",
                         misaligned_at[1] - misaligned_at[0]));

    // Ports
    line = "";
    for (int p = 0; p < NUM_PORTS; p++)
      line = {line, $sformatf(" p%0d %.3f", p, real'(port_packets[p]) / real'(port_cycles))};
    $display("MEASURE %s %s window_port_busy%s", cfg.test_name, build, line);

    // Queues
    for (int q = 0; q < NUM_QUEUES; q++) begin
      longint issues   = issues_at[1][q] - issues_at[0][q];
      longint frees    = frees_at[1][q] - frees_at[0][q];
      longint unissued = unissued_at[1][q] - unissued_at[0][q];
      $display("MEASURE %s %s queue_hold %-5s wait %6.2f after_issue %6.2f issued %0d freed %0d freed_unissued %0d",
               cfg.test_name, build, sf_slots_pkg::queue_name(q),
               (issues > 0) ? real'(wait_at[1][q] - wait_at[0][q]) / real'(issues) : 0.0,
               (frees > 0) ? real'(after_at[1][q] - after_at[0][q]) / real'(frees) : 0.0,
               issues, frees, unissued);
    end
  endfunction

endclass
