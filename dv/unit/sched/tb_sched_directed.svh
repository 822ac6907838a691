// =============================================================================
// tb_sched_directed.svh : directed tests of wakeup, replay and dividers
// =============================================================================

// ---------------------------------------------------------------------------
// Wakeup timing per latency class
// ---------------------------------------------------------------------------
task automatic test_wake_timing();
  int      pa;
  int      ld;
  int      lat_div;
  int      lat_fdiv;
  longint  c0;
  longint  c1;
  shadow_t s;

  pa       = port_of(OC_ALU, P_MUL, P_DIV);
  ld       = LD_PORT[0];
  lat_div  = DIV_LAT_MIN + 2;
  lat_fdiv = FDIV_LAT_MIN;
  start("wake timing");
  run(2);

  c0 = cyc;
  issue(pa, op(OC_ALU, 0, 1, itag(10), '0));
  issue(P_MUL, op(OC_MUL, 0, 2, itag(11), '0));
  issue(P_FP0, op(OC_FPU, 1, 1, ftag(12), '0));
  issue(ld, op(OC_LOAD, 1, 2, itag(13), '0));
  tick();

  c1 = cyc;
  issue(P_DIV, op(OC_DIV, 0, 3, itag(14), '0));
  issue(P_FDIV, op(OC_FDIV, 1, 3, ftag(15), '0));
  tick();

  cur.dv_acc = 2'b11;
  cur.dv_lat = {lat_t'(lat_fdiv), lat_t'(lat_div)};
  tick();
  respond(0, LR_HIT);
  run(DIV_LAT_MAX + 4);

  // S is the pick cycle, one before the packet
  expect_wake_once(itag(10), c0, c0 - 1, cyc - 1, "ALU in S+1");
  expect_wake_once(itag(11), c0 + 1, c0 - 1, cyc - 1, "MUL in S+2");
  expect_wake_once(ftag(12), c0 + 2, c0 - 1, cyc - 1, "FMA in S+3");
  expect_wake_once(itag(13), c0 + 2, c0 - 1, cyc - 1, "load in S+3");
  void'(wakes(itag(13), c0 + 2, c0 + 2, s));
  expect_that(s == bit_mask(own_bit(ld, c0)), "speculative load wakeup carries the load's own bit");
  expect_wake_once(itag(14), c1 - 1 + 64'(lat_div) - 1, c1, cyc - 1, "divide in S+L-1");
  expect_wake_once(ftag(15), c1 - 1 + 64'(lat_fdiv) - 1, c1, cyc - 1, "FP divide in S+L-1");
endtask

// ---------------------------------------------------------------------------
// Hit, miss and bank conflict with dependents in the shadow
// ---------------------------------------------------------------------------
task automatic test_load_outcomes(ld_resp_e kind);
  int      pa;
  int      ld;
  int      ld2;
  int      b;
  int      b2;
  longint  c0;
  longint  c5;
  shadow_t s;

  pa  = port_of(OC_ALU, P_MUL, P_DIV);
  ld  = LD_PORT[0];
  ld2 = LD_PORT[1];
  start($sformatf("load outcome %s", kind.name()));
  run(3);

  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 0, 10, itag(20), '0));
  run(3);

  // response on the pins in S+4
  respond(0, kind);
  tick();

  // dependents picked in S+4 leave in S+5, the cycle the outcome acts
  c5 = cyc;
  b2 = own_bit(ld2, c5);
  issue(pa, op(OC_ALU, 0, 11, itag(21), bit_mask(b)));
  issue(P_MUL, op(OC_MUL, 0, 12, itag(22), bit_mask(b)));
  issue(P_FP0, op(OC_FPU, 0, 13, ftag(23), bit_mask(b)));
  issue(ld2, op(OC_LOAD, 0, 14, itag(24), bit_mask(b)));
  tick();
  run(2);
  expect_that(model.load_due[1] == (kind == LR_HIT),
              "dependent load owes a response only if it survived");
  if (model.load_due[1]) respond(1, LR_HIT);
  tick();
  run(2);

  if (kind == LR_MISS) begin
    cur.refill_valid[0] = 1'b1;
    cur.refill_tag[0]   = itag(20);
  end
  run(6);

  expect_that(hist[c5].cancel[b] == (kind != LR_HIT), "cancel one cycle after the response");
  expect_that(hist[c5].clear[b] == (kind == LR_HIT), "hit clear one cycle after the response");
  expect_that(hist[c5].done[b] == (kind != LR_BANK), "load freed on hit or miss");
  expect_that(hist[c5].replay[b] == (kind == LR_BANK), "load re-armed on bank conflict");
  if (kind == LR_HIT) begin
    expect_wake_once(itag(21), c5, c5, cyc - 1, "confirmed ALU dependent");
    void'(wakes(itag(21), c5, c5, s));
    expect_that(s == bit_mask(b), "dependent wakeup leaves its own cycle's hit clear to the receivers");
    expect_wake_once(itag(22), c5 + 1, c5, cyc - 1, "confirmed MUL dependent");
    expect_wake_once(ftag(23), c5 + 2, c5, cyc - 1, "confirmed FMA dependent");
    expect_wake_once(itag(24), c5 + 2, c5, cyc - 1, "confirmed dependent load");
  end else begin
    // a one-cycle lane goes out with the bit its receivers cancel
    expect_wake_once(itag(21), c5, c5, cyc - 1, "cancelled ALU dependent");
    void'(wakes(itag(21), c5, c5, s));
    expect_that(s == bit_mask(b), "cancelled ALU dependent wakes with the cancelled bit");
    expect_no_wake(itag(22), c5, cyc - 1, "cancelled MUL dependent");
    expect_no_wake(ftag(23), c5, cyc - 1, "cancelled FMA dependent");
    expect_no_wake(itag(24), c5, cyc - 1, "cancelled dependent load");
    expect_that(hist[c5+1].cancel[b2], "dropped dependent load cancels its own bit next cycle");
    expect_that(int'(hist[c5+1].replayed[0]) == 4 + int'(kind == LR_BANK),
                "dropped dependent packets and a bank-conflict load counted as replays");
  end
  if (kind == LR_MISS)
    expect_wake_once(itag(20), c5 + 7, c5, cyc - 1, "refill wakes the missed load");
endtask

// ---------------------------------------------------------------------------
// Kill in the cycle of the cancel
// ---------------------------------------------------------------------------
task automatic test_kill_in_cancel_cycle();
  int     pa;
  int     ld;
  int     b;
  longint c0;
  longint c5;

  pa = port_of(OC_ALU, P_MUL, P_DIV);
  ld = LD_PORT[0];

  // kill of the missed load itself
  start("kill of the missed load in its cancel cycle");
  run(2);
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 0, 5, itag(30), '0));
  run(3);
  respond(0, LR_MISS);
  tick();
  c5 = cyc;
  kill_from(0, 5);
  issue(pa, op(OC_ALU, 0, 6, itag(31), bit_mask(b)));
  run(4);
  expect_that(hist[c5].cancel[b] && !hist[c5].done[b] && !hist[c5].replay[b],
              "kill wins over the miss of the load it hits");
  expect_that(hist[c5+1].replayed[0] == '0, "killed dependents are not replays");
  expect_wake_once(itag(31), c5, c5, cyc - 1, "killed dependent, in its kill cycle only");

  // kill behind the load only
  start("kill behind the missed load in its cancel cycle");
  run(2);
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 0, 5, itag(30), '0));
  run(3);
  respond(0, LR_MISS);
  tick();
  c5 = cyc;
  kill_from(0, 6);
  issue(pa, op(OC_ALU, 0, 6, itag(31), bit_mask(b)));
  run(4);
  expect_that(hist[c5].cancel[b] && hist[c5].done[b], "surviving load is freed on its miss");
  expect_that(hist[c5+1].replayed[0] == '0, "killed dependent is not a replay");
endtask

task automatic test_kill_other_thread();
  int     pa;
  int     pb;
  int     ld;
  int     b;
  longint c0;
  longint c5;

  pa = port_of(OC_ALU, P_MUL, P_DIV);
  pb = port_of(OC_ALU, P_MUL, pa);
  ld = LD_PORT[0];
  start("kill of another thread in the cancel cycle");
  run(2);
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 0, 5, itag(32), '0));
  run(3);
  respond(0, LR_MISS);
  tick();
  c5 = cyc;
  kill_from(1, 0);
  issue(pa, op(OC_ALU, 0, 6, itag(33), bit_mask(b)));
  if (pb >= 0) issue(pb, op(OC_ALU, 1, 0, itag(34), '0));
  run(4);
  expect_that(hist[c5].cancel[b] && hist[c5].done[b], "miss acts despite another thread's kill");
  expect_that(hist[c5+1].replayed[0] == REPLAY_W'(1), "dependent of the live thread is a replay");
  expect_wake_once(itag(34), c5, c5, cyc - 1, "killed op of the other thread, in its kill cycle only");
endtask

// ---------------------------------------------------------------------------
// Divider accept and reject, and the re-arm signal to the queue
// ---------------------------------------------------------------------------
task automatic test_divider_accept();
  int     lat;
  longint c0;
  longint c2;

  lat = DIV_LAT_MIN + 3;
  start("divider accept");
  run(2);
  c0 = cyc;
  issue(P_DIV, op(OC_DIV, 0, 1, itag(40), '0));
  tick();
  cur.dv_acc[0] = 1'b1;
  cur.dv_lat[0] = lat_t'(lat);
  run(lat + 2);

  // S = c0 - 1
  expect_that(hist[c0+2].iq_acc[0] && !hist[c0+2].iq_rej[0], "accept reaches the queue in S+3");
  for (longint c = c0; c < c0 - 1 + 64'(lat); c++)
    expect_that(hist[c].block[P_DIV][OC_DIV], $sformatf("divide class held in cycle %0d", c));
  expect_that(!hist[c0-1+64'(lat)].block[P_DIV][OC_DIV], "divide class free from S+L");
  expect_wake_once(itag(40), c0 - 2 + 64'(lat), c0, cyc - 1, "accepted divide");

  // the next divide, picked in S+L
  c2 = cyc;
  issue(P_DIV, op(OC_DIV, 0, 2, itag(41), '0));
  tick();
  cur.dv_acc[0] = 1'b1;
  cur.dv_lat[0] = lat_t'(DIV_LAT_MIN);
  run(DIV_LAT_MIN + 2);
  expect_wake_once(itag(41), c2 - 2 + 64'(DIV_LAT_MIN), c2, cyc - 1, "second divide");
endtask

task automatic test_divider_reject();
  longint c0;
  longint c1;
  longint free_at;

  start("divider reject and retry");
  run(2);
  c0 = cyc;
  issue(P_DIV, op(OC_DIV, 1, 4, itag(42), '0));
  tick();
  cur.dv_rej[0] = 1'b1;
  run(2);
  expect_that(hist[c0+2].iq_rej[0] && !hist[c0+2].iq_acc[0], "reject reaches the queue in S+3");

  // held for one shortest divide after the reject
  free_at = c0 + 2 + 64'(DIV_LAT_MIN);
  while (cyc <= free_at) tick();
  for (longint c = c0; c < free_at; c++)
    expect_that(hist[c].block[P_DIV][OC_DIV], $sformatf(
                "divide class held after the reject in %0d", c));
  expect_that(!hist[free_at].block[P_DIV][OC_DIV], "divide class free after the wait");
  expect_no_wake(itag(42), c0, cyc - 1, "rejected divide");

  // the re-armed divide goes again and is accepted
  c1 = cyc;
  issue(P_DIV, op(OC_DIV, 1, 4, itag(42), '0));
  tick();
  cur.dv_acc[0] = 1'b1;
  cur.dv_lat[0] = lat_t'(DIV_LAT_MIN);
  run(DIV_LAT_MIN + 2);
  expect_that(hist[c1+2].iq_acc[0], "retry accepted");
  expect_wake_once(itag(42), c1 - 2 + 64'(DIV_LAT_MIN), c1, cyc - 1, "retried divide");
endtask

task automatic test_fdivider();
  int     lat;
  longint c0;

  lat = FDIV_LAT_MIN + 1;
  start("FP divider accept");
  run(2);
  c0 = cyc;
  issue(P_FDIV, op(OC_FDIV, 0, 1, ftag(43), '0));
  tick();
  cur.dv_acc[1] = 1'b1;
  cur.dv_lat[1] = lat_t'(lat);
  run(lat + 2);
  expect_that(hist[c0+2].iq_acc[1], "FP accept reaches the queue in S+3");
  expect_wake_once(ftag(43), c0 - 2 + 64'(lat), c0, cyc - 1, "FP divide");
  for (longint c = c0; c < c0 - 1 + 64'(lat); c++)
    expect_that(hist[c].block[P_FDIV][OC_FDIV], "FP divide class held");
endtask

// ---------------------------------------------------------------------------
// Result slots: a divide result announced in S+2 against fixed-latency picks
// ---------------------------------------------------------------------------
task automatic slot_case(int port, op_class_e dcls, int d, int lat, string what);
  op_class_e fixed;
  int        lat_fixed;
  longint    c0;
  longint    collide;
  int        seq;

  // the fixed class of the port with the longest latency
  fixed     = OC_ALU;
  lat_fixed = 0;
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (PORT_CLASSES[port][c] && sched_ref::class_lat(op_class_e'(c)) > lat_fixed) begin
      fixed     = op_class_e'(c);
      lat_fixed = sched_ref::class_lat(fixed);
    end
  end

  start($sformatf("result slot %s", what));
  run(2);
  c0 = cyc;
  issue(port, op(dcls, 0, 1, (d == 0) ? itag(44) : ftag(44), '0));
  tick();
  cur.dv_acc[d] = 1'b1;
  cur.dv_lat[d] = lat_t'(lat);
  tick();

  // pick the fixed class in every cycle the block allows
  seq = 2;
  while (cyc < c0 + 64'(lat) + 2) begin
    if (!hist[cyc-1].block[port][fixed]) begin
      issue(port, op(fixed, 1, seq, (fixed == OC_FPU) ? ftag(50 + seq) : itag(50 + seq), '0));
      seq++;
    end
    tick();
  end
  run(6);

  // S = c0 - 1, the divide writes back in S+L+1, a pick in X writes back in X+Lf+1
  collide = c0 - 1 + 64'(lat) - 64'(lat_fixed);
  expect_that(hist[collide].block[port][fixed], $sformatf("%s: pick in S+L-Lf is blocked", what));
  expect_that(!hist[collide-1].block[port][fixed], $sformatf(
              "%s: pick before the colliding cycle is free", what));
endtask

task automatic test_slot_reservation();
  slot_case(P_DIV, OC_DIV, 0, DIV_LAT_MIN, "integer divide");
  slot_case(P_DIV, OC_DIV, 0, DIV_LAT_MIN + 5, "long integer divide");
  slot_case(P_FDIV, OC_FDIV, 1, FDIV_LAT_MIN, "FP divide");
endtask

task automatic test_mul_slot();
  longint c0;

  start("multiply against a one-cycle op on its port");
  run(2);
  c0 = cyc;
  issue(P_MUL, op(OC_MUL, 0, 1, itag(45), '0));
  run(4);
  expect_that(hist[c0+1].block[P_MUL][OC_ALU], "ALU pick in S+2 after a multiply is blocked");
  expect_that(!hist[c0].block[P_MUL][OC_ALU], "ALU pick in S+1 after a multiply is free");
  expect_that(!hist[c0+2].block[P_MUL][OC_ALU], "ALU pick in S+3 after a multiply is free");
endtask

// ---------------------------------------------------------------------------
// Lookups in DS with the same cycle's wakeups and the last cycle's clears and
// cancels
// ---------------------------------------------------------------------------
function automatic void ds_write(int slot, ptag_t tag, bit prod = 1'b0, bit prod_b = 1'b0,
                                 int idx = 0);
  cur.dst_valid[slot]      = 1'b1;
  cur.dst_tag[slot]        = tag;
  cur.dst_prod_valid[slot] = prod;
  cur.dst_prod_b[slot]     = prod_b;
  cur.dst_prod_idx[slot]   = iq_idx_t'(idx);
endfunction

task automatic load_lookup_case(ld_resp_e kind, string name, output longint c0, output int b);
  int ld;
  ld = LD_PORT[0];
  start(name);
  run(1);
  ds_write(0, itag(50));
  ds_write(1, ftag(51));
  tick();
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 0, 3, itag(50), '0));
  lookup(0, 0, itag(50));
  tick();
  lookup(0, 0, itag(50));
  tick();
  lookup(0, 0, itag(50));
  tick();
  lookup(0, 0, itag(50));
  respond(0, kind);
  tick();
  lookup(0, 0, itag(50));
  lookup(1, 2, itag(0));
  lookup(2, 1, ftag(0));
  lookup(3, 0, ftag(51));
  tick();
  lookup(0, 0, itag(50));
  run(3);
endtask

task automatic test_ds_lookup();
  longint c0;
  int     b;

  load_lookup_case(LR_HIT, "lookup across a hit", c0, b);
  expect_that(!hist[c0].src_ready[0][0] && !hist[c0+1].src_ready[0][0], "busy before the wakeup");
  expect_that(hist[c0+2].src_ready[0][0] && hist[c0+2].src_shadow[0][0] == bit_mask(b),
              "ready with the load's bit in the wakeup cycle");
  expect_that(hist[c0+3].src_ready[0][0] && hist[c0+3].src_shadow[0][0] == bit_mask(b),
              "ready with the load's bit from the table");
  expect_that(hist[c0+4].src_ready[0][0] && hist[c0+4].src_shadow[0][0] == bit_mask(b),
              "hit clear of the same cycle left to the queue");
  expect_that(hist[c0+4].src_ready[1][2] && hist[c0+4].src_ready[2][1], "p0 of both files ready");
  expect_that(!hist[c0+4].src_ready[3][0], "written FP register busy");
  expect_that(hist[c0+5].src_ready[0][0] && hist[c0+5].src_shadow[0][0] == '0, "confirmed ready");
endtask

task automatic test_producer_record();
  int     pa;
  longint d;
  longint c1;

  pa = port_of(OC_ALU, P_MUL, P_DIV);
  start("producer record and same-cycle write");
  run(1);
  d = cyc;
  ds_write(2, itag(70), 1'b1, 1'b1, 9);
  tick();
  lookup(WIDTH - 1, 1, itag(70));
  tick();
  expect_that(
      !hist[d + 1].src_ready[WIDTH-1][1] && hist[d + 1].src_prod_valid[WIDTH-1][1] &&
                hist[d + 1].src_prod_b[WIDTH-1][1] && hist[d + 1].src_prod_idx[WIDTH-1][1] == iq_idx_t'(9),
      "lookup returns the producer entry of a one-cycle op");
  c1 = cyc;
  issue(pa, op(OC_ALU, 0, 1, itag(70), '0));
  lookup(WIDTH - 1, 1, itag(70));
  tick();
  lookup(WIDTH - 1, 1, itag(70));
  tick();
  expect_that(hist[c1].src_ready[WIDTH-1][1], "ready through the tag in S+1");
  expect_that(hist[c1+1].src_ready[WIDTH-1][1] && !hist[c1+1].src_prod_valid[WIDTH-1][1],
              "record dropped once ready");

  // a write in DS wins over a wakeup of the same register in that cycle
  issue(pa, op(OC_ALU, 0, 2, itag(71), '0));
  ds_write(0, itag(71));
  tick();
  lookup(0, 0, itag(71));
  tick();
  expect_that(!hist[cyc-1].src_ready[0][0], "freshly written register stays busy");
endtask

// ---------------------------------------------------------------------------
// Counterexamples of the replay model, one test each
// ---------------------------------------------------------------------------
// The queue drops the bits cleared and cancelled in the write cycle, and the
// lookup must cover every earlier cycle.
task automatic test_cex_ds_clear();
  longint c0;
  int     b;
  load_lookup_case(LR_HIT, "model counterexample: DS lookup in and after the hit cycle", c0, b);
  expect_that(hist[c0+4].src_shadow[0][0][b] == 1'b1, "hit cycle shows the bit for the queue");
  expect_that(hist[c0+5].src_shadow[0][0][b] == 1'b0, "consumer after the hit keeps no dead bit");
endtask

task automatic test_cex_ds_cancel();
  longint c0;
  int     b;
  load_lookup_case(LR_MISS, "model counterexample: DS lookup in and after the miss cycle", c0, b);
  expect_that(hist[c0+4].src_ready[0][0] && hist[c0+4].src_shadow[0][0][b] == 1'b1,
              "miss cycle shows the bit for the queue to cancel");
  expect_that(!hist[c0+5].src_ready[0][0], "consumer after the miss does not escape the cancel");
endtask

task automatic test_cex_kill_first();
  int     ld;
  int     ld2;
  int     b;
  int     b2;
  longint c0;
  longint c5;

  ld  = LD_PORT[0];
  ld2 = LD_PORT[1];
  start("model counterexample: kill with the hit of the killed load");
  run(2);
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 0, 5, itag(60), '0));
  run(3);
  respond(0, LR_HIT);
  tick();
  c5 = cyc;
  b2 = own_bit(ld2, c5);
  issue(ld2, op(OC_LOAD, 0, 6, itag(61), bit_mask(b)));
  kill_from(0, 5);
  run(6);
  expect_that(hist[c5].cancel[b] && !hist[c5].clear[b] && !hist[c5].done[b],
              "kill turns the hit into a cancel");
  expect_that(hist[c5+1].cancel[b2] && hist[c5+1].replayed[0] == '0,
              "killed dependent is dropped, not replayed");
  expect_no_wake(itag(61), c5, cyc - 1, "killed dependent load");
endtask

task automatic test_cex_drop_wake();
  int     ld;
  int     b;
  longint c0;

  ld = LD_PORT[1];
  start("model counterexample: load killed before its wakeup");
  run(2);
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 1, 3, itag(62), '0));
  tick();
  kill_from(1, 3);
  tick();
  expect_that(!model.load_due[1], "no response owed");
  run(5);
  expect_no_wake(itag(62), c0, cyc - 1, "killed load");
  expect_that(hist[c0+2].cancel[b], "own bit cancelled the cycle after the drop");
endtask

task automatic test_cex_div_confirmed_at_pick();
  int     ld;
  int     b;
  longint c0;
  longint c6;

  ld = LD_PORT[0];
  start("model counterexample: divide whose shadow clears in its pick cycle");
  run(2);
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 1, 1, itag(63), '0));
  run(3);
  respond(0, LR_HIT);
  tick();
  // picked in S0+5, the cycle the load's hit clears its bit
  tick();
  c6 = cyc;
  issue(P_DIV, op(OC_DIV, 1, 2, itag(64), bit_mask(b)));
  tick();
  cur.dv_acc[0] = 1'b1;
  cur.dv_lat[0] = lat_t'(DIV_LAT_MIN);
  run(DIV_LAT_MIN + 2);
  expect_that(hist[c6+2].iq_acc[0], "accept still reported in S+3");
  expect_wake_once(itag(64), c6 - 2 + 64'(DIV_LAT_MIN), c6, cyc - 1, "divide");
endtask

task automatic test_cex_div_report_gate();
  int     lat;
  longint c0;

  lat = DIV_LAT_MIN + 1;
  start("model counterexample: divide killed as the divider accepts it");
  run(2);
  c0 = cyc;
  issue(P_DIV, op(OC_DIV, 1, 7, itag(65), '0));
  tick();
  cur.dv_acc[0] = 1'b1;
  cur.dv_lat[0] = lat_t'(lat);
  kill_from(1, 7);
  run(lat + 2);
  expect_that(!hist[c0+2].iq_acc[0] && !hist[c0+2].iq_rej[0], "no report for a killed divide");
  expect_no_wake(itag(65), c0, cyc - 1, "killed divide");
  expect_that(hist[c0-2+64'(lat)].block[P_DIV][OC_DIV],
              "divider still held until the killed divide ends");
endtask

task automatic test_cex_div_cancelled_in_flight();
  int     ld;
  int     b;
  longint c0;
  longint c5;

  ld = LD_PORT[0];
  start("divide dropped by the shadow kill in S+1");
  run(2);
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 0, 1, itag(66), '0));
  run(3);
  respond(0, LR_MISS);
  tick();
  c5 = cyc;
  issue(P_DIV, op(OC_DIV, 0, 2, itag(67), bit_mask(b)));
  tick();
  expect_that(!model.div_due[0], "divider owes no report");
  run(DIV_LAT_MIN + 2);
  expect_that(!hist[c5+2].iq_acc[0] && !hist[c5+2].iq_rej[0], "no report for a dropped divide");
  expect_that(!hist[c5-1+64'(DIV_LAT_MIN)].block[P_DIV][OC_DIV], "class free after the shortest divide");
endtask

task automatic test_cex_packet_strip();
  int      ld0;
  int      ld1;
  int      b0;
  int      b1;
  longint  c0;
  longint  c1;
  shadow_t s;

  ld0 = LD_PORT[0];
  ld1 = LD_PORT[1];
  start("model counterexample: load picked in the hit cycle of its source");
  run(2);
  c0 = cyc;
  b0 = own_bit(ld0, c0);
  issue(ld0, op(OC_LOAD, 0, 1, itag(68), '0));
  run(3);
  respond(0, LR_HIT);
  tick();
  // picked in S0+5 with the bit confirmed in that cycle
  tick();
  c1 = cyc;
  b1 = own_bit(ld1, c1);
  issue(ld1, op(OC_LOAD, 0, 2, itag(69), bit_mask(b0)));
  run(3);
  respond(1, LR_HIT);
  run(3);
  expect_wake_once(itag(69), c1 + 2, c1, cyc - 1, "dependent load");
  void'(wakes(itag(69), c1 + 2, c1 + 2, s));
  expect_that(s == bit_mask(b1), "wakeup carries the load's own bit and no confirmed bit");
endtask

task automatic test_cex_rebroadcast();
  int     pa;
  longint c1;

  pa = port_of(OC_ALU, P_MUL, P_DIV);
  start("model counterexample: consumer written in its producer's grant cycle");
  run(1);
  ds_write(0, itag(72), 1'b1, 1'b0, 3);
  tick();
  // grant in this cycle, the consumer reads the table in DS now
  lookup(1, 0, itag(72));
  tick();
  c1 = cyc;
  issue(pa, op(OC_ALU, 1, 1, itag(72), '0));
  run(3);
  expect_that(!hist[c1-1].src_ready[1][0] && hist[c1-1].src_prod_valid[1][0],
              "consumer in DS in the grant cycle sees the record");
  expect_wake_once(itag(72), c1, c1 - 1, cyc - 1, "tag broadcast again in S+1");
endtask

task automatic test_cex_throttle_wake();
  int      ld;
  longint  c0;
  longint  c1;
  shadow_t s;

  ld     = LD_PORT[0];
  thresh = 8'd0;
  start("model counterexample: throttled thread wakes on confirmed hit only");
  run(2);
  issue(ld, op(OC_LOAD, 1, 1, itag(73), '0));
  run(3);
  respond(0, LR_BANK);
  tick();
  while (cyc < 258) tick();
  expect_that(hist[cyc-1].throttle[1] && !hist[cyc-1].throttle[0],
              "thread 1 throttled for the next window");

  c0 = cyc;
  issue(ld, op(OC_LOAD, 1, 2, itag(74), '0));
  run(3);
  respond(0, LR_HIT);
  tick();
  c1 = cyc;
  issue(ld, op(OC_LOAD, 1, 3, itag(75), '0));
  run(3);
  respond(0, LR_MISS);
  run(4);
  expect_wake_once(itag(74), c0 + 5, c0, cyc - 1, "throttled load wakes in S+6");
  void'(wakes(itag(74), c0 + 5, c0 + 5, s));
  expect_that(s == '0, "confirmed wakeup has no shadow");
  expect_no_wake(itag(75), c1, cyc - 1, "throttled load that missed");
  thresh = 8'd255;
endtask

task automatic test_cex_ds_wake_bypass();
  int     ld;
  longint c0;
  longint c1;
  int     b;

  ld = LD_PORT[0];
  start("model counterexample: DS lookup in the wakeup cycle");
  run(1);
  ds_write(0, itag(76));
  ds_write(1, itag(77));
  tick();
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 0, 1, itag(76), '0));
  issue(P_MUL, op(OC_MUL, 0, 2, itag(77), '0));
  tick();
  lookup(WIDTH - 1, 1, itag(77));
  tick();
  lookup(WIDTH - 1, 1, itag(76));
  tick();
  respond(0, LR_HIT);
  run(3);
  c1 = c0 + 1;
  expect_that(hist[c1].src_ready[WIDTH-1][1], "multiply result ready in its wakeup cycle");
  expect_that(hist[c0+2].src_ready[WIDTH-1][1] && hist[c0+2].src_shadow[WIDTH-1][1] == bit_mask(b),
              "load result ready with its bit in its wakeup cycle");
endtask

// ---------------------------------------------------------------------------
// Atomic address half on load port 0, answered like a load
// ---------------------------------------------------------------------------
task automatic test_atomic(ld_resp_e kind);
  int      ld;
  int      b;
  int      tid;
  longint  c0;
  shadow_t s;

  ld  = LD_PORT[0];
  tid = NUM_THREADS - 1;
  start($sformatf("atomic outcome %s", kind.name()));
  run(3);

  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_AMO, tid, 30, itag(40), '0));
  run(3);
  respond(0, kind);
  tick();
  run(4);

  expect_wake_once(itag(40), c0 + 2, c0 - 1, cyc - 1, "atomic in S+3");
  void'(wakes(itag(40), c0 + 2, c0 + 2, s));
  expect_that(s == bit_mask(b), "speculative atomic wakeup carries its own bit");
  expect_that(hist[c0+4].clear[b] == (kind == LR_HIT), "atomic hit clears its bit");
  expect_that(hist[c0+4].cancel[b] == (kind != LR_HIT), "atomic miss or conflict cancels its bit");
  expect_that(hist[c0+4].done[b] == (kind != LR_BANK), "atomic freed on hit or miss");
  expect_that(hist[c0+4].replay[b] == (kind == LR_BANK), "atomic re-armed on bank conflict");
endtask

// ---------------------------------------------------------------------------
// Replay count and throttle with more replays in a cycle than three bits hold
// ---------------------------------------------------------------------------
// the lowest class a port executes, writing a register of its file
function automatic pkt_t port_op(int port, int tid, int seq, shadow_t mask);
  op_class_e cls;
  bit        has_dst;
  cls = OC_ALU;
  for (int c = NUM_CLASSES - 1; c >= 0; c--) if (PORT_CLASSES[port][c]) cls = op_class_e'(c);
  has_dst = !(cls inside {OC_STA, OC_STD, OC_STORE});
  return op(cls, tid, seq, (cls inside {OC_FPU, OC_FDIV}) ? ftag(90 + port) : itag(90 + port),
            mask, has_dst);
endfunction

task automatic test_replay_count_wide();
  int     ld0;
  int     ld1;
  int     b0;
  int     b1;
  int     events;
  longint c0;
  longint c5;

  ld0    = LD_PORT[0];
  ld1    = LD_PORT[1];
  events = NUM_PORTS + NUM_LD_PORTS;

  // the window sum of this one cycle is one above the threshold
  thresh = 8'(events - 1);
  start("replays on every port and every load port in one cycle");
  run(3);

  c0 = cyc;
  b0 = own_bit(ld0, c0);
  b1 = own_bit(ld1, c0);
  issue(ld0, op(OC_LOAD, 0, 1, itag(80), '0));
  issue(ld1, op(OC_LOAD, 0, 2, itag(81), '0));
  run(3);
  respond(0, LR_BANK);
  respond(1, LR_BANK);
  tick();

  // both conflicts act as a dependent of the first load leaves on every port
  c5 = cyc;
  for (int p = 0; p < NUM_PORTS; p++) issue(p, port_op(p, 0, 10 + p, bit_mask(b0)));
  run(3);
  while (cyc < 64'(WINDOW) + 2) tick();

  expect_that(hist[c5].replay[b0] && hist[c5].replay[b1], "both loads sent back by bank conflicts");
  expect_that(int'(hist[c5+1].replayed[0]) == events, $sformatf(
              "every dropped packet and both conflicts counted: %0d, expected %0d",
              hist[c5+1].replayed[0], events));
  for (int t = 1; t < NUM_THREADS; t++)
    expect_that(hist[c5+1].replayed[t] == '0, $sformatf("no replay of thread %0d", t));
  expect_that(hist[64'(WINDOW)-1].throttle == '0, "no thread throttled in the first window");
  expect_that(hist[64'(WINDOW)+1].throttle == NUM_THREADS'(1),
              "thread 0 throttled for the next window, one replay above the threshold");
  thresh = 8'd255;
endtask

// ---------------------------------------------------------------------------
// Refills of two loads to x0 in one cycle
// ---------------------------------------------------------------------------
localparam int REFILL_LANE = sf_busy_wake_pkg::L_REFILL;

task automatic test_refill_x0_pair();
  int     ld0;
  int     ld1;
  longint c0;
  longint c5;
  longint cr;

  ld0 = LD_PORT[0];
  ld1 = LD_PORT[1];
  start("refills of two loads to x0 in one cycle");
  run(2);
  c0 = cyc;
  issue(ld0, op(OC_LOAD, 0, 1, itag(0), '0, 1'b0));
  issue(ld1, op(OC_LOAD, 0, 2, itag(0), '0, 1'b0));
  run(3);
  respond(0, LR_MISS);
  respond(1, LR_MISS);
  tick();
  c5 = cyc;
  run(5);

  // each refill names the destination of its load's packet
  cr = cyc;
  cur.refill_valid = '1;
  cur.refill_tag   = '0;
  run(4);

  expect_that(hist[c5].done[own_bit(ld0, c0)] && hist[c5].done[own_bit(ld1, c0)],
              "both loads handed to the load-store queue");
  expect_that(hist[cr+1].wk_valid[REFILL_LANE+:2] == 2'b11 &&
              hist[cr+1].wk_tag[REFILL_LANE] == itag(0) && hist[cr+1].wk_tag[REFILL_LANE+1] == itag(0),
              "both refill lanes name register 0 in the cycle after the refills");
endtask

// ---------------------------------------------------------------------------
// Refill long after a miss, with the replay checker's re-issue rules on
// ---------------------------------------------------------------------------
// The testbench plays the issue queue here: each cancelled dependent is
// issued once more, in the cycle after the refill wakes its source.
localparam int REFILL_GAP = 2500;

task automatic test_refill_late();
  int     ld;
  int     b;
  int     ports[$];
  longint c0;
  longint c5;
  longint cr;
  pkt_t   dep;

  ld = LD_PORT[0];
  for (int p = 0; p < NUM_PORTS && ports.size() < 4; p++) begin
    if (p != ld && (PORT_CLASSES[p][OC_ALU] || PORT_CLASSES[p][OC_LOAD])) ports.push_back(p);
  end

  start("refill long after a miss, dependents issued again after it");
  set_queue_rules(1'b1);
  run(2);
  c0 = cyc;
  b  = own_bit(ld, c0);
  issue(ld, op(OC_LOAD, 0, 10, itag(20), '0));
  run(3);
  respond(0, LR_MISS);
  tick();

  c5 = cyc;
  foreach (ports[k]) begin
    dep = op(PORT_CLASSES[ports[k]][OC_ALU] ? OC_ALU : OC_LOAD, 0, 11 + k, itag(21 + k), bit_mask(b));
    dep.src1 = '{valid: 1'b1, tag: itag(20)};
    issue(ports[k], dep);
  end
  tick();

  // the miss answer came in c5 - 1
  while (cyc < c5 - 1 + 64'(REFILL_GAP)) tick();
  cr = cyc;
  cur.refill_valid[0] = 1'b1;
  cur.refill_tag[0]   = itag(20);
  run(2);

  foreach (ports[k]) begin
    dep = op(PORT_CLASSES[ports[k]][OC_ALU] ? OC_ALU : OC_LOAD, 0, 11 + k, itag(21 + k), '0);
    dep.src1 = '{valid: 1'b1, tag: itag(20)};
    issue(ports[k], dep);
  end
  for (int n = 0; n < 8; n++) begin
    for (int k = 0; k < NUM_LD_PORTS; k++) if (model.load_due[k]) respond(k, LR_HIT);
    tick();
  end
  set_queue_rules(1'b0);

  expect_that(hist[c5].cancel[b] && hist[c5].done[b], "load handed to the load-store queue");
  expect_that(int'(hist[c5+1].replayed[0]) == ports.size(), "every dependent dropped and counted");
  expect_wake_once(itag(20), cr + 1, c5, cyc - 1, "refill");
endtask

// ---------------------------------------------------------------------------
// Empty DS lanes with stale payload
// ---------------------------------------------------------------------------
task automatic test_ds_empty_lanes();
  start("empty DS lanes with an integer third source");
  run(1);
  ds_write(0, ftag(52));
  tick();
  for (int n = 0; n < 4; n++) begin
    for (int i = 1; i < WIDTH; i++) begin
      cur.src_tag[i][0] = ftag(40 + i);
      cur.src_tag[i][2] = itag(40 + i);
    end
    lookup(0, 2, ftag(52));
    tick();
  end
  run(1);
  expect_that(!hist[cyc-2].src_ready[0][2], "third source of the valid lane looked up in the FP table");
endtask
