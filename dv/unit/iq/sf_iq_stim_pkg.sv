// =============================================================================
// sf_iq_stim_pkg.sv : issue-queue stimulus and cycle handshake
// =============================================================================

package sf_iq_stim_pkg;
  import sf_build_pkg::*;
  import sf_pkg::*;
  import sf_iq_model_pkg::*;
  import sf_busy_wake_pkg::INT_LANES, sf_busy_wake_pkg::FP_LANES, sf_busy_wake_pkg::SHADOW_LANES;
  import sf_busy_wake_pkg::L_ONE;

  localparam int TAG_POOL = 24;

  // Class methods are compiled once, where module tasks would be inlined at
  // every call of every directed test, which more than doubles the build.
  class iq_stim;
    iq_model                 model;
    int                      seq_next   [NUM_THREADS];
    logic    [NUM_PORTS-1:0] fence_now;

    // responses owed by the load-store queue and the dividers, by cycle
    logic    [ SHADOW_W-1:0] owe_done   [longint];
    logic    [ SHADOW_W-1:0] owe_replay [longint];
    logic    [          3:0] owe_div    [longint];

    // ---------------------------------------------------------------------------
    // Traffic knobs, in parts per thousand
    // ---------------------------------------------------------------------------
    int                      ds_rate;
    int                      kill_rate;
    int                      keep_killed_rate;
    int                      ready_rate;
    int                      spec_rate;
    int                      cancel_rate;
    int                      clear_rate;
    int                      wk_rate;
    int                      block_rate;
    int                      fence_rate;
    int                      replay_rate;
    int                      reject_rate;
    int                      reset_rate;

    // ---------------------------------------------------------------------------
    // Cycle handshake with the testbench engine
    // ---------------------------------------------------------------------------
    in_t                     cycle_in;
    bit                      cycle_rst;
    bit                      cycle_req;
    event                    cycle_end;

    function new(iq_model m);
      model     = m;
      fence_now = '0;
    endfunction

    task cycle(in_t in);
      cycle_in  = std_lanes(in);
      cycle_rst = 1'b0;
      cycle_req = 1'b1;
      @(cycle_end);
    endtask

    task reset_cycles(int cycles);
      for (int i = 0; i < cycles; i++) begin
        cycle_rst = 1'b1;
        cycle_req = 1'b1;
        @(cycle_end);
      end
      fence_now = '0;
      owe_done.delete();
      owe_replay.delete();
      owe_div.delete();
      for (int t = 0; t < NUM_THREADS; t++) seq_next[t] = 0;
    endtask

    function bit chance(int per_mille);
      return ($urandom % 1000) < per_mille;
    endfunction

    function void set_knobs(int ds, int kill_pm, int ready, int spec, int cancel, int clear);
      ds_rate          = ds;
      kill_rate        = kill_pm;
      keep_killed_rate = 300;
      ready_rate       = ready;
      spec_rate        = spec;
      cancel_rate      = cancel;
      clear_rate       = clear;
      wk_rate          = 350;
      block_rate       = 30;
      fence_rate       = 10;
      replay_rate      = 100;
      reject_rate      = 300;
      reset_rate       = 0;
    endfunction

    // ---------------------------------------------------------------------------
    // Building dispatch groups
    // ---------------------------------------------------------------------------
    function in_t idle();
      in_t in;
      in = '{default: '0};
      in.slot_now = SLOT_NOW_W'(model.cycle % SHADOW_SLOTS);
      in.fence = fence_now;
      return in;
    endfunction

    // ops of one thread take consecutive sequence numbers, as in program order
    function seq_t add_op(ref in_t in, input int slot, input int port, input int tid,
                          input op_class_e cls);
      int q;
      q                      = PORT_QUEUE[port];
      in.ds_valid[slot]      = 1'b1;
      in.ds_queue[slot]      = queue_t'(q);
      in.ds_port[slot]       = port_t'(port);
      in.ds_tid[slot]        = tid_t'(tid);
      in.ds_seq[slot]        = seq_t'(seq_next[tid]);
      in.ds_rob[slot]        = rob_id_t'($urandom);
      in.ds_cls[slot]        = cls;
      in.ds_func[slot]       = func_t'($urandom);
      in.ds_dst[slot]        = '{valid: 1'b1, tag: '{fp: 1'b0, preg: preg_t'(40 + slot)}};
      in.ds_ckpt_valid[slot] = 1'b0;
      in.ds_ckpt[slot]       = '0;
      for (int i = 0; i < NSRC; i++) begin
        in.ds_src[slot][i]        = '0;
        in.ds_ready[slot][i]      = 1'b0;
        in.ds_shadow[slot][i]     = '0;
        in.ds_prod_valid[slot][i] = 1'b0;
        in.ds_prod_b[slot][i]     = 1'b0;
        in.ds_prod_idx[slot][i]   = '0;
      end
      seq_next[tid] = (seq_next[tid] + 1) % (1 << SEQ_W);
      return in.ds_seq[slot];
    endfunction

    function void set_src(ref in_t in, input int slot, input int i, input int preg,
                          input bit ready, input shadow_t shadow);
      in.ds_src[slot][i]    = '{valid: 1'b1, tag: '{fp: 1'b0, preg: preg_t'(preg)}};
      in.ds_ready[slot][i]  = ready;
      in.ds_shadow[slot][i] = shadow;
    endfunction

    function void set_prod(ref in_t in, input int slot, input int i, input bit queue_b,
                           input int entry);
      in.ds_prod_valid[slot][i] = 1'b1;
      in.ds_prod_b[slot][i]     = queue_b;
      in.ds_prod_idx[slot][i]   = iq_idx_t'(entry);
    endfunction

    function void wake(ref in_t in, input int lane, input int preg, input shadow_t shadow);
      in.wk_valid[lane]  = 1'b1;
      in.wk_tag[lane]    = '{fp: 1'b0, preg: preg_t'(preg)};
      in.wk_shadow[lane] = shadow;
    endfunction

    // ---------------------------------------------------------------------------
    // Answers of the load-store queue and the dividers
    // ---------------------------------------------------------------------------
    // answers owed to the picks of the last step
    function void owe_answers();
      foreach (model.picks[i]) begin
        pick_t k;
        k = model.picks[i];
        if (is_load(k.cls)) begin
          longint at;
          at = k.cycle + 5;
          if (!owe_done.exists(at)) owe_done[at] = '0;
          if (!owe_replay.exists(at)) owe_replay[at] = '0;
          if (chance(replay_rate)) owe_replay[at][k.own] = 1'b1;
          else owe_done[at][k.own] = 1'b1;
        end else begin
          longint at;
          bit     reject;
          at = k.cycle + 3;
          if (!owe_div.exists(at)) owe_div[at] = '0;
          reject = chance(reject_rate);
          if (k.cls == OC_DIV) owe_div[at][reject?1 : 0] = 1'b1;
          else owe_div[at][reject?3 : 2] = 1'b1;
        end
      end
    endfunction

    function void add_answers(ref in_t in);
      longint c;
      c = model.cycle;
      if (owe_done.exists(c)) begin
        in.ld_done |= owe_done[c];
        owe_done.delete(c);
      end
      if (owe_replay.exists(c)) begin
        in.ld_replay |= owe_replay[c];
        owe_replay.delete(c);
      end
      if (owe_div.exists(c)) begin
        in.div_acc  = owe_div[c][0];
        in.div_rej  = owe_div[c][1];
        in.fdiv_acc = owe_div[c][2];
        in.fdiv_rej = owe_div[c][3];
        owe_div.delete(c);
      end
    endfunction

    // An op built for the STD queue moves to the store data lane of its slot,
    // which keeps the slot's thread and sequence number. The slot's first lane
    // is left free.
    function in_t std_lanes(in_t in);
      in_t v;
      v = in;
      if (!HAS_STD) return v;
      for (int s = 0; s < WIDTH; s++) begin
        if (!(in.ds_valid[s] && int'(in.ds_queue[s]) == Q_DATA)) continue;
        v.ds_valid[s]          = 1'b0;
        v.ds_std_valid[s]      = 1'b1;
        v.ds_std_src[s]        = in.ds_src[s][0];
        v.ds_std_ready[s]      = in.ds_ready[s][0];
        v.ds_std_shadow[s]     = in.ds_shadow[s][0];
        v.ds_std_prod_valid[s] = in.ds_prod_valid[s][0];
        v.ds_std_prod_b[s]     = in.ds_prod_b[s][0];
        v.ds_std_prod_idx[s]   = in.ds_prod_idx[s][0];
      end
      return v;
    endfunction

    // data half of a store address op, on the same slot as dispatch sends it
    function void add_data_half(ref in_t in, input int slot);
      in.ds_std_valid[slot] = 1'b1;
      if (chance(850)) begin
        in.ds_std_src[slot]   = '{valid: 1'b1, tag: '{fp: $urandom % 2, preg: preg_t'($urandom % TAG_POOL)}};
        in.ds_std_ready[slot] = chance(ready_rate);
        if (in.ds_std_ready[slot] && chance(spec_rate)) in.ds_std_shadow[slot] = random_mask();
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Random traffic
    // ---------------------------------------------------------------------------
    function int pick_port_for(int q);
      int tries;
      tries = 0;
      while (tries < 8) begin
        int p;
        p = Q_PORT0[q] + int'($urandom % Q_PORTS[q]);
        if (!fence_now[p]) return p;
        tries++;
      end
      return -1;
    endfunction

    function op_class_e pick_class(int p);
      op_class_e list[$];
      for (int c = 0; c < NUM_CLASSES; c++) if (PORT_CLASSES[p][c]) list.push_back(op_class_e'(c));
      if (PORT_CLASSES[p][OC_STA] && PORT_CLASSES[p][OC_STD]) begin
        list.delete();
        list.push_back(OC_STORE);
      end
      return list[$urandom%list.size()];
    endfunction

    function shadow_t random_mask();
      shadow_t m;
      m = shadow_t'(1) << ($urandom % SHADOW_W);
      if (chance(300)) m |= shadow_t'(1) << ($urandom % SHADOW_W);
      return m;
    endfunction

    // Register files a source may name, as the op classes of the queue allow:
    // an FP op reads an integer register only as its first source, and store
    // data may come from either file.
    function bit src_file_ok(int q, int i, bit fp);
      bit fp_ops;
      bit other_ops;
      bit store_data;
      fp_ops     = 1'b0;
      other_ops  = 1'b0;
      store_data = 1'b0;
      for (int p = Q_PORT0[q]; p < Q_PORT0[q] + Q_PORTS[q]; p++) begin
        if (PORT_CLASSES[p][OC_FPU] || PORT_CLASSES[p][OC_FDIV]) fp_ops = 1'b1;
        if (PORT_CLASSES[p] & ~(11'(1) << OC_FPU) & ~(11'(1) << OC_FDIV)) other_ops = 1'b1;
        if (PORT_CLASSES[p][OC_STD] && i == (HAS_STD ? 0 : 1)) store_data = 1'b1;
      end
      return fp ? (fp_ops || store_data) : (other_ops || i == 0);
    endfunction

    // a waiting source's tag, so that random wakeups make progress
    function bit waiting_tag(output ptag_t tag);
      for (int tries = 0; tries < 6; tries++) begin
        int q;
        int e;
        int i;
        q = $urandom % NUM_QUEUES;
        e = $urandom % Q_ENTRIES[q];
        i = $urandom % Q_SRCS[q];
        if (model.ent[q][e].valid && model.ent[q][e].src[i].tag.valid &&
            !model.ent[q][e].src[i].ready) begin
          tag = model.ent[q][e].src[i].tag.tag;
          return 1;
        end
      end
      return 0;
    endfunction

    function in_t random_in();
      in_t in;
      int  per_queue  [NUM_QUEUES];
      int  killed_tid;
      in = idle();

      // kill
      killed_tid = -1;
      if (chance(kill_rate)) begin
        int t;
        int back;
        t                = $urandom % NUM_THREADS;
        back             = 1 + ($urandom % 24);
        in.kill_valid[t] = 1'b1;
        in.kill_seq[t]   = seq_t'((seq_next[t] - back + (1 << SEQ_W)) % (1 << SEQ_W));
        killed_tid       = t;
      end

      // dispatch group
      for (int q = 0; q < NUM_QUEUES; q++) per_queue[q] = 0;
      for (int s = 0; s < WIDTH; s++) begin
        int q;
        int p;
        int t;
        q = $urandom % NUM_QUEUES;
        if (!chance(ds_rate) || per_queue[q] >= MAX_LANES || per_queue[q] >= model.free_entries(q))
        begin
          in.ds_queue[s] = queue_t'($urandom % NUM_QUEUES);
          in.ds_port[s]  = port_t'($urandom);
          in.ds_tid[s]   = tid_t'($urandom);
          in.ds_seq[s]   = seq_t'($urandom);
          continue;
        end
        p = pick_port_for(q);
        if (p < 0) continue;
        t = $urandom % NUM_THREADS;
        if (t == killed_tid && !chance(keep_killed_rate)) continue;
        per_queue[q]++;
        void'(add_op(in, s, p, t, pick_class(p)));
        in.ds_ckpt_valid[s] = chance(200);
        in.ds_ckpt[s] = ckpt_id_t'($urandom);
        in.ds_dst[s] = '{
            valid: chance(800),
            tag: '{fp: $urandom % 2, preg: preg_t'($urandom % TAG_POOL)}
        };
        for (int i = 0; i < Q_SRCS[q]; i++) begin
          if (!chance(850)) continue;
          set_src(in, s, i, $urandom % TAG_POOL, chance(ready_rate), '0);
          in.ds_src[s][i].tag.fp = $urandom % 2;
          if (!src_file_ok(q, i, in.ds_src[s][i].tag.fp))
            in.ds_src[s][i].tag.fp = !in.ds_src[s][i].tag.fp;
          if (in.ds_ready[s][i] && chance(spec_rate)) in.ds_shadow[s][i] = random_mask();
          // only a one-cycle integer op is recorded as a producer entry
          if (!in.ds_ready[s][i] && !in.ds_src[s][i].tag.fp && chance(500)) begin
            int pq;
            int e;
            pq = chance(500) ? Q_INT_B : Q_INT_A;
            e  = $urandom % Q_ENTRIES[pq];
            if (model.ent[pq][e].valid && !model.ent[pq][e].issued)
              set_prod(in, s, i, pq == Q_INT_B, e);
          end
        end
      end

      // store address ops of the main build carry their data half
      for (int s = 0; s < WIDTH; s++) begin
        if (!HAS_STD || !in.ds_valid[s] || in.ds_cls[s] != OC_STA || !chance(700)) continue;
        if (per_queue[Q_DATA] >= MAX_LANES || per_queue[Q_DATA] >= model.free_entries(Q_DATA)) continue;
        per_queue[Q_DATA]++;
        add_data_half(in, s);
      end

      if (killed_tid >= 0) seq_next[killed_tid] = int'(in.kill_seq[killed_tid]);

      // tag wakeups, with the ALU results of the last cycle re-broadcast on
      // their own lanes, each lane naming only the files it serves and only
      // one-cycle and scheduled lanes carrying a mask
      for (int w = 0; w < NWK; w++) begin
        ptag_t tag;
        if (!chance(wk_rate) || !(INT_LANES[w] || FP_LANES[w])) continue;
        if (!(chance(700) && waiting_tag(tag) && (tag.fp ? FP_LANES[w] : INT_LANES[w])))
          tag = '{
              fp: FP_LANES[w] && (!INT_LANES[w] || $urandom % 2),
              preg: preg_t'($urandom % TAG_POOL)
          };
        in.wk_tag[w]    = tag;
        in.wk_valid[w]  = 1'b1;
        in.wk_shadow[w] = (SHADOW_LANES[w] && chance(spec_rate / 2)) ? random_mask() : '0;
      end
      for (int p = Q_PORT0[Q_INT_A]; p < Q_PORT0[Q_INT_B] + Q_PORTS[Q_INT_B]; p++) begin
        int lane;
        lane = L_ONE + (p - Q_PORT0[Q_INT_A]);
        if (model.iss_valid[p] && model.iss_pkt[p].dst.valid && !model.iss_pkt[p].dst.tag.fp &&
            chance(800)) begin
          in.wk_valid[lane]  = 1'b1;
          in.wk_tag[lane]    = model.iss_pkt[p].dst.tag;
          in.wk_shadow[lane] = model.iss_pkt[p].shadow;
        end
      end

      // hit clears and cancels
      for (int b = 0; b < SHADOW_W; b++) begin
        if (chance(cancel_rate)) in.cancel_mask[b] = 1'b1;
        else if (chance(clear_rate)) in.clear_mask[b] = 1'b1;
      end

      // ports and classes held by the busy table
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) in.block[p][c] = chance(block_rate);
      end

      add_answers(in);
      return in;
    endfunction

    // fences only ports whose sibling runs every class of theirs
    function void random_fence();
      int p;
      int sib;
      p   = $urandom % NUM_PORTS;
      sib = PORT_SIBLING[p];
      if (sib < 0) return;
      if ((PORT_CLASSES[p] & ~PORT_CLASSES[sib]) != '0) return;
      if (fence_now[sib]) return;
      fence_now[p] = !fence_now[p];
    endfunction

    task run_random(int cycles);
      for (int i = 0; i < cycles; i++) begin
        in_t in;
        if (chance(fence_rate)) random_fence();
        if (chance(reset_rate)) reset_cycles(1 + $urandom % 2);
        in = random_in();
        cycle(in);
      end
    endtask

  endclass

endpackage
