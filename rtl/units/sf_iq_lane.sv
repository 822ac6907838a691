// =============================================================================
// sf_iq_lane.sv : dispatch lanes of one issue queue
// =============================================================================

module sf_iq_lane
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter int ENTRIES = 32,
    parameter int LANES   = 4
) (
    // dispatch group
    input  logic    [  WIDTH-1:0]            ds_valid,
    input  logic    [  WIDTH-1:0]            ds_killed,
    input  logic    [  WIDTH-1:0][WIDTH-1:0] slot_before,
    input  logic    [ENTRIES-1:0]            free,
    output iq_idx_t [  WIDTH-1:0]            ds_idx,

    // lanes and the entries they write
    output logic [  LANES-1:0]              lane_we,
    output logic [  LANES-1:0][  WIDTH-1:0] lane_slot,
    output logic [  LANES-1:0][  LANES-1:0] lane_before,
    output logic [  LANES-1:0][ENTRIES-1:0] free_onehot,
    output logic [ENTRIES-1:0]              write
);

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Slots of this queue take lanes in slot order, and lane k takes the k-th
  // free entry. A killed slot keeps its lane and leaves the entry free.
  logic    [WIDTH-1:0][      2:0] rank;
  iq_idx_t [LANES-1:0]            free_idx;
  logic    [LANES-1:0]            lane_valid;
  logic    [LANES-1:0]            free_found;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      rank[s] = '0;
      for (int r = 0; r < s; r++) rank[s] += 3'(ds_valid[r]);
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int s = 0; s < WIDTH; s++) lane_slot[k][s] = ds_valid[s] && (rank[s] == 3'(k));
      lane_valid[k] = |lane_slot[k];
      lane_we[k]    = lane_valid[k] && !(|(lane_slot[k] & ds_killed)) && free_found[k];
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_before[k][l] = 1'b0;
        for (int s = 0; s < WIDTH; s++) begin
          for (int t = 0; t < WIDTH; t++) begin
            if (lane_slot[k][s] && lane_slot[l][t] && slot_before[s][t]) lane_before[k][l] = 1'b1;
          end
        end
      end
    end
  end

  sf_iq_free #(
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_free (
      .free  (free),
      .onehot(free_onehot),
      .idx   (free_idx),
      .found (free_found)
  );

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      ds_idx[s] = '0;
      for (int k = 0; k < LANES; k++) begin
        if (rank[s] == 3'(k)) ds_idx[s] = free_idx[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries written
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      write[e] = 1'b0;
      for (int k = 0; k < LANES; k++) begin
        if (lane_we[k] && free_onehot[k][e]) write[e] = 1'b1;
      end
    end
  end

endmodule
