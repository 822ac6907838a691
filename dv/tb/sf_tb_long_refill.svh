// =============================================================================
// sf_tb_long_refill.svh : dependents cancelled behind a long held refill
// =============================================================================

// Follows each refill held by the load-store queue model (+hold_thread,
// +hold_cycles) from the miss answer of its load. Packets that read the
// load's destination and are dropped by the shadow kill are its cancelled
// dependents, and each must be issued again after the refill. A hold counts
// once its refill came at least +hold_cycles after the miss and at least
// +long_deps ALU dependents were cancelled and issued again.
class sf_tb_long_refill;

  localparam int KEY_SPAN = 1024;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_lsq        lsq;

  bit              enabled;
  int              expect_holds;
  int              alu_needed;

  ptag_t           load_dst [int];          // loads on the ports, by thread and sequence number
  rob_id_t         load_entry [int];

  // Hold being followed
  bit              open;
  longint          hold_end;
  int              load_tid;
  seq_t            load_seq;
  rob_id_t         load_rob;
  ptag_t           dst;
  longint          miss_at;
  longint          refill_at;
  longint          cancelled  [int];        // dependent to its first cancel cycle
  bit              alu        [int];
  int              alu_cancels;
  int              alu_reissues;
  longint          wait_max_hold;

  // Results
  int              holds;
  int              holds_reached;
  longint          refill_delay_max;
  int              alu_cancels_max;
  longint          wait_max;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_lsq lsq);
    this.vif     = vif;
    this.cfg     = cfg;
    this.lsq     = lsq;
    expect_holds = 0;
    alu_needed   = 4;
    void'($value$plusargs("expect_long_refills=%d", expect_holds));
    void'($value$plusargs("long_deps=%d", alu_needed));
    enabled      = expect_holds > 0;
  endfunction

  function void reset();
    load_dst.delete();
    load_entry.delete();
    cancelled.delete();
    alu.delete();
    open             = 1'b0;
    hold_end         = -1;
    holds            = 0;
    holds_reached    = 0;
    refill_delay_max = 0;
    alu_cancels_max  = 0;
    wait_max         = 0;
  endfunction

  static function int key(int tid, seq_t seq);
    return tid * KEY_SPAN + int'(seq);
  endfunction

  function bit killed_now(int tid, seq_t seq);
    return vif.kill_valid[tid] && seq_at_or_after(seq, vif.kill_seq[tid]);
  endfunction

  function bit reads_dst(pkt_t k);
    return (k.src1.valid && k.src1.tag == dst) || (k.src2.valid && k.src2.tag == dst) ||
           (k.src3.valid && k.src3.tag == dst);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle, after the execution units have driven their inputs
  // ---------------------------------------------------------------------------
  function void step();
    if (!enabled) return;

    // Packets
    for (int p = 0; p < NUM_PORTS; p++) begin
      pkt_t k = vif.is_pkt[p];
      bit   dropped;
      int   op_key;

      if (!vif.is_valid[p] || int'(k.tid) >= NUM_THREADS || killed_now(int'(k.tid), k.seq))
        continue;
      dropped = (k.shadow & vif.skill_mask) != '0;
      op_key  = key(int'(k.tid), k.seq);
      if (k.cls inside {OC_LOAD, OC_AMO} && !dropped) begin
        load_dst[op_key]   = k.dst.tag;
        load_entry[op_key] = k.rob;
      end
      if (!open || int'(k.tid) != load_tid) continue;

      if (dropped && refill_at < 0 && reads_dst(k) && !cancelled.exists(op_key)) begin
        cancelled[op_key] = tb_cycle;
        alu[op_key]       = k.cls == OC_ALU;
        if (alu[op_key]) alu_cancels++;
      end else if (!dropped && cancelled.exists(op_key)) begin
        if (refill_at < 0)
          tb_error($sformatf("thread %0d seq %0d issued again before the refill of the load it reads",
                             k.tid, k.seq));
        if (tb_cycle - cancelled[op_key] > wait_max_hold) wait_max_hold = tb_cycle - cancelled[op_key];
        if (alu[op_key]) alu_reissues++;
        cancelled.delete(op_key);
        alu.delete(op_key);
      end
    end

    // A new hold starts in the cycle of its miss answer
    if (lsq.hold_key >= 0 && lsq.hold_end != hold_end) start(lsq.hold_key);

    if (open) begin
      for (int l = 0; l < NUM_LD_PORTS; l++)
        if (vif.refill_valid[l] && int'(vif.refill_tid[l]) == load_tid &&
            vif.refill_rob[l] == load_rob && refill_at < 0) begin
          refill_at = tb_cycle;
          if (refill_at - miss_at > refill_delay_max) refill_delay_max = refill_at - miss_at;
        end
      if (vif.kill_valid[load_tid]) drop_killed(vif.kill_seq[load_tid]);
      if (open && refill_at >= 0 && cancelled.size() == 0) finish_hold();
    end

    for (int w = 0; w < WIDTH; w++)
      if (vif.rt_valid[w]) begin
        load_dst.delete(key(int'(vif.rt[w].tid), vif.rt[w].seq));
        load_entry.delete(key(int'(vif.rt[w].tid), vif.rt[w].seq));
      end
  endfunction

  function void start(int hold_key);
    if (open) finish_hold();
    hold_end = lsq.hold_end;
    load_tid = hold_key / KEY_SPAN;
    load_seq = seq_t'(hold_key % KEY_SPAN);
    if (!load_dst.exists(hold_key)) begin
      tb_error($sformatf("held load thread %0d seq %0d was never seen on a port", load_tid,
                         load_seq));
      return;
    end
    open          = 1'b1;
    dst           = load_dst[hold_key];
    miss_at       = tb_cycle;
    refill_at     = -1;
    load_rob      = load_entry[hold_key];
    alu_cancels   = 0;
    alu_reissues  = 0;
    wait_max_hold = 0;
    cancelled.delete();
    alu.delete();
    holds++;
  endfunction

  // A kill of the load ends the hold, and one of a dependent drops it
  function void drop_killed(seq_t kill_seq);
    int keys [$];
    if (seq_at_or_after(load_seq, kill_seq)) begin
      open = 1'b0;
      return;
    end
    foreach (cancelled[k])
      if (seq_at_or_after(seq_t'(k % KEY_SPAN), kill_seq)) keys.push_back(k);
    foreach (keys[i]) begin
      cancelled.delete(keys[i]);
      alu.delete(keys[i]);
    end
  endfunction

  function void finish_hold();
    string build = EDGE_BUILD ? "edge" : "main";
    bit    reached;

    open    = 1'b0;
    reached = refill_at >= 0 && refill_at - miss_at >= 64'(lsq.hold_cycles) &&
              alu_reissues >= alu_needed;
    if (alu_reissues > alu_cancels_max) alu_cancels_max = alu_reissues;
    if (wait_max_hold > wait_max) wait_max = wait_max_hold;
    if (reached) holds_reached++;
    $display("MEASURE %s %s long_refill thread %0d seq %0d miss %0d refill %0d alu_dependents %0d reissued %0d wait_max %0d",
             cfg.test_name, build, load_tid, load_seq, miss_at, refill_at, alu_cancels,
             alu_reissues, wait_max_hold);
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report();
    string build = EDGE_BUILD ? "edge" : "main";

    if (!enabled) return;
    $display("MEASURE %s %s long_refills %0d of %0d holds, refill_delay_max %0d alu_dependents_max %0d reissue_wait_max %0d",
             cfg.test_name, build, holds_reached, holds, refill_delay_max, alu_cancels_max,
             wait_max);
    if (holds_reached < expect_holds)
      tb_error($sformatf("%0d refills came %0d cycles after the miss with %0d ALU dependents cancelled and issued again, %0d needed",
                         holds_reached, lsq.hold_cycles, alu_needed, expect_holds));
  endfunction

endclass
