// =============================================================================
// sf_tb_replay_mon.svh : cancel and reissue checks at the ports
// =============================================================================

// A cancel is a packet dropped by the shadow kill on its port, a bank
// conflict answer to a load, or a divider reject. Every cancel must be
// followed by exactly one more packet of the same op before the op retires,
// unless a kill removes it. A tag is unwritten from a load's miss or bank
// conflict answer until its refill or hit, and from the shadow drop of its
// producer until the producer issues again. A packet that reads an unwritten
// tag must be dropped by the shadow kill on its port, so every dependent of
// a missed load is cancelled no later than one cycle after the response.
class sf_tb_replay_mon;

  localparam int LOAD_TO_RESPONSE = 3;    // port cycle to response cycle
  localparam int DIV_TO_REPORT    = 1;

  typedef struct {
    int     tid;
    seq_t   seq;
    longint since;
    bit     from_load;
  } unwritten_t;

  typedef struct {
    bit      valid;
    int      tid;
    seq_t    seq;
    rob_id_t rob;
    psrc_t   dst;
  } sent_load_t;

  virtual sf_tb_if vif;
  int              owed   [int];
  bit              seen   [int];
  unwritten_t      tags   [int];
  sent_load_t      loads  [NUM_PORTS][LOAD_TO_RESPONSE+1];
  int              div_key [2][DIV_TO_REPORT+1];
  longint          skill_due [$];

  longint          packets;
  longint          port_packets [NUM_PORTS];
  longint          cancels;
  longint          cancels_of [NUM_THREADS];
  longint          reissues;
  longint          reissues_of [NUM_THREADS];
  longint          escapes;

  function new(virtual sf_tb_if vif);
    this.vif = vif;
  endfunction

  function void reset();
    owed.delete();
    seen.delete();
    tags.delete();
    skill_due.delete();
    foreach (loads[p, k]) loads[p][k].valid = 1'b0;
    foreach (div_key[d, k]) div_key[d][k] = -1;
    packets  = 0;
    foreach (port_packets[p]) port_packets[p] = 0;
    cancels  = 0;
    foreach (cancels_of[t]) cancels_of[t] = 0;
    reissues = 0;
    foreach (reissues_of[t]) reissues_of[t] = 0;
    escapes  = 0;
  endfunction

  static function int op_key(int tid, seq_t seq, bit data_part);
    return (tid * 2 + int'(data_part)) * 1024 + int'(seq);
  endfunction

  static function int tag_key(ptag_t tag);
    return int'(tag);
  endfunction

  function bit killed_now(int tid, seq_t seq);
    return vif.kill_valid[tid] && seq_at_or_after(seq, vif.kill_seq[tid]);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units have driven their inputs
  // ---------------------------------------------------------------------------
  function void step();
    sent_load_t responded [NUM_LD_PORTS];

    // Loads answered this cycle were sent three cycles ago
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = LOAD_TO_RESPONSE; k > 0; k--) loads[p][k] = loads[p][k-1];
      loads[p][0].valid = 1'b0;
    end
    for (int l = 0; l < NUM_LD_PORTS; l++) responded[l] = loads[LD_PORT[l]][LOAD_TO_RESPONSE];
    for (int d = 0; d < 2; d++) begin
      for (int k = DIV_TO_REPORT; k > 0; k--) div_key[d][k] = div_key[d][k-1];
      div_key[d][0] = -1;
    end

    kills();
    check_skill();
    for (int p = 0; p < NUM_PORTS; p++)
      if (vif.is_valid[p]) packet(p);
    responses(responded);
    dividers();
    retires();
  endfunction

  function void kills();
    int keys [$];

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!vif.kill_valid[t]) continue;
      keys.delete();
      foreach (seen[k])
        if (k / 2048 == t && seq_at_or_after(seq_t'(k % 1024), vif.kill_seq[t])) keys.push_back(k);
      foreach (keys[i]) begin
        seen.delete(keys[i]);
        owed.delete(keys[i]);
      end
      keys.delete();
      foreach (tags[k])
        if (tags[k].tid == t && seq_at_or_after(tags[k].seq, vif.kill_seq[t])) keys.push_back(k);
      foreach (keys[i]) tags.delete(keys[i]);
    end
  endfunction

  // A miss or bank conflict answer is followed by a shadow kill
  function void check_skill();
    while (skill_due.size() > 0 && skill_due[0] < tb_cycle) void'(skill_due.pop_front());
    if (skill_due.size() > 0 && skill_due[0] == tb_cycle) begin
      if (vif.skill_mask == '0)
        tb_error("no shadow kill in the cycle after a load miss or bank conflict");
      while (skill_due.size() > 0 && skill_due[0] == tb_cycle) void'(skill_due.pop_front());
    end
  endfunction

  function void packet(int p);
    pkt_t  k       = vif.is_pkt[p];
    int    tid     = int'(k.tid);
    bit    data    = (k.cls == OC_STD);
    int    key     = op_key(tid, k.seq, data);
    bit    dropped = (k.shadow & vif.skill_mask) != '0;
    psrc_t sources [3];

    if (tid >= NUM_THREADS || killed_now(tid, k.seq)) return;
    packets++;
    port_packets[p]++;

    // One more packet per cancel
    if (seen.exists(key)) begin
      if (owed.exists(key) && owed[key] > 0) begin
        owed[key]--;
        reissues++;
        reissues_of[tid]++;
      end else begin
        tb_error($sformatf("port %0d: thread %0d seq %0d issued again with no cancel owed", p,
                           tid, k.seq));
      end
    end
    seen[key] = 1'b1;
    if (dropped) begin
      owed[key] = owed.exists(key) ? owed[key] + 1 : 1;
      cancels++;
      cancels_of[tid]++;
    end

    // Sources that nothing has written yet
    sources = '{k.src1, k.src2, k.src3};
    foreach (sources[i])
      if (sources[i].valid && tags.exists(tag_key(sources[i].tag)) && !dropped) begin
        unwritten_t u = tags[tag_key(sources[i].tag)];
        escapes++;
        tb_error($sformatf("port %0d: thread %0d seq %0d reads %s%0d, unwritten since cycle %0d (thread %0d seq %0d), and was not cancelled",
                           p, tid, k.seq, sources[i].tag.fp ? "f" : "p", sources[i].tag.preg,
                           u.since, u.tid, u.seq));
      end

    // Destinations
    if (k.dst.valid && k.dst.tag != TAG_ZERO) begin
      if (dropped) begin
        unwritten_t u;
        u.tid       = tid;
        u.seq       = k.seq;
        u.since     = tb_cycle;
        u.from_load = 1'b0;
        tags[tag_key(k.dst.tag)] = u;
      end else if (!(k.cls inside {OC_LOAD, OC_AMO})) begin
        tags.delete(tag_key(k.dst.tag));
      end
    end
    if (!dropped && k.cls inside {OC_LOAD, OC_AMO}) begin
      loads[p][0].valid = 1'b1;
      loads[p][0].tid   = tid;
      loads[p][0].seq   = k.seq;
      loads[p][0].rob   = k.rob;
      loads[p][0].dst   = k.dst;
    end
    if (!dropped && k.cls == OC_DIV) div_key[0][0] = key;
    if (!dropped && k.cls == OC_FDIV) div_key[1][0] = key;
  endfunction

  function void responses(sent_load_t responded [NUM_LD_PORTS]);
    for (int l = 0; l < NUM_LD_PORTS; l++) begin
      sent_load_t s = responded[l];
      if (vif.refill_valid[l]) tags.delete(tag_key(vif.refill_tag[l]));
      if (!vif.ld_resp_valid[l] || !s.valid) continue;
      if (int'(vif.ld_resp_tid[l]) != s.tid || vif.ld_resp_rob[l] != s.rob) continue;
      if (killed_now(s.tid, s.seq)) continue;
      if (vif.ld_resp_kind[l] == LR_HIT) begin
        if (s.dst.valid) tags.delete(tag_key(s.dst.tag));
        continue;
      end
      skill_due.push_back(tb_cycle + 1);
      if (vif.ld_resp_kind[l] == LR_BANK) begin
        int key = op_key(s.tid, s.seq, 1'b0);
        owed[key] = owed.exists(key) ? owed[key] + 1 : 1;
        cancels++;
        cancels_of[s.tid]++;
      end
      if (s.dst.valid && s.dst.tag != TAG_ZERO) begin
        unwritten_t u;
        u.tid       = s.tid;
        u.seq       = s.seq;
        u.since     = tb_cycle;
        u.from_load = 1'b1;
        tags[tag_key(s.dst.tag)] = u;
      end
    end
  endfunction

  function void dividers();
    bit reject [2] = '{vif.div_rej, vif.fdiv_rej};
    for (int d = 0; d < 2; d++) begin
      int key = div_key[d][DIV_TO_REPORT];
      if (!reject[d]) continue;
      if (key < 0) begin
        tb_error("divider reject with no divide packet one cycle before");
        continue;
      end
      if (!seen.exists(key)) continue;
      owed[key] = owed.exists(key) ? owed[key] + 1 : 1;
      cancels++;
      cancels_of[key / 2048]++;
    end
  endfunction

  // Retire is at the end of the cycle's checks, after the kills
  function void retires();
    for (int w = 0; w < WIDTH; w++) begin
      retire_t r = vif.rt[w];
      if (!vif.rt_valid[w]) continue;
      for (int data = 0; data < 2; data++) begin
        int key = op_key(int'(r.tid), r.seq, data[0]);
        if (owed.exists(key) && owed[key] > 0)
          tb_error($sformatf("thread %0d seq %0d retired with %0d cancels not issued again",
                             r.tid, r.seq, owed[key]));
        owed.delete(key);
        seen.delete(key);
      end
    end
  endfunction

endclass
