// =============================================================================
// tb_sched_random.svh : random traffic against the reference model
// =============================================================================

localparam int INT_RANGE = 64;
localparam int FP_RANGE = 48;
localparam int RECENT = 8;
localparam int ALLOC_MAX = 12;
localparam int SEQ_MOD = 1 << SEQ_W;

typedef struct {
  ptag_t  tag;
  tid_t   tid;
  seq_t   seq;
  longint at;
} refill_t;

int seq_next[NUM_THREADS];
int tag_next[NUM_THREADS][2];
ptag_t alloc_q[NUM_THREADS][2][$];
ptag_t recent[NUM_THREADS][$];
longint tag_busy[ptag_t];
longint env_div[2];
refill_t refill_q[$];
int taken_missed;

function automatic bit chance(int percent);
  return ($urandom % 100) < percent;
endfunction

function automatic ptag_t pool_tag(int tid, int file);
  int range;
  range = (file == 0) ? INT_RANGE : FP_RANGE;
  return (file == 0) ? itag(
      1 + tid * range + ($urandom % range)
  ) : ftag(
      1 + tid * range + ($urandom % range)
  );
endfunction

// the next register of the thread's range with no producer in flight
function automatic bit next_free_tag(int tid, int file, output ptag_t tag);
  int range;
  range = (file == 0) ? INT_RANGE : FP_RANGE;
  for (int n = 0; n < range; n++) begin
    int r;
    r = 1 + tid * range + tag_next[tid][file];
    tag_next[tid][file] = (tag_next[tid][file] + 1) % range;
    tag = (file == 0) ? itag(r) : ftag(r);
    if (!tag_busy.exists(tag) || tag_busy[tag] < cyc) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int result_file(op_class_e cls);
  case (cls)
    OC_ALU, OC_MUL, OC_DIV, OC_LOAD, OC_SYS, OC_AMO: return 0;
    OC_FPU, OC_FDIV:                                 return 1;
    default:                                         return -1;
  endcase
endfunction

