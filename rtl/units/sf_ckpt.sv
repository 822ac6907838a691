// =============================================================================
// sf_ckpt.sv : shared alias-table checkpoint store
// =============================================================================

module sf_ckpt
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          sf_ts_if.dst     ts,
          sf_ckpt_if.ckpt  ckpt,
          sf_recov_if.ckpt recov,
          sf_kill_if.dst   kill
);

  typedef preg_t [MAP_ENTRIES-1:0] map_t;

  // ---------------------------------------------------------------------------
  // Checkpoint state
  // ---------------------------------------------------------------------------
  logic     [CKPTS-1:0] used_q;
  tid_t     [CKPTS-1:0] owner_q;
  seq_t     [CKPTS-1:0] branch_seq_q;
  map_t     [CKPTS-1:0] map_q;

  logic     [CKPTS-1:0] used_d;
  tid_t     [CKPTS-1:0] owner_d;
  seq_t     [CKPTS-1:0] branch_seq_d;
  logic     [CKPTS-1:0] alloc;
  logic     [CKPTS-1:0] release_mask;

  // ---------------------------------------------------------------------------
  // RN1 allocation
  // ---------------------------------------------------------------------------
  logic     [WIDTH-1:0] take;
  logic     [WIDTH-1:0] take_first;
  logic     [WIDTH-1:0] take_second;
  logic     [WIDTH-1:0] grant;
  ckpt_id_t             low_id;
  ckpt_id_t             high_id;
  logic                 have_one;
  logic                 have_two;

  // Branches killed in RN1 never take an id.
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      take[i] = ts.valid[i] && ts.ckpt[i] &&
          !(kill.valid[ts.tid[i]] && seq_at_or_after(ts.seq[i], kill.seq[ts.tid[i]]));
    end
  end

  // first and second taker of the group
  always_comb begin
    logic seen_one;
    logic seen_two;
    seen_one    = 1'b0;
    seen_two    = 1'b0;
    take_first  = '0;
    take_second = '0;
    for (int i = 0; i < WIDTH; i++) begin
      take_first[i]  = take[i] && !seen_one;
      take_second[i] = take[i] && seen_one && !seen_two;
      seen_two       = seen_two || (take[i] && seen_one);
      seen_one       = seen_one || take[i];
    end
  end

  // lowest and highest free ids
  always_comb begin
    low_id   = '0;
    high_id  = '0;
    have_one = 1'b0;
    for (int c = CKPTS - 1; c >= 0; c--) begin
      if (!used_q[c]) begin
        low_id   = ckpt_id_t'(c);
        have_one = 1'b1;
      end
    end
    for (int c = 0; c < CKPTS; c++) begin
      if (!used_q[c]) high_id = ckpt_id_t'(c);
    end
    have_two = have_one && (low_id != high_id);
  end

  assign grant = (take_first & {WIDTH{have_one}}) | (take_second & {WIDTH{have_two}});

  always_comb begin
    alloc        = '0;
    owner_d      = owner_q;
    branch_seq_d = branch_seq_q;
    for (int i = 0; i < WIDTH; i++) begin
      if (take_first[i] && have_one) begin
        alloc[low_id]        = 1'b1;
        owner_d[low_id]      = ts.tid[i];
        branch_seq_d[low_id] = ts.seq[i];
      end
      if (take_second[i] && have_two) begin
        alloc[high_id]        = 1'b1;
        owner_d[high_id]      = ts.tid[i];
        branch_seq_d[high_id] = ts.seq[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frees
  // ---------------------------------------------------------------------------
  // A mispredicted branch keeps its checkpoint until the restore reads it,
  // because a freed id could be taken by another branch and overwritten
  // before a delayed restore. A committed-table restore ends every checkpoint
  // of its thread, since no live branch of that thread is left behind it.
  always_comb begin
    release_mask = '0;
    for (int c = 0; c < CKPTS; c++) begin
      if (used_q[c]) begin
        if (kill.valid[owner_q[c]] && seq_at_or_after(branch_seq_q[c], kill.seq[owner_q[c]])) begin
          release_mask[c] = 1'b1;
        end
        if (recov.req_valid && recov.req_commit && recov.req_tid == owner_q[c]) begin
          release_mask[c] = 1'b1;
        end
        if (recov.req_valid && !recov.req_commit && recov.req_tid == owner_q[c] &&
            recov.req_ckpt == ckpt_id_t'(c)) begin
          release_mask[c] = 1'b1;
        end
        for (int p = 0; p < NUM_BR_PORTS; p++) begin
          if (recov.res_valid[p] && !recov.res_mispredict[p] && recov.res_ckpt_valid[p] &&
              recov.res_ckpt[p] == ckpt_id_t'(c) && recov.res_tid[p] == owner_q[c] &&
              recov.res_seq[p] == branch_seq_q[c]) begin
            release_mask[c] = 1'b1;
          end
        end
      end
    end
  end

  assign used_d = (used_q & ~release_mask) | alloc;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  // The counts take a free one cycle after the id leaves the used set, which
  // keeps the kill compare and the release popcount in separate cycles. The
  // owner of a freed id still reads correctly then, because an id freed in
  // one cycle cannot be taken before the next.
  logic [      CKPTS-1:0] release_q;
  cnt_t [NUM_THREADS-1:0] occ_q;
  cnt_t                   free_cnt_q;
  cnt_t [NUM_THREADS-1:0] occ_d;
  cnt_t                   free_cnt_d;

  // The grants arrive late from the kill compare, so they pick one of three
  // sums formed from registers alone rather than entering the adder.
  function automatic cnt_t after_grants(cnt_t base, logic [1:0] granted, logic up);
    cnt_t one;
    cnt_t two;
    one = up ? base + cnt_t'(1) : base - cnt_t'(1);
    two = up ? base + cnt_t'(2) : base - cnt_t'(2);
    case (granted)
      2'd0:    return base;
      2'd1:    return one;
      default: return two;
    endcase
  endfunction

  always_comb begin
    cnt_t       free_base;
    logic [1:0] granted_total;
    free_base     = free_cnt_q + cnt_t'($countones(release_q));
    granted_total = 2'($countones(grant));
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [CKPTS-1:0] freed;
      logic [      1:0] granted;
      cnt_t             occ_base;
      granted = '0;
      for (int i = 0; i < WIDTH; i++) begin
        granted = granted + 2'(grant[i] && ts.tid[i] == tid_t'(t));
      end
      for (int c = 0; c < CKPTS; c++) begin
        freed[c] = release_q[c] && owner_q[c] == tid_t'(t);
      end
      occ_base = occ_q[t] - cnt_t'($countones(freed));
      occ_d[t] = after_grants(occ_base, granted, 1'b1);
    end
    free_cnt_d = after_grants(free_base, granted_total, 1'b0);
  end

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  logic     [WIDTH-1:0] rn2_valid_q;
  ckpt_id_t [WIDTH-1:0] rn2_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q       <= '0;
      owner_q      <= '0;
      branch_seq_q <= '0;
      rn2_valid_q  <= '0;
      rn2_id_q     <= '0;
      release_q    <= '0;
      occ_q        <= '0;
      free_cnt_q   <= cnt_t'(CKPTS);
    end else begin
      used_q       <= used_d;
      owner_q      <= owner_d;
      branch_seq_q <= branch_seq_d;
      rn2_valid_q  <= grant;
      for (int i = 0; i < WIDTH; i++) begin
        rn2_id_q[i] <= take_first[i] ? low_id : high_id;
      end
      release_q  <= release_mask;
      occ_q      <= occ_d;
      free_cnt_q <= free_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot writes
  // ---------------------------------------------------------------------------
  // Port 1 wins a clash on one id, which rename never produces.
  for (genvar c = 0; c < CKPTS; c++) begin : g_entry
    always_ff @(posedge clk) begin
      if (ckpt.snap_valid[1] && ckpt.snap_id[1] == ckpt_id_t'(c)) begin
        map_q[c] <= ckpt.snap_map[1];
      end else if (ckpt.snap_valid[0] && ckpt.snap_id[0] == ckpt_id_t'(c)) begin
        map_q[c] <= ckpt.snap_map[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Restore port
  // ---------------------------------------------------------------------------
  logic rs_valid_q;
  tid_t rs_tid_q;
  map_t rs_map_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rs_valid_q <= 1'b0;
      rs_tid_q   <= '0;
    end else begin
      rs_valid_q <= recov.req_valid;
      rs_tid_q   <= recov.req_tid;
    end
  end

  always_ff @(posedge clk) begin
    if (recov.req_valid) begin
      rs_map_q <= recov.req_commit ? recov.cm_map : map_q[recov.req_ckpt];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ckpt.rn2_valid = rn2_valid_q;
  assign ckpt.rn2_id    = rn2_id_q;
  assign ckpt.rs_valid  = rs_valid_q;
  assign ckpt.rs_tid    = rs_tid_q;
  assign ckpt.rs_map    = rs_map_q;
  assign ckpt.occ       = occ_q;
  assign ckpt.free_cnt  = free_cnt_q;

endmodule
