// =============================================================================
// sf_iq_model_pkg.sv : reference model of the issue queues
// =============================================================================

package sf_iq_model_pkg;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int NSRC = 3;
  localparam int NWK = 16;
  localparam int MAX_LANES = (WIDTH < 4) ? WIDTH : 4;
  localparam int Q_DATA = HAS_STD ? Q_STD : 0;
  localparam int RET_MAX = (1 << (SLOT_W + 1)) - 1;
  localparam int SLOT_NOW_W = $clog2(SHADOW_SLOTS);

  // ---------------------------------------------------------------------------
  // One cycle of unit inputs
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [WIDTH-1:0]                      ds_valid;
    queue_t [WIDTH-1:0]                    ds_queue;
    port_t [WIDTH-1:0]                     ds_port;
    tid_t [WIDTH-1:0]                      ds_tid;
    seq_t [WIDTH-1:0]                      ds_seq;
    rob_id_t [WIDTH-1:0]                   ds_rob;
    op_class_e [WIDTH-1:0]                 ds_cls;
    func_t [WIDTH-1:0]                     ds_func;
    psrc_t [WIDTH-1:0][NSRC-1:0]           ds_src;
    logic [WIDTH-1:0][NSRC-1:0]            ds_ready;
    shadow_t [WIDTH-1:0][NSRC-1:0]         ds_shadow;
    logic [WIDTH-1:0][NSRC-1:0]            ds_prod_valid;
    logic [WIDTH-1:0][NSRC-1:0]            ds_prod_b;
    iq_idx_t [WIDTH-1:0][NSRC-1:0]         ds_prod_idx;
    psrc_t [WIDTH-1:0]                     ds_dst;
    logic [WIDTH-1:0]                      ds_ckpt_valid;
    ckpt_id_t [WIDTH-1:0]                  ds_ckpt;
    logic [WIDTH-1:0]                      ds_std_valid;
    psrc_t [WIDTH-1:0]                     ds_std_src;
    logic [WIDTH-1:0]                      ds_std_ready;
    shadow_t [WIDTH-1:0]                   ds_std_shadow;
    logic [WIDTH-1:0]                      ds_std_prod_valid;
    logic [WIDTH-1:0]                      ds_std_prod_b;
    iq_idx_t [WIDTH-1:0]                   ds_std_prod_idx;
    logic [NWK-1:0]                        wk_valid;
    ptag_t [NWK-1:0]                       wk_tag;
    shadow_t [NWK-1:0]                     wk_shadow;
    logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] block;
    logic                                  div_acc;
    logic                                  div_rej;
    logic                                  fdiv_acc;
    logic                                  fdiv_rej;
    logic [SLOT_NOW_W-1:0]                 slot_now;
    shadow_t                               cancel_mask;
    shadow_t                               clear_mask;
    logic [SHADOW_W-1:0]                   ld_done;
    logic [SHADOW_W-1:0]                   ld_replay;
    logic [NUM_THREADS-1:0]                kill_valid;
    seq_t [NUM_THREADS-1:0]                kill_seq;
    logic [NUM_PORTS-1:0]                  fence;
  } in_t;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  typedef struct {
    psrc_t   tag;
    bit      ready;
    shadow_t mask;
    bit      prod_valid;
    bit      prod_b;
    int      prod_idx;
  } msrc_t;

  typedef struct {
    bit        valid;
    bit        issued;
    tid_t      tid;
    seq_t      seq;
    rob_id_t   rob;
    op_class_e cls;
    func_t     func;
    int        port;
    psrc_t     dst;
    bit        ckpt_valid;
    ckpt_id_t  ckpt;
    msrc_t     src[NSRC];
    longint    age;
    bit        sent;
    bit        resp;
    bit        acc;
    longint    pick_cycle;
    int        own;
    int        pick_port;
  } ment_t;

  // a pick the testbench answers later
  typedef struct {
    int        port;
    op_class_e cls;
    int        own;
    longint    cycle;
  } pick_t;

  // ---------------------------------------------------------------------------
  // Class and port rules
  // ---------------------------------------------------------------------------
  function automatic bit runs_on(int p, op_class_e c);
    if (c == OC_STORE) return PORT_CLASSES[p][OC_STA] && PORT_CLASSES[p][OC_STD];
    if (int'(c) >= NUM_CLASSES) return 0;
    return PORT_CLASSES[p][c];
  endfunction

  function automatic bit class_blocked(in_t in, int p, op_class_e c);
    if (c == OC_STORE) return in.block[p][OC_STA] || in.block[p][OC_STD];
    return in.block[p][c];
  endfunction

  function automatic bit is_load(op_class_e c);
    return c == OC_LOAD || c == OC_AMO;
  endfunction

  function automatic bit is_store(op_class_e c);
    return c == OC_STA || c == OC_STORE;
  endfunction

  function automatic bit is_divide(op_class_e c);
    return c == OC_DIV || c == OC_FDIV;
  endfunction

  function automatic bit hits(in_t in, tid_t t, seq_t s);
    seq_t diff;
    diff = s - in.kill_seq[t];
    return in.kill_valid[t] && !diff[SEQ_W-1];
  endfunction

  function automatic int load_port_index(int p);
    for (int i = 0; i < NUM_LD_PORTS; i++) if (LD_PORT[i] == p) return i;
    return 0;
  endfunction

  // cycles a port stays busy after a pick, from the longest class it runs
  function automatic int flight_of(int p);
    int lat;
    lat = LAT_ALU;
    if (PORT_CLASSES[p][OC_MUL] && LAT_MUL > lat) lat = LAT_MUL;
    if ((PORT_CLASSES[p][OC_LOAD] || PORT_CLASSES[p][OC_AMO]) && LAT_LOAD > lat) lat = LAT_LOAD;
    if (PORT_CLASSES[p][OC_FPU] && LAT_FMA > lat) lat = LAT_FMA;
    if (PORT_CLASSES[p][OC_DIV] || PORT_CLASSES[p][OC_FDIV]) lat = DIV_LAT_MAX;
    return lat;
  endfunction

  // the store data lanes seen as the slots of the STD queue, each with the
  // thread, sequence number, ROB entry and function of its slot
  function automatic in_t std_view(in_t in);
    in_t v;
    v = in;
    for (int s = 0; s < WIDTH; s++) begin
      v.ds_valid[s]         = in.ds_std_valid[s];
      v.ds_queue[s]         = queue_t'(Q_DATA);
      v.ds_port[s]          = port_t'(P_STD);
      v.ds_cls[s]           = OC_STD;
      v.ds_src[s]           = '0;
      v.ds_ready[s]         = '0;
      v.ds_shadow[s]        = '0;
      v.ds_prod_valid[s]    = '0;
      v.ds_prod_b[s]        = '0;
      v.ds_prod_idx[s]      = '0;
      v.ds_src[s][0]        = in.ds_std_src[s];
      v.ds_ready[s][0]      = in.ds_std_ready[s];
      v.ds_shadow[s][0]     = in.ds_std_shadow[s];
      v.ds_prod_valid[s][0] = in.ds_std_prod_valid[s];
      v.ds_prod_b[s][0]     = in.ds_std_prod_b[s];
      v.ds_prod_idx[s][0]   = in.ds_std_prod_idx[s];
      v.ds_dst[s]           = '0;
      v.ds_ckpt_valid[s]    = 1'b0;
      v.ds_ckpt[s]          = '0;
    end
    return v;
  endfunction

  function automatic int thread_rank(int t, longint cycle);
    return (t - int'(cycle % NUM_THREADS) + NUM_THREADS) % NUM_THREADS;
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class iq_model;
    ment_t  ent         [NUM_QUEUES] [     IQ_MAX];
    longint cycle;

    // registered outputs
    bit     iss_valid   [ NUM_PORTS];
    pkt_t   iss_pkt     [ NUM_PORTS];
    int     iss_idx     [ NUM_PORTS];
    int     occ         [NUM_QUEUES] [NUM_THREADS];
    int     free_cnt    [NUM_QUEUES];
    int     ld_stage;
    int     st_stage;
    int     ld_pend;
    int     st_pend;
    int     ld_ret;
    int     st_ret;
    int     flight      [ NUM_PORTS];

    // combinational result of the last step
    int     idx         [     WIDTH];

    // picks of the last step, for the testbench's responses
    pick_t  picks       [         $];

    // coverage of the behaviours the tests must reach
    int     cov[string];

    function new();
      reset();
    endfunction

    function void hit(string name);
      if (cov.exists(name)) cov[name]++;
      else cov[name] = 1;
    endfunction

    function void reset();
      cycle = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int e = 0; e < IQ_MAX; e++) ent[q][e] = '{cls: OC_ALU, default: '0};
        for (int t = 0; t < NUM_THREADS; t++) occ[q][t] = 0;
        free_cnt[q] = Q_ENTRIES[q];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        iss_valid[p] = 0;
        iss_pkt[p]   = '0;
        iss_idx[p]   = 0;
        flight[p]    = 0;
      end
      ld_stage = 0;
      st_stage = 0;
      ld_pend  = 0;
      st_pend  = 0;
      ld_ret   = 0;
      st_ret   = 0;
      picks.delete();
    endfunction

    function bit port_busy(int p);
      int q;
      q = PORT_QUEUE[p];
      if (iss_valid[p] || flight[p] != 0) return 1;
      for (int e = 0; e < Q_ENTRIES[q]; e++) begin
        if (ent[q][e].valid && ent[q][e].issued && ent[q][e].pick_port == p) return 1;
      end
      return 0;
    endfunction

    function int free_entries(int q);
      int n;
      n = 0;
      for (int e = 0; e < Q_ENTRIES[q]; e++) if (!ent[q][e].valid) n++;
      return n;
    endfunction

    function shadow_t entry_mask(int q, int e, shadow_t clear);
      shadow_t m;
      m = '0;
      for (int i = 0; i < NSRC; i++) m |= ent[q][e].src[i].mask;
      return m & ~clear;
    endfunction

    function bit cancelled(int q, int e, shadow_t cancel);
      for (int i = 0; i < NSRC; i++) if ((ent[q][e].src[i].mask & cancel) != '0) return 1;
      return 0;
    endfunction

    function bit routed(in_t in, int q, int e, int p);
      int sib;
      if (ent[q][e].port == p && !in.fence[p]) return 1;
      sib = PORT_SIBLING[p];
      return sib >= 0 && ent[q][e].port == sib && in.fence[sib] && !in.fence[p];
    endfunction

    function bit requests(in_t in, int q, int e, int p);
      if (!ent[q][e].valid || ent[q][e].issued) return 0;
      for (int i = 0; i < NSRC; i++) begin
        if (ent[q][e].src[i].tag.valid && !ent[q][e].src[i].ready) return 0;
      end
      if (!routed(in, q, e, p)) return 0;
      if (!runs_on(p, ent[q][e].cls) || class_blocked(in, p, ent[q][e].cls)) return 0;
      return 1;
    endfunction

    // waiting and ready, bound to the sibling and runnable here
    function bit spare_requests(in_t in, int q, int e, int p, int sib);
      if (!ent[q][e].valid || ent[q][e].issued) return 0;
      for (int i = 0; i < NSRC; i++) begin
        if (ent[q][e].src[i].tag.valid && !ent[q][e].src[i].ready) return 0;
      end
      if (ent[q][e].port != sib || in.fence[p]) return 0;
      if (!runs_on(p, ent[q][e].cls) || class_blocked(in, p, ent[q][e].cls)) return 0;
      return 1;
    endfunction

    function pkt_t packet(int q, int e, shadow_t clear);
      pkt_t k;
      k            = '0;
      k.tid        = ent[q][e].tid;
      k.seq        = ent[q][e].seq;
      k.rob        = ent[q][e].rob;
      k.cls        = ent[q][e].cls;
      k.func       = ent[q][e].func;
      k.src1       = ent[q][e].src[0].tag;
      k.src2       = ent[q][e].src[1].tag;
      k.src3       = ent[q][e].src[2].tag;
      // a store data half carries its source in the data field
      if (k.cls == OC_STD) begin
        k.src1 = '0;
        k.src2 = ent[q][e].src[0].tag;
      end
      k.dst        = ent[q][e].dst;
      k.shadow     = entry_mask(q, e, clear);
      k.ckpt_valid = ent[q][e].ckpt_valid;
      k.ckpt       = ent[q][e].ckpt;
      return k;
    endfunction

    // -------------------------------------------------------------------------
    // One clock cycle
    // -------------------------------------------------------------------------
    function void step(in_t in);
      ment_t nxt      [NUM_QUEUES] [IQ_MAX];
      bit    killed   [NUM_QUEUES] [IQ_MAX];
      int    grant    [ NUM_PORTS];
      bit    pick     [ NUM_PORTS];
      pkt_t  pkt      [ NUM_PORTS];
      int    lane_slot[NUM_QUEUES] [     $];
      int    free_list[         $];
      int    ld_kills;
      int    st_kills;
      int    total;

      picks.delete();

      // kills
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int e = 0; e < Q_ENTRIES[q]; e++) begin
          killed[q][e] = ent[q][e].valid && hits(in, ent[q][e].tid, ent[q][e].seq);
        end
      end

      // pickers, oldest requester first
      for (int p = 0; p < NUM_PORTS; p++) begin
        int q;
        q        = PORT_QUEUE[p];
        grant[p] = -1;
        for (int e = 0; e < Q_ENTRIES[q]; e++) begin
          if (requests(in, q, e, p) && (grant[p] < 0 || ent[q][e].age < ent[q][grant[p]].age)) begin
            grant[p] = e;
          end
        end
      end

      // a port with no request takes the youngest op of its sibling that has
      // an older request of the sibling ahead of it
      for (int p = 0; p < NUM_PORTS; p++) begin
        int q;
        int sib;
        int cand;
        q    = PORT_QUEUE[p];
        sib  = PORT_SIBLING[p];
        cand = -1;
        if (grant[p] >= 0 || sib < 0) continue;
        for (int e = 0; e < Q_ENTRIES[q]; e++) begin
          if (!spare_requests(in, q, e, p, sib)) continue;
          if (cand < 0 || ent[q][e].age > ent[q][cand].age) cand = e;
        end
        if (cand < 0) continue;
        for (int e = 0; e < Q_ENTRIES[q]; e++) begin
          if (requests(in, q, e, sib) && ent[q][e].age < ent[q][cand].age) grant[p] = cand;
        end
        if (grant[p] >= 0) hit("spare_pick");
        else hit("spare_held");
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        int q;
        q = PORT_QUEUE[p];
        // a killed or cancelled winner loses its packet, the port idles
        pick[p] = grant[p] >= 0 && !killed[q][grant[p]] && !cancelled(q, grant[p], in.cancel_mask);
        pkt[p]  = (grant[p] >= 0) ? packet(q, grant[p], in.clear_mask) : '0;
        if (grant[p] >= 0 && killed[q][grant[p]]) hit("killed_grant");
        if (grant[p] >= 0 && !killed[q][grant[p]] && !pick[p]) hit("cancelled_grant");
        if (pick[p] && ent[q][grant[p]].port != p && in.fence[ent[q][grant[p]].port]) hit("fence_takeover");
        if (pick[p] && (is_load(ent[q][grant[p]].cls) || is_divide(ent[q][grant[p]].cls))) begin
          picks.push_back('{p, ent[q][grant[p]].cls,
                          load_port_index(p) * SHADOW_SLOTS + int'(in.slot_now), cycle});
        end
      end

      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int e = 0; e < Q_ENTRIES[q]; e++) begin
          if (ent[q][e].valid && !ent[q][e].issued && cancelled(
                  q, e, in.cancel_mask
              ) && !killed[q][e]) begin
            bit ready_all;
            ready_all = 1;
            for (int i = 0; i < NSRC; i++) begin
              if (ent[q][e].src[i].tag.valid && !ent[q][e].src[i].ready) ready_all = 0;
            end
            if (ready_all) hit("cancel_blocks_pick");
          end
        end
      end

      // dispatch lanes take the lowest free entries
      for (int q = 0; q < NUM_QUEUES; q++) lane_slot[q] = {};
      for (int s = 0; s < WIDTH; s++) begin
        idx[s] = 0;
        if (in.ds_valid[s]) lane_slot[in.ds_queue[s]].push_back(s);
        if (HAS_STD && in.ds_std_valid[s]) lane_slot[Q_DATA].push_back(s);
      end

      nxt = ent;
      ld_kills = 0;
      st_kills = 0;

      // -----------------------------------------------------------------------
      // Entries
      // -----------------------------------------------------------------------
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int e = 0; e < Q_ENTRIES[q]; e++) begin
          ment_t cur;
          ment_t upd;
          bit    picked;
          int    pick_port;
          bit    any_cancel;
          cur = ent[q][e];
          upd = cur;
          if (!cur.valid) continue;

          if (killed[q][e]) begin
            upd.valid  = 0;
            upd.issued = 0;
            if (is_load(cur.cls) && !cur.sent) ld_kills++;
            if (is_store(cur.cls) && !cur.sent) st_kills++;
            if (cancelled(q, e, in.cancel_mask)) hit("kill_beats_cancel");
            hit("kill_entry");
            nxt[q][e] = upd;
            continue;
          end

          // sources
          any_cancel = 0;
          for (int i = 0; i < NSRC; i++) begin
            msrc_t s;
            bit    chit;
            bit    prod_wake;
            bit    prod_drop;
            bit    tag_wake;
            shadow_t prod_mask;
            shadow_t tag_mask;
            s    = cur.src[i];
            chit = (s.mask & in.cancel_mask) != '0;
            if (chit) any_cancel = 1;
            prod_wake = 0;
            prod_drop = 0;
            prod_mask = '0;
            if (s.prod_valid) begin
              int pq;
              pq = s.prod_b ? Q_INT_B : Q_INT_A;
              for (int p = Q_PORT0[pq]; p < Q_PORT0[pq] + Q_PORTS[pq]; p++) begin
                if (grant[p] == s.prod_idx) begin
                  prod_wake = pick[p];
                  prod_drop = !pick[p];
                  prod_mask = pkt[p].shadow;
                end
              end
            end
            tag_wake = 0;
            tag_mask = '0;
            for (int w = 0; w < NWK; w++) begin
              if (in.wk_valid[w] && s.tag.valid && in.wk_tag[w] == s.tag.tag &&
                  (in.wk_shadow[w] & in.cancel_mask) == '0) begin
                tag_wake = 1;
                tag_mask |= in.wk_shadow[w];
              end
            end
            if (s.ready && !chit) begin
              s.mask = s.mask & ~in.clear_mask;
            end else if (prod_drop) begin
              // a producer that won its picker but lost its packet wakes nothing
              s.ready = 0;
              s.mask  = '0;
              hit("producer_drop");
            end else begin
              if (!s.ready && prod_wake) hit("producer_wakeup");
              if (!s.ready && tag_wake) hit("tag_wakeup");
              s.ready = prod_wake || tag_wake;
              s.mask  = '0;
              if (prod_wake) s.mask |= prod_mask;
              if (tag_wake) s.mask |= tag_mask;
              s.mask &= ~in.clear_mask;
            end
            upd.src[i] = s;
          end

          picked    = 0;
          pick_port = 0;
          for (int p = Q_PORT0[q]; p < Q_PORT0[q] + Q_PORTS[q]; p++) begin
            if (grant[p] == e && pick[p]) begin
              picked    = 1;
              pick_port = p;
            end
          end

          if (!cur.issued) begin
            if (picked) begin
              if (pkt[pick_port].shadow == '0 && !is_load(
                      cur.cls
                  ) && !is_divide(
                      cur.cls
                  ) && (!is_store(
                      cur.cls
                  ) || cur.sent)) begin
                upd.valid = 0;
                hit("free_at_pick");
              end else begin
                upd.issued     = 1;
                upd.resp       = 0;
                upd.acc        = 0;
                upd.pick_cycle = cycle;
                upd.own        = load_port_index(pick_port) * SHADOW_SLOTS + int'(in.slot_now);
                upd.pick_port  = pick_port;
              end
            end
          end else begin
            bit left;
            bit at_answer;
            bit rej;
            bit acc_now;
            bit rearm;
            bit own_live;
            left = 0;
            for (int p = Q_PORT0[q]; p < Q_PORT0[q] + Q_PORTS[q]; p++) begin
              if (iss_valid[p] && iss_idx[p] == e && !hits(
                      in, iss_pkt[p].tid, iss_pkt[p].seq
                  ) && (iss_pkt[p].shadow & in.cancel_mask) == '0) begin
                left = 1;
              end
            end
            upd.sent  = cur.sent || left;
            at_answer = is_divide(cur.cls) && cycle == cur.pick_cycle + 3;
            rej       = at_answer && ((cur.cls == OC_DIV) ? in.div_rej : in.fdiv_rej);
            acc_now   = at_answer && ((cur.cls == OC_DIV) ? in.div_acc : in.fdiv_acc);
            // the bit's previous owner answers in the cycle after a pick
            own_live  = cycle != cur.pick_cycle + 1;
            rearm     = any_cancel || (is_load(cur.cls) && own_live && in.ld_replay[cur.own]) || rej;
            if (rearm) begin
              upd.issued = 0;
              if (any_cancel) hit("rearm_cancel");
              else if (rej) hit("rearm_divide");
              else hit("rearm_load");
            end else begin
              shadow_t m;
              if (is_load(cur.cls) && own_live && in.ld_done[cur.own]) upd.resp = 1;
              if (acc_now) upd.acc = 1;
              m = '0;
              for (int i = 0; i < NSRC; i++) m |= upd.src[i].mask;
              if (m == '0 && (!is_load(
                      cur.cls
                  ) || upd.resp) && (!is_divide(
                      cur.cls
                  ) || upd.acc) && (!is_store(
                      cur.cls
                  ) || upd.sent)) begin
                upd.valid  = 0;
                upd.issued = 0;
                hit("free_kept");
              end
            end
          end
          nxt[q][e] = upd;
        end
      end

      // -----------------------------------------------------------------------
      // Dispatch writes
      // -----------------------------------------------------------------------
      for (int q = 0; q < NUM_QUEUES; q++) begin
        bit  tids[NUM_THREADS];
        int  nthreads;
        in_t v;
        v = (HAS_STD && q == Q_DATA) ? std_view(in) : in;
        free_list = {};
        for (int e = 0; e < Q_ENTRIES[q]; e++) if (!ent[q][e].valid) free_list.push_back(e);
        for (int t = 0; t < NUM_THREADS; t++) begin
          occ[q][t] = 0;
          tids[t]   = 0;
        end
        for (int e = 0; e < Q_ENTRIES[q]; e++) if (ent[q][e].valid) occ[q][ent[q][e].tid]++;
        nthreads = 0;
        for (int k = 0; k < lane_slot[q].size() && k < MAX_LANES; k++) begin
          int s;
          s = lane_slot[q][k];
          // a slot sent to the queue counts for one cycle, killed or not
          occ[q][v.ds_tid[s]]++;
          if (k < free_list.size() && !(HAS_STD && q == Q_DATA)) idx[s] = free_list[k];
          if (k < free_list.size() && !hits(v, v.ds_tid[s], v.ds_seq[s])) begin
            ment_t w;
            int    e;
            e            = free_list[k];
            w            = '{cls: OC_ALU, default: '0};
            w.valid      = 1;
            w.tid        = v.ds_tid[s];
            w.seq        = v.ds_seq[s];
            w.rob        = v.ds_rob[s];
            w.cls        = v.ds_cls[s];
            w.func       = v.ds_func[s];
            w.port       = int'(v.ds_port[s]);
            w.dst        = v.ds_dst[s];
            w.ckpt_valid = v.ds_ckpt_valid[s];
            w.ckpt       = v.ds_ckpt[s];
            w.age        = cycle * 4096 + longint'(thread_rank(int'(v.ds_tid[s]), cycle) * 64 + s);
            for (int i = 0; i < Q_SRCS[q]; i++) begin
              msrc_t src;
              src.tag = v.ds_src[s][i];
              src.ready      = !src.tag.valid ||
                               (v.ds_ready[s][i] && (v.ds_shadow[s][i] & v.cancel_mask) == '0);
              src.mask = (src.tag.valid && src.ready) ? (v.ds_shadow[s][i] & ~v.clear_mask) : '0;
              src.prod_valid = src.tag.valid && v.ds_prod_valid[s][i];
              src.prod_b = v.ds_prod_b[s][i];
              src.prod_idx = int'(v.ds_prod_idx[s][i]);
              if (src.tag.valid && v.ds_ready[s][i] && (v.ds_shadow[s][i] & v.cancel_mask) != '0) begin
                hit("write_cycle_cancel");
              end
              if (src.tag.valid && v.ds_ready[s][i] && (v.ds_shadow[s][i] & v.clear_mask) != '0) begin
                hit("write_cycle_clear");
              end
              if (src.prod_valid) begin
                int pq;
                pq = src.prod_b ? Q_INT_B : Q_INT_A;
                for (int p = Q_PORT0[pq]; p < Q_PORT0[pq] + Q_PORTS[pq]; p++) begin
                  if (grant[p] == src.prod_idx) hit("write_in_grant_cycle");
                end
              end
              w.src[i] = src;
            end
            for (int i = Q_SRCS[q]; i < NSRC; i++) begin
              w.src[i]       = '{default: '0};
              w.src[i].ready = 1;
            end
            nxt[q][e] = w;
            if (HAS_STD && q == Q_DATA) hit(in.ds_valid[s] ? "data_lane_paired" : "data_lane_alone");
            if (!tids[w.tid]) nthreads++;
            tids[w.tid] = 1;
          end
        end
        if (nthreads > 1) hit("same_cycle_threads");
        free_cnt[q] = Q_ENTRIES[q];
        for (int t = 0; t < NUM_THREADS; t++) free_cnt[q] -= occ[q][t];
      end

      // -----------------------------------------------------------------------
      // Credits, port state and issue registers
      // -----------------------------------------------------------------------
      if (ld_kills > 0) hit("credit_ld");
      if (st_kills > 0) hit("credit_st");
      total    = ld_pend + ld_stage;
      ld_ret   = (total > RET_MAX) ? RET_MAX : total;
      ld_pend  = total - ld_ret;
      ld_stage = ld_kills;
      total    = st_pend + st_stage;
      st_ret   = (total > RET_MAX) ? RET_MAX : total;
      st_pend  = total - st_ret;
      st_stage = st_kills;

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pick[p]) flight[p] = flight_of(p);
        else if (flight[p] > 0) flight[p]--;
        iss_valid[p] = pick[p];
        iss_pkt[p]   = pkt[p];
        iss_idx[p]   = (grant[p] >= 0) ? grant[p] : 0;
      end

      ent = nxt;
      cycle++;
    endfunction

  endclass

endpackage