// ---------------------------------------------------------------------------
// Picks of this cycle, sent as packets in the next
// ---------------------------------------------------------------------------
function automatic void random_pick();
  for (int p = 0; p < NUM_PORTS; p++) begin
    op_class_e cls;
    int        tid;
    int        file;
    pkt_t      pkt;
    bit        rdy;
    shadow_t   shadow;

    if (!chance(60)) continue;
    do cls = op_class_e'($urandom % NUM_CLASSES); while (!PORT_CLASSES[p][cls]);
    if (cls == OC_AMO && !chance(20)) continue;
    if (sched.block[p][cls]) continue;

    tid = $urandom % NUM_THREADS;
    pkt = '0;
    pkt.cls = cls;
    pkt.tid = tid_t'(tid);
    pkt.seq = seq_t'(seq_next[tid]);

    // one source, ready by the table as the pick sees it
    if (recent[tid].size() > 0 && chance(70)) begin
      model.peek(recent[tid][$urandom%recent[tid].size()], rdy, shadow);
      if (!rdy) continue;
      if ((shadow & sched.cancel_mask) != '0) continue;
      pkt.shadow = shadow;
    end

    file = result_file(cls);
    if (file >= 0 && alloc_q[tid][file].size() > 0 && chance(90)) begin
      pkt.dst.valid = 1'b1;
      pkt.dst.tag = alloc_q[tid][file].pop_front();
      tag_busy[pkt.dst.tag] = cyc + 64'(DIV_LAT_MAX) + 30;
      recent[tid].push_back(pkt.dst.tag);
      if (recent[tid].size() > RECENT) void'(recent[tid].pop_front());
    end

    seq_next[tid] = (seq_next[tid] + 1) % SEQ_MOD;
    nxt.iss_valid[p] = 1'b1;
    nxt.iss_pkt[p] = pkt;
  end
endfunction

// ---------------------------------------------------------------------------
// Everything else of the next cycle
// ---------------------------------------------------------------------------
function automatic void random_inputs();
  // kills, rare, from a recent sequence number
  for (int t = 0; t < NUM_THREADS; t++) begin
    if (chance(1)) begin
      int k;
      k = (seq_next[t] + SEQ_MOD - int'($urandom % 6)) % SEQ_MOD;
      kill_from(t, k);
      seq_next[t] = k;
      for (int i = refill_q.size() - 1; i >= 0; i--) begin
        if (refill_q[i].tid == tid_t'(t) && seq_at_or_after(refill_q[i].seq, seq_t'(k)))
          refill_q.delete(i);
      end
    end
  end

  // destinations written in DS
  for (int i = 0; i < WIDTH; i++) begin
    int    t;
    int    f;
    ptag_t tag;
    if (!chance(35)) continue;
    t = $urandom % NUM_THREADS;
    f = chance(70) ? 0 : 1;
    if (alloc_q[t][f].size() >= ALLOC_MAX) continue;
    if (!next_free_tag(t, f, tag)) continue;
    tag_busy[tag] = cyc + 2;
    // only one-cycle integer ops record a producer entry
    ds_write(i, tag, f == 0 && chance(30), chance(50), $urandom % IQ_MAX);
    alloc_q[t][f].push_back(tag);
  end

  // lookups
  for (int i = 0; i < WIDTH; i++) begin
    for (int j = 0; j < NSRC; j++) begin
      // a third source is FP or p0
      if (chance(5)) lookup(i, j, (j < 2 && chance(50)) ? itag(0) : ftag(0));
      else lookup(i, j, pool_tag($urandom % NUM_THREADS, (j < 2 && chance(70)) ? 0 : 1));
    end

    // an empty lane keeps stale payload, which may name any file
    if (chance(15)) begin
      cur.ds_valid[i]   = 1'b0;
      cur.src_tag[i][2] = pool_tag($urandom % NUM_THREADS, $urandom % 2);
    end
  end

  // load-store queue answers every load it still holds
  for (int k = 0; k < NUM_LD_PORTS; k++) begin
    if (model.load_due[k]) begin
      int r;
      r = $urandom % 100;
      respond(k, (r < 70) ? LR_HIT : (r < 85) ? LR_MISS : LR_BANK);
    end
  end

  // dividers: busy until the writeback of the divide they took
  for (int d = 0; d < 2; d++) begin
    if (model.div_due[d]) begin
      if (env_div[d] <= cyc - 1 && chance(85)) begin
        int lat;
        lat = sched_ref::lat_min(d) + int'($urandom % (DIV_LAT_MAX - sched_ref::lat_min(d) + 1));
        cur.dv_acc[d] = 1'b1;
        cur.dv_lat[d] = lat_t'(lat);
        env_div[d] = cyc - 2 + 64'(lat) + 1;
      end else begin
        cur.dv_rej[d] = 1'b1;
      end
    end
  end

  // refills of missed loads, a few cycles later
  while (taken_missed < model.missed.size()) begin
    flight_t m;
    m = model.missed[taken_missed];
    taken_missed++;
    if (m.dst.valid)
      refill_q.push_back('{m.dst.tag, m.tid, m.seq, cyc + 2 + longint'(int'($urandom % 14))});
  end
  for (int k = 0; k < NUM_LD_PORTS; k++) begin
    foreach (refill_q[i]) begin
      if (refill_q[i].at <= cyc) begin
        cur.refill_valid[k] = 1'b1;
        cur.refill_tag[k]   = refill_q[i].tag;
        refill_q.delete(i);
        break;
      end
    end
  end
endfunction

task automatic test_random(int unsigned seed, int cycles);
  void'($urandom(seed));
  thresh = 8'd8;
  start($sformatf("random traffic, seed %0d", seed));
  for (int t = 0; t < NUM_THREADS; t++) begin
    seq_next[t]    = 0;
    tag_next[t][0] = 0;
    tag_next[t][1] = 0;
    alloc_q[t][0].delete();
    alloc_q[t][1].delete();
    recent[t].delete();
  end
  tag_busy.delete();
  refill_q.delete();
  env_div       = '{0, 0};
  taken_missed  = 0;
  seen_cancel   = 0;
  seen_clear    = 0;
  seen_replay   = 0;
  seen_kill     = 0;
  seen_acc      = 0;
  seen_rej      = 0;
  seen_wake     = 0;
  seen_throttle = 0;
  random_mode   = 1'b1;
  random_inputs();
  run(cycles);
  random_mode = 1'b0;
  $display(
      "tb_sched: seed %0d: %0d wakeups, %0d cancels, %0d hit clears, %0d load replays, %0d kills,",
      seed, seen_wake, seen_cancel, seen_clear, seen_replay, seen_kill);
  $display(
      "tb_sched: seed %0d: %0d divider accepts and %0d rejects reported, %0d thread-cycles throttled",
      seed, seen_acc, seen_rej, seen_throttle);
  expect_that(
      seen_cancel > 0 && seen_clear > 0 && seen_replay > 0 && seen_kill > 0 && seen_acc > 0 &&
                seen_rej > 0 && seen_throttle > 0,
      "random traffic reached every kind of event");
  thresh = 8'd255;
endtask
