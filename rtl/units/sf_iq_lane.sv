// =============================================================================
// sf_iq_lane.sv : dispatch lanes and entry writes of one issue queue
// =============================================================================

module sf_iq_lane
  import sf_build_pkg::*, sf_pkg::*;
#(
    parameter  int ENTRIES = 32,
    parameter  int SRCS    = 2,
    parameter  int LANES   = 4,
    parameter  int PORT0   = 0,
    parameter  int BIND_W  = 1,
    localparam int LANE_W  = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int NSRC    = 3
) (
    // dispatch group
    input  logic      [  WIDTH-1:0]            ds_valid,
    input  port_t     [  WIDTH-1:0]            ds_port,
    input  tid_t      [  WIDTH-1:0]            ds_tid,
    input  seq_t      [  WIDTH-1:0]            ds_seq,
    input  rob_id_t   [  WIDTH-1:0]            ds_rob,
    input  op_class_e [  WIDTH-1:0]            ds_cls,
    input  func_t     [  WIDTH-1:0]            ds_func,
    input  psrc_t     [  WIDTH-1:0][ NSRC-1:0] ds_src,
    input  logic      [  WIDTH-1:0][ NSRC-1:0] ds_src_ready,
    input  shadow_t   [  WIDTH-1:0][ NSRC-1:0] ds_src_shadow,
    input  logic      [  WIDTH-1:0][ NSRC-1:0] ds_src_prod_valid,
    input  logic      [  WIDTH-1:0][ NSRC-1:0] ds_src_prod_b,
    input  iq_idx_t   [  WIDTH-1:0][ NSRC-1:0] ds_src_prod_idx,
    input  psrc_t     [  WIDTH-1:0]            ds_dst,
    input  logic      [  WIDTH-1:0]            ds_ckpt_valid,
    input  ckpt_id_t  [  WIDTH-1:0]            ds_ckpt,
    input  logic      [  WIDTH-1:0]            ds_killed,
    input  logic      [  WIDTH-1:0][WIDTH-1:0] slot_before,
    input  logic      [ENTRIES-1:0]            free,
    output iq_idx_t   [  WIDTH-1:0]            ds_idx,

    // lanes and the entries they write
    output logic [  LANES-1:0]              lane_we,
    output logic [  LANES-1:0][  LANES-1:0] lane_before,
    output logic [  LANES-1:0][ENTRIES-1:0] free_onehot,
    output logic [ENTRIES-1:0]              write,
    output logic [ENTRIES-1:0][ LANE_W-1:0] write_lane,

    // lane data
    output logic      [LANES-1:0][BIND_W-1:0] lane_bind,
    output tid_t      [LANES-1:0]             lane_tid,
    output seq_t      [LANES-1:0]             lane_seq,
    output rob_id_t   [LANES-1:0]             lane_rob,
    output op_class_e [LANES-1:0]             lane_cls,
    output func_t     [LANES-1:0]             lane_func,
    output psrc_t     [LANES-1:0]             lane_dst,
    output logic      [LANES-1:0]             lane_ckpt_valid,
    output ckpt_id_t  [LANES-1:0]             lane_ckpt,
    output psrc_t     [LANES-1:0][  SRCS-1:0] lane_src,
    output logic      [LANES-1:0][  SRCS-1:0] lane_ready,
    output shadow_t   [LANES-1:0][  SRCS-1:0] lane_shadow,
    output logic      [LANES-1:0][  SRCS-1:0] lane_prod_valid,
    output logic      [LANES-1:0][  SRCS-1:0] lane_prod_b,
    output iq_idx_t   [LANES-1:0][  SRCS-1:0] lane_prod_idx
);

  typedef logic [BIND_W-1:0] bind_t;
  typedef logic [LANE_W-1:0] lane_t;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Slots of this queue take lanes in slot order, and lane k takes the k-th
  // free entry. A killed slot keeps its lane and leaves the entry free.
  logic    [WIDTH-1:0][      2:0] rank;
  logic    [LANES-1:0][WIDTH-1:0] lane_slot;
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
  // Lane data
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bind_t              port;
    tid_t               tid;
    seq_t               seq;
    rob_id_t            rob;
    op_class_e          cls;
    func_t              func;
    psrc_t              dst;
    logic               ckpt_valid;
    ckpt_id_t           ckpt;
    psrc_t [SRCS-1:0]   src;
    logic [SRCS-1:0]    ready;
    shadow_t [SRCS-1:0] shadow;
    logic [SRCS-1:0]    prod_valid;
    logic [SRCS-1:0]    prod_b;
    iq_idx_t [SRCS-1:0] prod_idx;
  } lane_data_t;

  lane_data_t [WIDTH-1:0] slot_data;
  lane_data_t [LANES-1:0] lane_data;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      slot_data[s].port       = bind_t'(ds_port[s] - port_t'(PORT0));
      slot_data[s].tid        = ds_tid[s];
      slot_data[s].seq        = ds_seq[s];
      slot_data[s].rob        = ds_rob[s];
      slot_data[s].cls        = ds_cls[s];
      slot_data[s].func       = ds_func[s];
      slot_data[s].dst        = ds_dst[s];
      slot_data[s].ckpt_valid = ds_ckpt_valid[s];
      slot_data[s].ckpt       = ds_ckpt[s];
      for (int i = 0; i < SRCS; i++) begin
        slot_data[s].src[i]        = ds_src[s][i];
        slot_data[s].ready[i]      = ds_src_ready[s][i];
        slot_data[s].shadow[i]     = ds_src_shadow[s][i];
        slot_data[s].prod_valid[i] = ds_src_prod_valid[s][i];
        slot_data[s].prod_b[i]     = ds_src_prod_b[s][i];
        slot_data[s].prod_idx[i]   = ds_src_prod_idx[s][i];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_data[k] = '0;
      for (int s = 0; s < WIDTH; s++) begin
        lane_data[k] |= slot_data[s] & {$bits(lane_data_t) {lane_slot[k][s]}};
      end
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_bind[k]       = lane_data[k].port;
      lane_tid[k]        = lane_data[k].tid;
      lane_seq[k]        = lane_data[k].seq;
      lane_rob[k]        = lane_data[k].rob;
      lane_cls[k]        = lane_data[k].cls;
      lane_func[k]       = lane_data[k].func;
      lane_dst[k]        = lane_data[k].dst;
      lane_ckpt_valid[k] = lane_data[k].ckpt_valid;
      lane_ckpt[k]       = lane_data[k].ckpt;
      lane_src[k]        = lane_data[k].src;
      lane_ready[k]      = lane_data[k].ready;
      lane_shadow[k]     = lane_data[k].shadow;
      lane_prod_valid[k] = lane_data[k].prod_valid;
      lane_prod_b[k]     = lane_data[k].prod_b;
      lane_prod_idx[k]   = lane_data[k].prod_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Entries written
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      write[e]      = 1'b0;
      write_lane[e] = '0;
      for (int k = 0; k < LANES; k++) begin
        if (lane_we[k] && free_onehot[k][e]) begin
          write[e]      = 1'b1;
          write_lane[e] = lane_t'(k);
        end
      end
    end
  end

endmodule
