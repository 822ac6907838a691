// =============================================================================
// sched_ref_pkg.sv : reference model of wakeup, replay and divider state
// =============================================================================

package sched_ref_pkg;

  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int NSRC = 3;
  localparam int NUM_WK = 16;
  localparam int SLOTS = SHADOW_SLOTS;
  localparam int WINDOW = 256;
  localparam int NFILE = 2;
  localparam int MAXREGS = (INT_PREGS > FP_PREGS) ? INT_PREGS : FP_PREGS;

  // ---------------------------------------------------------------------------
  // Inputs of one cycle, as the neighbours and the pins present them
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_PORTS-1:0]        iss_valid;
    pkt_t [NUM_PORTS-1:0]        iss_pkt;
    logic [NUM_THREADS-1:0]      kill_valid;
    seq_t [NUM_THREADS-1:0]      kill_seq;
    ptag_t [WIDTH-1:0][NSRC-1:0] src_tag;
    logic [WIDTH-1:0]            ds_valid;
    logic [WIDTH-1:0]            dst_valid;
    ptag_t [WIDTH-1:0]           dst_tag;
    logic [WIDTH-1:0]            dst_prod_valid;
    logic [WIDTH-1:0]            dst_prod_b;
    iq_idx_t [WIDTH-1:0]         dst_prod_idx;
    logic [NUM_LD_PORTS-1:0]     resp_valid;
    ld_resp_e [NUM_LD_PORTS-1:0] resp_kind;
    logic [NUM_LD_PORTS-1:0]     refill_valid;
    ptag_t [NUM_LD_PORTS-1:0]    refill_tag;
    logic [1:0]                  dv_acc;
    lat_t [1:0]                  dv_lat;
    logic [1:0]                  dv_rej;
    logic [7:0]                  thresh;
  } stim_t;

  // ---------------------------------------------------------------------------
  // Outputs of one cycle
  // ---------------------------------------------------------------------------
  class sched_out;
    shadow_t                                      cancel;
    shadow_t                                      clear;
    shadow_t                                      done;
    shadow_t                                      replay;
    logic    [$clog2(SLOTS)-1:0]                  slot;
    logic    [  NUM_THREADS-1:0]                  throttle;
    logic    [  NUM_THREADS-1:0][ REPLAY_W-1:0] replayed;
    logic    [    NUM_PORTS-1:0][NUM_CLASSES-1:0] block;
    logic    [              1:0]                  iq_acc;
    logic    [              1:0]                  iq_rej;
    shadow_t                                      wake           [ptag_t];
    logic    [        WIDTH-1:0][       NSRC-1:0] src_ready;
    shadow_t [        WIDTH-1:0][       NSRC-1:0] src_shadow;
    logic    [        WIDTH-1:0][       NSRC-1:0] src_prod_valid;
    logic    [        WIDTH-1:0][       NSRC-1:0] src_prod_b;
    iq_idx_t [        WIDTH-1:0][       NSRC-1:0] src_prod_idx;
  endclass

  // ---------------------------------------------------------------------------
  // Ops in flight
  // ---------------------------------------------------------------------------
  typedef struct {
    int        port;
    op_class_e cls;
    tid_t      tid;
    seq_t      seq;
    psrc_t     dst;
    shadow_t   mask;
    longint    t1;
    bit        alive;
    bit        thr;
    int        own;
    longint    dropped_at;
    bit        resp_valid;
    ld_resp_e  resp_kind;
  } flight_t;

  typedef struct {
    ptag_t  tag;
    tid_t   tid;
    seq_t   seq;
    longint at;
    bit     alive;
  } event_t;

  class sched_ref;

    // busy table, per file
    bit                        ready        [       NFILE]          [MAXREGS];
    shadow_t                   mask         [       NFILE]          [MAXREGS];
    bit                        prodv        [       NFILE]          [MAXREGS];
    bit                        prodb        [       NFILE]          [MAXREGS];
    iq_idx_t                   prodi        [       NFILE]          [MAXREGS];

    longint                    now;
    flight_t                   ops          [           $];
    flight_t                   sent         [           2]          [      $];
    event_t                    dwake        [           $];
    event_t                    refills      [           $];
    event_t                    confirmed    [           $];
    bit                        held         [   NUM_PORTS][longint];
    longint                    div_free_at  [           2];
    bit                        rep_acc      [           2];
    bit                        rep_rej      [           2];
    lat_t                      rep_lat      [           2];
    shadow_t                   clear_prev;
    shadow_t                   cancel_prev;
    int                        acc          [ NUM_THREADS];
    int                        replayed_prev[ NUM_THREADS];
    bit      [NUM_THREADS-1:0] throttle;

    // facts the testbench reads to play the load-store queue and the divider
    bit                        load_due     [NUM_LD_PORTS];
    bit                        div_due      [           2];
    flight_t                   missed       [           $];

    function new();
      reset();
    endfunction

    function void reset();
      for (int f = 0; f < NFILE; f++) begin
        for (int r = 0; r < MAXREGS; r++) begin
          ready[f][r] = 1'b1;
          mask[f][r]  = '0;
          prodv[f][r] = 1'b0;
          prodb[f][r] = 1'b0;
          prodi[f][r] = '0;
        end
      end
      now = 0;
      ops.delete();
      sent[0].delete();
      sent[1].delete();
      dwake.delete();
      refills.delete();
      confirmed.delete();
      missed.delete();
      for (int p = 0; p < NUM_PORTS; p++) held[p].delete();
      div_free_at = '{0, 0};
      rep_acc     = '{0, 0};
      rep_rej     = '{0, 0};
      rep_lat     = '{lat_t'(DIV_LAT_MIN), lat_t'(FDIV_LAT_MIN)};
      clear_prev  = '0;
      cancel_prev = '0;
      throttle    = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        acc[t]           = 0;
        replayed_prev[t] = 0;
      end
      update_due();
    endfunction

    // -------------------------------------------------------------------------
    // Constants of the specification
    // -------------------------------------------------------------------------
    static function int class_lat(op_class_e cls);
      case (cls)
        OC_ALU, OC_BRANCH, OC_SYS: return LAT_ALU;
        OC_MUL:                    return LAT_MUL;
        OC_FPU:                    return LAT_FMA;
        OC_LOAD, OC_AMO:           return LAT_LOAD;
        default:                   return 0;
      endcase
    endfunction

    // an atomic's address half is answered and woken like a load
    static function bit mem_read(op_class_e cls);
      return cls == OC_LOAD || cls == OC_AMO;
    endfunction

    static function bit one_cycle(op_class_e cls);
      return cls == OC_ALU || cls == OC_BRANCH || cls == OC_SYS;
    endfunction

    static function int ld_rank(int port);
      for (int k = 0; k < NUM_LD_PORTS; k++) if (LD_PORT[k] == port) return k;
      return -1;
    endfunction

    static function int lat_min(int d);
      return (d == 0) ? DIV_LAT_MIN : FDIV_LAT_MIN;
    endfunction

    static function int div_port(int d);
      return (d == 0) ? P_DIV : P_FDIV;
    endfunction

    static function op_class_e div_class(int d);
      return (d == 0) ? OC_DIV : OC_FDIV;
    endfunction

    static function bit killed(stim_t in, tid_t tid, seq_t seq);
      return in.kill_valid[tid] && seq_at_or_after(seq, in.kill_seq[tid]);
    endfunction

    // -------------------------------------------------------------------------
    // One cycle: outputs from the state and this cycle's inputs, then advance
    // -------------------------------------------------------------------------
    function void step(stim_t in, sched_out out);
      shadow_t cancel;
      shadow_t clear;
      shadow_t done;
      shadow_t replay;
      int      count  [NUM_THREADS];

      cancel = '0;
      clear  = '0;
      done   = '0;
      replay = '0;
      for (int t = 0; t < NUM_THREADS; t++) count[t] = 0;

      // load outcomes, the cycle after the registered response
      foreach (ops[i]) begin
        if (!mem_read(ops[i].cls)) continue;
        if (ops[i].dropped_at >= 0) begin
          if (ops[i].dropped_at == now - 1) cancel[ops[i].own] = 1'b1;
        end else if (now == ops[i].t1 + 4) begin
          if (killed(in, ops[i].tid, ops[i].seq)) begin
            cancel[ops[i].own] = 1'b1;
          end else if (ops[i].resp_valid && ops[i].resp_kind == LR_HIT) begin
            clear[ops[i].own] = 1'b1;
            done[ops[i].own]  = 1'b1;
          end else if (ops[i].resp_valid && ops[i].resp_kind == LR_MISS) begin
            cancel[ops[i].own] = 1'b1;
            done[ops[i].own]   = 1'b1;
          end else begin
            cancel[ops[i].own] = 1'b1;
            replay[ops[i].own] = 1'b1;
            count[ops[i].tid]++;
          end
        end
      end

      out.cancel   = cancel;
      out.clear    = clear;
      out.done     = done;
      out.replay   = replay;
      out.slot     = ($clog2(SLOTS))'(now % SLOTS);
      out.throttle = throttle;
      for (int t = 0; t < NUM_THREADS; t++) out.replayed[t] = REPLAY_W'(replayed_prev[t]);

      // wakeups, without this cycle's kills, cancels and hit clears, which
      // every receiver applies itself
      out.wake.delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        pkt_t pkt;
        pkt = in.iss_pkt[p];
        if (in.iss_valid[p] && one_cycle(pkt.cls) && pkt.dst.valid)
          add_wake(out, pkt.dst.tag, pkt.shadow & ~clear_prev);
      end
      foreach (ops[i]) begin
        flight_t o;
        o = ops[i];
        if (!o.dst.valid) continue;
        if (mem_read(o.cls)) begin
          if (o.dropped_at >= 0) continue;
          if (!o.thr && now == o.t1 + 2) begin
            shadow_t m;
            m = o.mask;
            m[o.own] = 1'b1;
            add_wake(out, o.dst.tag, m);
          end
          // a throttled load wakes the cycle after its confirmed hit
          if (o.thr && now == o.t1 + 4 && clear[o.own] && !killed(in, o.tid, o.seq))
            confirmed.push_back('{o.dst.tag, o.tid, o.seq, now + 1, 1'b1});
        end else if (o.alive && now == o.t1 + 64'(class_lat(o.cls)) - 2) begin
          add_wake(out, o.dst.tag, o.mask);
        end
      end
      foreach (dwake[i]) begin
        if (dwake[i].at == now && dwake[i].alive) add_wake(out, dwake[i].tag, '0);
      end
      foreach (refills[i]) if (refills[i].at == now) add_wake(out, refills[i].tag, '0);
      foreach (confirmed[i]) if (confirmed[i].at == now) add_wake(out, confirmed[i].tag, '0);

      // divider reports to the queue, for the divide sent two cycles before
      for (int d = 0; d < 2; d++) begin
        out.iq_acc[d] = 1'b0;
        out.iq_rej[d] = 1'b0;
        foreach (sent[d][i]) begin
          if (sent[d][i].t1 == now - 2 && sent[d][i].alive && !killed(
                  in, sent[d][i].tid, sent[d][i].seq
              ) && (sent[d][i].mask & cancel) == '0) begin
            out.iq_acc[d] = rep_acc[d];
            out.iq_rej[d] = rep_rej[d] && !rep_acc[d];
          end
        end
      end

      // reservations made by this cycle's packets and reports, then blocks
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (in.iss_valid[p] && class_lat(in.iss_pkt[p].cls) > 0)
          held[p][now-1+64'(class_lat(in.iss_pkt[p].cls))] = 1'b1;
      end
      for (int d = 0; d < 2; d++) begin
        if (rep_acc[d]) held[div_port(d)][now-3+64'(eff_lat(d))] = 1'b1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          int lat;
          lat = class_lat(op_class_e'(c));
          out.block[p][c] = PORT_CLASSES[p][c] && lat > 0 && held[p].exists(now + 64'(lat));
        end
      end
      for (int d = 0; d < 2; d++) begin
        int p;
        p = div_port(d);
        if (PORT_CLASSES[p][div_class(d)])
          out.block[p][div_class(
              d
          )] = (now < div_free_at[d]) || (in.iss_valid[p] && in.iss_pkt[p].cls == div_class(
              d
          ));
      end

      // lookups in DS, with last cycle's cancels and hit clears applied and
      // this cycle's left to the queue
      for (int i = 0; i < WIDTH; i++) begin
        for (int j = 0; j < NSRC; j++) begin
          ptag_t tag;
          int    f;
          int    r;
          tag                      = in.src_tag[i][j];
          f                        = tag.fp ? 1 : 0;
          r                        = int'(tag.preg);
          out.src_prod_valid[i][j] = 1'b0;
          out.src_prod_b[i][j]     = 1'b0;
          out.src_prod_idx[i][j]   = '0;
          if (r == 0) begin
            out.src_ready[i][j]  = 1'b1;
            out.src_shadow[i][j] = '0;
          end else if (out.wake.exists(tag)) begin
            out.src_ready[i][j]  = 1'b1;
            out.src_shadow[i][j] = out.wake[tag];
          end else if (r >= regs(f)) begin
            out.src_ready[i][j]  = 1'bx;
            out.src_shadow[i][j] = 'x;
          end else if (ready[f][r] && (mask[f][r] & cancel_prev) == '0) begin
            out.src_ready[i][j]  = 1'b1;
            out.src_shadow[i][j] = mask[f][r] & ~clear_prev;
          end else begin
            out.src_ready[i][j]      = 1'b0;
            out.src_shadow[i][j]     = '0;
            out.src_prod_valid[i][j] = prodv[f][r];
            out.src_prod_b[i][j]     = prodb[f][r];
            out.src_prod_idx[i][j]   = prodi[f][r];
          end
        end
      end

      // -----------------------------------------------------------------------
      // Next state
      // -----------------------------------------------------------------------
      for (int f = 0; f < NFILE; f++) begin
        for (int r = 1; r < regs(f); r++) begin
          ptag_t tag;
          tag.fp   = (f == 1);
          tag.preg = preg_t'(r);
          if (ready[f][r] && (mask[f][r] & cancel_prev) != '0) begin
            ready[f][r] = 1'b0;
            mask[f][r]  = '0;
          end
          if (out.wake.exists(tag)) begin
            ready[f][r] = 1'b1;
            mask[f][r]  = out.wake[tag];
            prodv[f][r] = 1'b0;
          end
          mask[f][r] = mask[f][r] & ~clear_prev;
        end
      end
      for (int i = 0; i < WIDTH; i++) begin
        if (in.dst_valid[i] && in.dst_tag[i].preg != '0) begin
          int f;
          int r;
          f = in.dst_tag[i].fp ? 1 : 0;
          r = int'(in.dst_tag[i].preg);
          ready[f][r] = 1'b0;
          mask[f][r] = '0;
          prodv[f][r] = in.dst_prod_valid[i];
          prodb[f][r] = in.dst_prod_b[i];
          prodi[f][r] = in.dst_prod_idx[i];
        end
      end

      // ops in flight
      foreach (ops[i]) begin
        if (mem_read(ops[i].cls)) begin
          if (ops[i].dropped_at < 0 && now <= ops[i].t1 + 3 && (killed(
                  in, ops[i].tid, ops[i].seq
              ) || (ops[i].mask & cancel) != '0))
            ops[i].dropped_at = now;
          if (ops[i].dropped_at < 0 && now == ops[i].t1 + 3) begin
            ops[i].resp_valid = in.resp_valid[ld_rank(ops[i].port)];
            ops[i].resp_kind  = in.resp_kind[ld_rank(ops[i].port)];
          end
          if (ops[i].dropped_at < 0 && now == ops[i].t1 + 4 && done[ops[i].own] && cancel[ops[i].own])
            missed.push_back(ops[i]);
        end else if (killed(in, ops[i].tid, ops[i].seq) || (ops[i].mask & cancel) != '0) begin
          ops[i].alive = 1'b0;
        end
        ops[i].mask = ops[i].mask & ~clear;
      end
      for (int i = ops.size() - 1; i >= 0; i--) begin
        if (mem_read(ops[i].cls)) begin
          if (ops[i].dropped_at < 0 ? now >= ops[i].t1 + 4 : now >= ops[i].dropped_at + 1)
            ops.delete(i);
        end else if (now >= ops[i].t1 + 64'(class_lat(ops[i].cls)) - 2) begin
          ops.delete(i);
        end
      end

      // divides: reports visible now, sent divides, new packets
      for (int d = 0; d < 2; d++) begin
        if (rep_acc[d]) begin
          div_free_at[d] = max(div_free_at[d], now - 3 + 64'(eff_lat(d)));
          if (out.iq_acc[d]) begin
            foreach (sent[d][i]) begin
              if (sent[d][i].t1 == now - 2 && sent[d][i].dst.valid)
                dwake.push_back('{sent[d][i].dst.tag, sent[d][i].tid, sent[d][i].seq,
                                now - 4 + 64'(eff_lat(d)), 1'b1});
            end
          end
        end else if (rep_rej[d]) begin
          div_free_at[d] = max(div_free_at[d], now + 64'(lat_min(d)));
        end
        foreach (sent[d][i]) begin
          if (killed(in, sent[d][i].tid, sent[d][i].seq) || (sent[d][i].mask & cancel) != '0)
            sent[d][i].alive = 1'b0;
          sent[d][i].mask = sent[d][i].mask & ~clear;
        end
        for (int i = sent[d].size() - 1; i >= 0; i--)
        if (sent[d][i].t1 <= now - 2) sent[d].delete(i);
        rep_acc[d] = in.dv_acc[d];
        rep_rej[d] = in.dv_rej[d] && !in.dv_acc[d];
        rep_lat[d] = in.dv_lat[d];
      end
      foreach (dwake[i]) if (killed(in, dwake[i].tid, dwake[i].seq)) dwake[i].alive = 1'b0;
      for (int i = dwake.size() - 1; i >= 0; i--) if (dwake[i].at <= now) dwake.delete(i);

      for (int p = 0; p < NUM_PORTS; p++) begin
        pkt_t    pkt;
        flight_t o;
        bit      live;
        if (!in.iss_valid[p]) continue;
        pkt          = in.iss_pkt[p];
        live         = !killed(in, pkt.tid, pkt.seq) && (pkt.shadow & cancel) == '0;
        o.port       = p;
        o.cls        = pkt.cls;
        o.tid        = pkt.tid;
        o.seq        = pkt.seq;
        o.dst        = pkt.dst;
        o.mask       = pkt.shadow & ~clear_prev & ~clear;
        o.t1         = now;
        o.alive      = live;
        o.thr        = throttle[pkt.tid];
        o.own        = (ld_rank(p) < 0) ? 0 : ld_rank(p) * SLOTS + int'((now + 64'(SLOTS) - 1) % 64'(SLOTS));
        o.dropped_at = live ? -1 : now;
        o.resp_valid = 1'b0;
        o.resp_kind  = LR_HIT;
        if (mem_read(pkt.cls) && ld_rank(p) >= 0) ops.push_back(o);
        if ((pkt.cls == OC_MUL || pkt.cls == OC_FPU) && pkt.dst.valid && live) ops.push_back(o);
        for (int d = 0; d < 2; d++) begin
          if (p == div_port(d) && pkt.cls == div_class(d)) begin
            div_free_at[d] = max(div_free_at[d], now + 64'(lat_min(d)) - 1);
            o.mask = pkt.shadow & ~clear;
            if (live) sent[d].push_back(o);
          end
        end
      end

      for (int i = refills.size() - 1; i >= 0; i--) if (refills[i].at <= now) refills.delete(i);
      for (int i = confirmed.size() - 1; i >= 0; i--)
      if (confirmed[i].at <= now) confirmed.delete(i);
      for (int k = 0; k < NUM_LD_PORTS; k++) begin
        if (in.refill_valid[k]) refills.push_back('{in.refill_tag[k], '0, '0, now + 1, 1'b1});
      end

      // replay counts and the throttle window
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (in.iss_valid[p] && (in.iss_pkt[p].shadow & cancel) != '0 && !killed(
                in, in.iss_pkt[p].tid, in.iss_pkt[p].seq
            ))
          count[in.iss_pkt[p].tid]++;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        int total;
        total = acc[t] + replayed_prev[t];
        if (total > 255) total = 255;
        if (now % 64'(WINDOW) == 64'(WINDOW) - 1) begin
          throttle[t] = total > int'(in.thresh);
          acc[t]      = 0;
        end else begin
          acc[t] = total;
        end
        replayed_prev[t] = count[t];
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (held[p][k]) if (k <= now) held[p].delete(k);
      end
      clear_prev  = clear;
      cancel_prev = cancel;
      now++;
      update_due();
    endfunction

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------
    static function int regs(int f);
      return (f == 0) ? INT_PREGS : FP_PREGS;
    endfunction

    static function longint max(longint a, longint b);
      return (a > b) ? a : b;
    endfunction

    function int eff_lat(int d);
      return (int'(rep_lat[d]) < lat_min(d)) ? lat_min(d) : int'(rep_lat[d]);
    endfunction

    // register 0 is never written, so two refills of loads to x0 may name it
    function void add_wake(sched_out out, ptag_t tag, shadow_t shadow);
      if (out.wake.exists(tag) && tag.preg != '0)
        $error("reference: two wakeups of tag %0d/%0d in one cycle", tag.fp, tag.preg);
      out.wake[tag] = shadow;
    endfunction

    // loads that owe a response now, and divides the divider must answer now
    function void update_due();
      for (int k = 0; k < NUM_LD_PORTS; k++) load_due[k] = 1'b0;
      div_due = '{0, 0};
      foreach (ops[i]) begin
        if (mem_read(ops[i].cls) && ops[i].dropped_at < 0 && now == ops[i].t1 + 3)
          load_due[ld_rank(ops[i].port)] = 1'b1;
      end
      for (int d = 0; d < 2; d++)
      foreach (sent[d][i]) if (sent[d][i].t1 == now - 1) div_due[d] = 1'b1;
    endfunction

    // busy state of a tag as a lookup in the coming cycle would see it, before
    // that cycle's wakeups
    function void peek(ptag_t tag, output bit rdy, output shadow_t shadow);
      int f;
      f = tag.fp ? 1 : 0;
      rdy    = (tag.preg == '0) || (ready[f][tag.preg] && (mask[f][tag.preg] & cancel_prev) == '0);
      shadow = (tag.preg == '0) ? '0 : mask[f][tag.preg] & ~clear_prev;
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Wakeups seen on the lanes, by cycle
  // ---------------------------------------------------------------------------
  class wake_log;
    shadow_t seen[longint][ptag_t];

    function void clear_all();
      seen.delete();
    endfunction

    function void add(longint c, ptag_t tag, shadow_t shadow);
      seen[c][tag] = shadow;
    endfunction

    // wakeups of the tag in cycles from..to, and the shadow of the last one
    function int count(ptag_t tag, longint from, longint to, output shadow_t shadow);
      int n;
      n      = 0;
      shadow = '0;
      for (longint c = from; c <= to; c++) begin
        if (seen.exists(c) && seen[c].exists(tag)) begin
          n++;
          shadow = seen[c][tag];
        end
      end
      return n;
    endfunction
  endclass

endpackage
