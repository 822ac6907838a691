// =============================================================================
// sf_rob_retire.sv : two-stage retire across threads
// =============================================================================

module sf_rob_retire
  import sf_build_pkg::*, sf_pkg::*;
#(
    localparam int ENTRIES = ROB_SEGS * SEG_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // entry state and thread lists
    input logic    [    ENTRIES-1:0]          ent_done,
    input logic    [    ENTRIES-1:0]          ent_exc,
    input logic    [    ENTRIES-1:0]          ent_serial,
    input logic    [    ENTRIES-1:0]          ent_alloc,
    input logic    [    ENTRIES-1:0]          ent_store,
    input logic    [    ENTRIES-1:0]          ent_load,
    input cause_t                             ent_cause     [ ENTRIES],
    input areg_t                              ent_adst      [ ENTRIES],
    input ptag_t                              ent_pdst      [ ENTRIES],
    input preg_t                              ent_pold      [ ENTRIES],
    input brtag_t                             ent_br_tag    [ ENTRIES],
    input fflags_t                            ent_fflags    [ ENTRIES],
    input logic    [NUM_THREADS-1:0]          has_seg,
    input seg_t    [NUM_THREADS-1:0]          head_seg,
    input seg_t    [NUM_THREADS-1:0]          head_next,
    input logic    [NUM_THREADS-1:0][OFF_W:0] head_off,
    input logic    [NUM_THREADS-1:0][SEG_ENTRIES-1:0] head_cols,
    input seq_t    [NUM_THREADS-1:0]          tail_seq,

    // limits on the picks
    input logic [NUM_THREADS-1:0] kill_valid,
    input seq_t [NUM_THREADS-1:0] kill_seq,
    input logic [NUM_THREADS-1:0] block,
    input logic                   lane_reserve,
    input logic [NUM_THREADS-1:0] init,

    // RT1 results and RT2 clears
    output logic    [NUM_THREADS-1:0][SLOT_W:0] rt_take,
    output logic    [      WIDTH-1:0]           rt_clr_valid,
    output rob_id_t [      WIDTH-1:0]           rt_clr_rob,
    output seq_t    [NUM_THREADS-1:0]           next_seq,
    output logic    [NUM_THREADS-1:0][WIDTH-1:0] ld_free,
    output logic    [NUM_THREADS-1:0][WIDTH-1:0] st_free,
    output logic    [NUM_THREADS-1:0]           head_valid,
    output logic    [NUM_THREADS-1:0]           head_exc,
    output cause_t  [NUM_THREADS-1:0]           head_cause,
    output brtag_t  [NUM_THREADS-1:0]           head_br_tag,

    // RT2 results
    output logic  [       SLOT_W:0] rt2_count,
    output logic  [NUM_THREADS-1:0] rt2_busy,
    output logic  [      WIDTH-1:0] cw_valid,
    output tid_t  [      WIDTH-1:0] cw_tid,
    output areg_t [      WIDTH-1:0] cw_areg,
    output preg_t [      WIDTH-1:0] cw_preg,
    output logic  [      WIDTH-1:0] rel_valid,
    output ptag_t [      WIDTH-1:0] rel_tag,
    output logic  [      WIDTH-1:0] occ_valid,
    output tid_t  [      WIDTH-1:0] occ_tid,
    output logic  [      WIDTH-1:0] occ_fp,

    // retire report
    output logic    [      WIDTH-1:0]           rt_valid,
    output retire_t [      WIDTH-1:0]           rt,
    output logic    [NUM_THREADS-1:0][SLOT_W:0] retired
);

  typedef logic [OFF_W+1:0] span_t;
  typedef logic [SLOT_W:0] count_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  seq_t    [NUM_THREADS-1:0]           next_seq_q;
  tid_t                                rotate_q;
  logic    [      WIDTH-1:0]           rt2_valid_q;
  tid_t    [      WIDTH-1:0]           rt2_tid_q;
  rob_id_t [      WIDTH-1:0]           rt2_rob_q;
  seq_t    [      WIDTH-1:0]           rt2_seq_q;
  count_t                              rt2_count_q;
  logic    [      WIDTH-1:0]           rt_valid_q;
  retire_t [      WIDTH-1:0]           rt_q;
  logic    [NUM_THREADS-1:0][SLOT_W:0] retired_q;

  // ---------------------------------------------------------------------------
  // RT1 window of each thread
  // ---------------------------------------------------------------------------
  // The window holds six consecutive entries, so no two of its slots share an
  // offset. Each offset column is read across the segments once, from the
  // head segment or the one after it, and every slot picks its column.
  localparam int FLAG_W = 3;
  localparam int KIND_W = 3;
  localparam int HEAD_W = CAUSE_W + BRTAG_W;
  localparam int COL_W  = FLAG_W + KIND_W + HEAD_W;

  rob_id_t [NUM_THREADS-1:0][      WIDTH-1:0]             window;
  seg_t    [NUM_THREADS-1:0][SEG_ENTRIES-1:0]             col_seg;
  logic    [SEG_ENTRIES-1:0][   ROB_SEGS-1:0][ COL_W-1:0] col_data;
  logic    [NUM_THREADS-1:0][SEG_ENTRIES-1:0][ COL_W-1:0] col_value;
  logic    [NUM_THREADS-1:0][      WIDTH-1:0][FLAG_W-1:0] flags;
  logic    [NUM_THREADS-1:0][      WIDTH-1:0][KIND_W-1:0] kinds;
  logic    [NUM_THREADS-1:0][     HEAD_W-1:0]             head_info;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      seg_t after;
      after = head_next[t];
      for (int j = 0; j < WIDTH; j++) begin
        span_t spot;
        spot = span_t'(head_off[t]) + span_t'(j);
        window[t][j] = {(spot < span_t'(SEG_ENTRIES)) ? head_seg[t] : after, spot[OFF_W-1:0]};
      end
      for (int c = 0; c < SEG_ENTRIES; c++) begin
        col_seg[t][c] = head_cols[t][c] ? head_seg[t] : after;
      end
    end
  end

  // An op needs a release lane when it frees a register or decrements an
  // occupancy count.
  function automatic logic uses_lane(logic alloc, areg_t dst, preg_t pold);
    return alloc || (dst.valid && (dst.fp || dst.idx != '0) && pold != '0);
  endfunction

  always_comb begin
    for (int s = 0; s < ROB_SEGS; s++) begin
      for (int c = 0; c < SEG_ENTRIES; c++) begin
        rob_id_t e;
        e = {seg_t'(s), OFF_W'(c)};
        col_data[c][s] = {ent_done[e], ent_exc[e], ent_serial[e],
                          ent_load[e], ent_store[e], uses_lane(ent_alloc[e], ent_adst[e], ent_pold[e]),
                          ent_cause[e], ent_br_tag[e]};
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_window
    for (genvar c = 0; c < SEG_ENTRIES; c++) begin : g_col
      sf_rob_read #(
          .DATA_W(COL_W),
          .DEPTH (ROB_SEGS)
      ) u_col (
          .data (col_data[c]),
          .index(col_seg[t][c]),
          .value(col_value[t][c])
      );
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < WIDTH; j++) begin
        flags[t][j] = col_value[t][window[t][j][OFF_W-1:0]][COL_W-1-:FLAG_W];
        kinds[t][j] = col_value[t][window[t][j][OFF_W-1:0]][HEAD_W+:KIND_W];
      end
      head_info[t] = col_value[t][window[t][0][OFF_W-1:0]][HEAD_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // RT1 completed prefixes
  // ---------------------------------------------------------------------------
  // Bit j of a thread's prefix is set when its first j+1 slots may retire.
  // The fill compares nothing against it, so it stays a thermometer.
  logic [NUM_THREADS-1:0][WIDTH-1:0] ready;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      seq_t in_flight;
      seq_t to_kill;
      logic stop;

      // The kill point acts on each slot from registers, off the path
      // through the flags. A mispredicted branch completes in the cycle in
      // which its resolution raises its kill, so from the first cycle in
      // which the branch can retire the ops behind it are past the kill
      // point, and after the kill the ops behind it are of the new path.
      in_flight = tail_seq[t] - next_seq_q[t];
      to_kill   = kill_seq[t] - next_seq_q[t];
      stop      = 1'b0;
      for (int j = 0; j < WIDTH; j++) begin
        logic done;
        logic exc;
        logic serial;
        logic open;
        logic ok;
        {done, exc, serial} = flags[t][j];
        open = has_seg[t] && (in_flight > seq_t'(j)) && !(kill_valid[t] && to_kill <= seq_t'(j));
        ok = open && done && !exc && !(serial && j != 0);
        if (!ok) stop = 1'b1;
        // The block comes from pins through recovery, so it clears each
        // slot after the chain rather than entering the chain.
        ready[t][j] = !stop && !block[t];
      end

      head_valid[t]                   = has_seg[t] && (in_flight != '0);
      head_exc[t]                     = head_valid[t] && flags[t][0][1];
      {head_cause[t], head_br_tag[t]} = head_info[t];
    end
  end

  // ---------------------------------------------------------------------------
  // RT1 slot fill from the rotating thread
  // ---------------------------------------------------------------------------
  // In the walker's turn at most WIDTH-2 picks may take a release lane. Ops
  // that need no lane are not held back by it.
  count_t  [NUM_THREADS-1:0]          base;
  count_t  [NUM_THREADS-1:0][WIDTH:0] lanes_before;
  logic    [      WIDTH-1:0]          pick_valid;
  tid_t    [      WIDTH-1:0]          pick_tid;
  rob_id_t [      WIDTH-1:0]          pick_rob;
  seq_t    [      WIDTH-1:0]          pick_seq;
  count_t                             pick_lanes;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      lanes_before[t][0] = '0;
      for (int j = 0; j < WIDTH; j++) begin
        lanes_before[t][j+1] = lanes_before[t][j] + count_t'(kinds[t][j][0]);
      end
    end
  end

  // The fill keeps the slots and lanes used so far as a one-hot state. The
  // take of every state is formed beside the threads ahead in the rotation,
  // so each thread adds only an AND-OR over the states to the chain.
  localparam int STATES = (WIDTH + 1) * (WIDTH + 1);

  typedef logic [STATES-1:0] fill_t;

  count_t [NUM_THREADS-1:0] order_take;
  count_t [NUM_THREADS-1:0] order_base;

  always_comb begin
    count_t lane_cap;
    fill_t  state;
    fill_t  next;
    lane_cap   = lane_reserve ? count_t'(WIDTH - 2) : count_t'(WIDTH);
    state      = fill_t'(1);
    pick_lanes = '0;
    for (int k = 0; k < NUM_THREADS; k++) begin
      tid_t t;
      t             = rotate_q + tid_t'(k);
      next          = '0;
      order_take[k] = '0;
      order_base[k] = '0;
      for (int u = 0; u <= WIDTH; u++) begin
        for (int l = 0; l <= u; l++) begin
          logic [WIDTH:0] fits;
          logic [WIDTH:0] take;
          // fits[j]: the first j slots fit, a prefix in j
          fits[0] = 1'b1;
          for (int j = 1; j <= WIDTH; j++) begin
            fits[j] = j <= WIDTH - u && ready[t][j-1] &&
                      count_t'(l) + lanes_before[t][j] <= lane_cap;
          end
          // take[j]: exactly j slots are taken
          for (int j = 0; j <= WIDTH; j++) begin
            take[j] = fits[j] && (j == WIDTH || !fits[j+1]);
          end
          if (state[u*(WIDTH+1)+l]) begin
            for (int j = 0; j <= WIDTH - u; j++) begin
              for (int n = 0; n <= j; n++) begin
                if (take[j] && lanes_before[t][j] == count_t'(n)) begin
                  next[(u+j)*(WIDTH+1)+l+n] = 1'b1;
                end
              end
              if (take[j]) order_take[k] = order_take[k] | count_t'(j);
            end
            order_base[k] = order_base[k] | count_t'(u);
          end
        end
      end
      state = next;
    end
    for (int u = 0; u <= WIDTH; u++) begin
      for (int l = 0; l <= u; l++) begin
        if (state[u*(WIDTH+1)+l]) pick_lanes = pick_lanes | count_t'(l);
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      rt_take[t] = order_take[tid_t'(t)-rotate_q];
      base[t]    = order_base[tid_t'(t)-rotate_q];
    end

    pick_valid = '0;
    pick_tid   = '0;
    pick_rob   = '0;
    pick_seq   = '0;
    for (int s = 0; s < WIDTH; s++) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (count_t'(s) >= base[t] && count_t'(s) < base[t] + rt_take[t]) begin
          pick_valid[s] = 1'b1;
          pick_tid[s]   = tid_t'(t);
          pick_rob[s]   = window[t][SLOT_W'(count_t'(s)-base[t])];
          pick_seq[s]   = next_seq_q[t] + seq_t'(SLOT_W'(count_t'(s) - base[t]));
        end
      end
    end
  end

  seq_t [NUM_THREADS-1:0] next_seq_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      next_seq_d[t] = init[t] ? '0 : next_seq_q[t] + seq_t'(rt_take[t]);
    end
  end

  // Credits of the picked ops, an atomic as a load. They leave as one flag
  // per window slot, which the count registers before it sums them.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < WIDTH; j++) begin
        logic load;
        logic store;
        logic taken;
        {load, store} = kinds[t][j][2:1];
        taken         = count_t'(j) < rt_take[t];
        ld_free[t][j] = taken && load;
        st_free[t][j] = taken && store && !load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq_q  <= '0;
      rotate_q    <= '0;
      rt2_valid_q <= '0;
      rt2_count_q <= '0;
    end else begin
      next_seq_q  <= next_seq_d;
      rotate_q    <= rotate_q + 1'b1;
      rt2_valid_q <= pick_valid;
      rt2_count_q <= pick_lanes;
    end
  end

  always_ff @(posedge clk) begin
    rt2_tid_q <= pick_tid;
    rt2_rob_q <= pick_rob;
    rt2_seq_q <= pick_seq;
  end

  // Entries are cleared from the RT2 registers, a cycle after their pick. No
  // kill of that cycle can reach them, because retire stops short of every
  // event that the recovery logic raises in the pick cycle.
  assign rt_clr_valid = rt2_valid_q;
  assign rt_clr_rob   = rt2_rob_q;

  // ---------------------------------------------------------------------------
  // RT2 commit, releases and report
  // ---------------------------------------------------------------------------
  logic    [      WIDTH-1:0]           report_valid;
  retire_t [      WIDTH-1:0]           report;
  logic    [NUM_THREADS-1:0][SLOT_W:0] report_count;

  // One read per lane of every field that RT2 needs
  typedef struct packed {
    logic    alloc;
    logic    store;
    logic    load;
    brtag_t  br_tag;
    areg_t   dst;
    preg_t   pdst;
    preg_t   pold;
    fflags_t fflags;
  } rt2_word_t;

  localparam int RT2_W = $bits(rt2_word_t);

  logic      [ENTRIES-1:0][RT2_W-1:0] rt2_data;
  rt2_word_t [  WIDTH-1:0]            rt2_word;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      rt2_data[e] = rt2_word_t'{
          alloc: ent_alloc[e],
          store: ent_store[e],
          load: ent_load[e],
          br_tag: ent_br_tag[e],
          dst: ent_adst[e],
          pdst: ent_pdst[e].preg,
          pold: ent_pold[e],
          fflags: ent_fflags[e]
      };
    end
  end

  for (genvar s = 0; s < WIDTH; s++) begin : g_rt2
    sf_rob_read #(
        .DATA_W(RT2_W)
    ) u_read (
        .data (rt2_data),
        .index(rt2_rob_q[s]),
        .value(rt2_word[s])
    );
  end

  logic  [WIDTH-1:0] slot_rel_valid;
  ptag_t [WIDTH-1:0] slot_rel_tag;
  logic  [WIDTH-1:0] slot_occ_valid;
  tid_t  [WIDTH-1:0] slot_occ_tid;
  logic  [WIDTH-1:0] slot_occ_fp;

  always_comb begin
    report_count = '0;
    rt2_busy     = '0;
    for (int s = 0; s < WIDTH; s++) begin
      rt2_word_t word;
      areg_t     dst;
      logic      maps;
      word = rt2_word[s];
      dst = word.dst;
      maps = dst.valid && (dst.fp || dst.idx != '0);

      cw_valid[s] = rt2_valid_q[s] && maps;
      cw_tid[s] = rt2_tid_q[s];
      cw_areg[s] = dst;
      cw_preg[s] = word.pdst;

      slot_rel_valid[s] = rt2_valid_q[s] && maps && (word.pold != '0);
      slot_rel_tag[s] = '{fp: dst.fp, preg: word.pold};
      slot_occ_valid[s] = rt2_valid_q[s] && word.alloc;
      slot_occ_tid[s] = rt2_tid_q[s];
      slot_occ_fp[s] = dst.fp;

      report_valid[s] = rt2_valid_q[s];
      report[s] = '{
          tid: rt2_tid_q[s],
          seq: rt2_seq_q[s],
          br_tag: word.br_tag,
          dst: dst,
          pdst: word.pdst,
          store: word.store,
          load: word.load,
          fflags: word.fflags
      };
      if (rt2_valid_q[s]) begin
        report_count[rt2_tid_q[s]] = report_count[rt2_tid_q[s]] + 1'b1;
        rt2_busy[rt2_tid_q[s]]     = 1'b1;
      end
    end
  end

  // Slots that use a release lane are packed onto the low lanes, in slot
  // order, which leaves the lanes from rt2_count up to the walker.
  always_comb begin
    rel_valid = '0;
    rel_tag   = '0;
    occ_valid = '0;
    occ_tid   = '0;
    occ_fp    = '0;
    for (int s = 0; s < WIDTH; s++) begin
      count_t lane;
      lane = '0;
      for (int k = 0; k < s; k++) lane = lane + count_t'(slot_rel_valid[k] || slot_occ_valid[k]);
      if (slot_rel_valid[s] || slot_occ_valid[s]) begin
        rel_valid[SLOT_W'(lane)] = slot_rel_valid[s];
        rel_tag[SLOT_W'(lane)]   = slot_rel_tag[s];
        occ_valid[SLOT_W'(lane)] = slot_occ_valid[s];
        occ_tid[SLOT_W'(lane)]   = slot_occ_tid[s];
        occ_fp[SLOT_W'(lane)]    = slot_occ_fp[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rt_valid_q <= '0;
      retired_q  <= '0;
    end else begin
      rt_valid_q <= report_valid;
      retired_q  <= report_count;
    end
  end

  always_ff @(posedge clk) begin
    rt_q <= report;
  end

  assign next_seq  = next_seq_q;
  assign rt2_count = rt2_count_q;
  assign rt_valid  = rt_valid_q;
  assign rt        = rt_q;
  assign retired   = retired_q;

endmodule
