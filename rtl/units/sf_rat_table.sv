// =============================================================================
// sf_rat_table.sv : per-thread speculative alias tables
// =============================================================================

module sf_rat_table
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int READS   = 4 * WIDTH,
    parameter int SNAPS   = 2,
    parameter int ENTRY_W = $clog2(MAP_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // RN1 reads
    input  tid_t  [READS-1:0]              rd_tid,
    input  logic  [READS-1:0][ENTRY_W-1:0] rd_entry,
    output preg_t [READS-1:0]              rd_preg,

    // RN2 writes, youngest lane highest
    input logic  [WIDTH-1:0]              wr_valid,
    input tid_t  [WIDTH-1:0]              wr_tid,
    input logic  [WIDTH-1:0][ENTRY_W-1:0] wr_entry,
    input preg_t [WIDTH-1:0]              wr_preg,

    // snapshots, with rename writes that ignore the kill
    input  logic  [WIDTH-1:0]                  snap_wr,
    input  tid_t  [SNAPS-1:0]                  snap_tid,
    input  logic  [SNAPS-1:0][      WIDTH-1:0] snap_lanes,
    output preg_t [SNAPS-1:0][MAP_ENTRIES-1:0] snap_map,

    // walker undo, restore and thread init
    input logic  [      WIDTH-1:0]              undo_valid,
    input tid_t                                 undo_tid,
    input logic  [      WIDTH-1:0][ENTRY_W-1:0] undo_entry,
    input preg_t [      WIDTH-1:0]              undo_preg,
    input logic                                 rs_valid,
    input tid_t                                 rs_tid,
    input preg_t [MAP_ENTRIES-1:0]              rs_map,
    input logic  [NUM_THREADS-1:0]              init
);

  typedef logic [MAP_ENTRIES-1:0] mask_t;

  preg_t             map_q    [NUM_THREADS][MAP_ENTRIES];
  preg_t             map_d    [NUM_THREADS][MAP_ENTRIES];
  preg_t             snap_sel [      SNAPS][MAP_ENTRIES];

  // ---------------------------------------------------------------------------
  // Write lanes as entry masks
  // ---------------------------------------------------------------------------
  mask_t [WIDTH-1:0] wr_dec;
  mask_t [WIDTH-1:0] snap_dec;
  mask_t [WIDTH-1:0] undo_dec;

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      wr_dec[k]   = wr_valid[k] ? mask_t'(1) << wr_entry[k] : '0;
      snap_dec[k] = snap_wr[k] ? mask_t'(1) << wr_entry[k] : '0;
      undo_dec[k] = undo_valid[k] ? mask_t'(1) << undo_entry[k] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int r = 0; r < READS; r++) begin
      rd_preg[r] = map_q[rd_tid[r]][rd_entry[r]];
    end
  end

  // Snapshot lanes are already limited to the branch's thread and to slots at
  // or below the branch, so only the entry compare is left here.
  always_comb begin
    for (int p = 0; p < SNAPS; p++) begin
      mask_t [WIDTH-1:0] pick;
      mask_t             taken;
      taken = '0;
      for (int k = WIDTH - 1; k >= 0; k--) begin
        pick[k] = snap_lanes[p][k] ? snap_dec[k] & ~taken : '0;
        taken   = taken | pick[k];
      end
      for (int e = 0; e < MAP_ENTRIES; e++) begin
        preg_t value;
        value = taken[e] ? '0 : snap_sel[p][e];
        for (int k = 0; k < WIDTH; k++) begin
          value = value | ({PREG_W{pick[k][e]}} & wr_preg[k]);
        end
        snap_map[p][e] = (e == 0) ? '0 : value;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < SNAPS; p++) begin
      snap_sel[p] = map_q[snap_tid[p]];
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // Order of the write sources: rename, undo lanes in lane order, restore,
  // init. A restore during a backward walk must beat the undo writes it ends.
  // Lane picks are one-hot masks over the entries, formed from early signals,
  // so the late rename data passes a single AND-OR level.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      mask_t [WIDTH-1:0] wr_pick;
      mask_t [WIDTH-1:0] undo_pick;
      mask_t             taken;
      mask_t             keep;
      logic              whole;

      whole = init[t] || (rs_valid && rs_tid == tid_t'(t));
      taken = whole ? '1 : '0;
      for (int k = WIDTH - 1; k >= 0; k--) begin
        undo_pick[k] = (undo_tid == tid_t'(t)) ? undo_dec[k] & ~taken : '0;
        taken        = taken | undo_pick[k];
      end
      for (int k = WIDTH - 1; k >= 0; k--) begin
        wr_pick[k] = (wr_tid[k] == tid_t'(t)) ? wr_dec[k] & ~taken : '0;
        taken      = taken | wr_pick[k];
      end
      keep = ~taken;

      for (int e = 0; e < MAP_ENTRIES; e++) begin
        preg_t value;
        value = '0;
        if (keep[e]) value = map_q[t][e];
        if (whole && !init[t]) value = rs_map[e];
        for (int k = 0; k < WIDTH; k++) begin
          value = value | ({PREG_W{wr_pick[k][e]}} & wr_preg[k]) |
                  ({PREG_W{undo_pick[k][e]}} & undo_preg[k]);
        end
        map_d[t][e] = (e == 0) ? '0 : value;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < MAP_ENTRIES; e++) begin
        if (!rst_n) begin
          map_q[t][e] <= '0;
        end else begin
          map_q[t][e] <= map_d[t][e];
        end
      end
    end
  end

endmodule
