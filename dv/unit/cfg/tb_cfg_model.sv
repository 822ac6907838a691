// =============================================================================
// tb_cfg_model.sv : cycle model of the configuration unit register map
// =============================================================================

module tb_cfg_model
  import sf_build_pkg::*, sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // stimulus as the unit samples it
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic   [           11:0]              paddr,
    input logic   [           31:0]              pwdata,
    input logic   [            3:0]              pstrb,
    input logic   [NUM_THREADS-1:0]              park_req,
    input logic   [NUM_THREADS-1:0]              offline_req,
    input logic   [NUM_THREADS-1:0]              idle,
    input logic   [NUM_THREADS-1:0]              flush_ack,
    input logic   [NUM_THREADS-1:0]              release_done,
    input logic   [NUM_THREADS-1:0][   SLOT_W:0] renamed,
    input logic   [NUM_THREADS-1:0][   SLOT_W:0] retired,
    input logic   [NUM_THREADS-1:0][REPLAY_W-1:0] replayed,
    input stall_e [NUM_THREADS-1:0]              stall,
    input logic   [NUM_THREADS-1:0]              ckpt_fallback,
    input cnt_t   [NUM_THREADS-1:0][NUM_RES-1:0] occ,
    input cnt_t                                  int_free,
    input cnt_t                                  fp_free,
    input logic   [  NUM_PORTS-1:0]              port_busy,

    // outputs of the unit, compared on the falling edge
    input logic          [           31:0]              prdata,
    input logic                                         pready,
    input logic                                         pslverr,
    input logic                                         cfg_irq,
    input logic          [NUM_THREADS-1:0]              park_ack,
    input logic          [NUM_THREADS-1:0]              offline_ack,
    input thread_state_e [NUM_THREADS-1:0]              state,
    input logic          [NUM_THREADS-1:0]              init,
    input logic          [NUM_THREADS-1:0][        3:0] weight,
    input logic          [            5:0]              starve_bound,
    input cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] limit,
    input cnt_t          [NUM_THREADS-1:0][NUM_RES-1:0] reserve,
    input logic          [  NUM_PORTS-1:0]              fence,
    input logic          [            7:0]              replay_thresh,
    input logic          [NUM_THREADS-1:0]              flush_req,
    input logic          [NUM_THREADS-1:0]              flush_report,
    input logic          [NUM_THREADS-1:0]              release_req
);

  // ---------------------------------------------------------------------------
  // Register map facts
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h5346_534D;
  localparam longint unsigned WRAP = 64'h1_0000_0000;

  localparam int A_ID = 'h000;
  localparam int A_VERSION = 'h004;
  localparam int A_MODE = 'h008;
  localparam int A_CTRL = 'h00C;
  localparam int A_DRAIN_BOUND = 'h010;
  localparam int A_STATUS = 'h014;
  localparam int A_ERROR = 'h018;
  localparam int A_IRQ_STATUS = 'h01C;
  localparam int A_IRQ_ENABLE = 'h020;
  localparam int A_THREAD_STATE = 'h024;
  localparam int A_APPLY = 'h028;
  localparam int A_FENCE = 'h02C;
  localparam int A_FENCE_STATE = 'h030;
  localparam int A_REPLAY_THRESH = 'h034;
  localparam int A_WEIGHT = 'h038;
  localparam int A_STARVE_BOUND = 'h03C;
  localparam int A_WEIGHT_LIVE = 'h040;
  localparam int A_STARVE_LIVE = 'h044;
  localparam int A_THREAD_REQ = 'h048;
  localparam int A_FREE_IREG = 'h04C;
  localparam int A_FREE_FREG = 'h050;
  localparam int A_SHADOW = 'h200;
  localparam int A_LIVE = 'h400;
  localparam int A_OCC = 'h600;
  localparam int A_COUNTER = 'h800;

  localparam int E_ADDR = 0;
  localparam int E_READ_ONLY = 1;
  localparam int E_MODE = 2;
  localparam int E_BUSY = 3;
  localparam int E_FENCE = 4;
  localparam int E_RESERVE_LIMIT = 5;
  localparam int E_RESERVE_POOL = 6;
  localparam int E_FLOOR = 7;
  localparam int E_LIMIT_POOL = 8;
  localparam int E_RANGE = 9;

  typedef enum int {
    M_OFFLINE,
    M_INIT,
    M_ACTIVE,
    M_DRAIN,
    M_FLUSH,
    M_SETTLE,
    M_PARKED,
    M_RELEASE
  } phase_e;

  typedef struct {
    bit          mapped;
    bit          writable;
    logic [31:0] value;
  } reg_t;

  function automatic int pool(int r);
    case (r)
      RES_ROB:  return ROB_SEGS;
      RES_IREG: return INT_SPEC_POOL;
      RES_FREG: return FP_SPEC_POOL;
      RES_CKPT: return CKPTS;
      RES_LDC:  return LD_CREDITS;
      RES_STC:  return ST_CREDITS;
      default:  return Q_ENTRIES[r-RES_Q0];
    endcase
  endfunction

  function automatic int floor_value(int r);
    case (r)
      RES_ROB:  return 2;
      RES_IREG: return 6;
      RES_FREG: return 6;
      RES_CKPT: return 0;
      default:  return 1;
    endcase
  endfunction

  // stall code of a counter index, or zero
  function automatic int stall_code(int index);
    if (index >= 16 + int'(STALL_EMPTY) && index <= 16 + int'(STALL_STATE)) return index - 16;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  int                                          m_mode;
  bit                                          m_flush_mode;
  int                                          m_drain_bound;
  logic            [            9:0]           m_error;
  bit                                          m_done;
  logic            [            1:0]           m_irq_enable;
  logic            [  NUM_PORTS-1:0]           m_fence;
  int                                          m_replay;
  int                                          m_weight_shadow [NUM_THREADS];
  int                                          m_weight        [NUM_THREADS];
  int                                          m_starve_shadow;
  int                                          m_starve;
  int                                          m_limit_shadow  [NUM_THREADS] [NUM_RES];
  int                                          m_reserve_shadow[NUM_THREADS] [NUM_RES];
  int                                          m_limit         [NUM_THREADS] [NUM_RES];
  int                                          m_reserve       [NUM_THREADS] [NUM_RES];
  bit                                          m_mode_pending;
  bit                                          m_fence_pending;
  int                                          m_fence_settle;
  bit                                          m_irq;
  logic            [  NUM_PORTS-1:0]           m_port_busy;

  bit                                          m_captured;
  bit                                          m_cap_write;
  int                                          m_cap_addr;
  logic            [           31:0]           m_cap_read;
  logic            [           31:0]           m_cap_data;
  logic            [           31:0]           m_cap_ones;
  logic            [            9:0]           m_cap_refuse;

  phase_e                                      m_phase         [NUM_THREADS];
  int                                          m_drained       [NUM_THREADS];
  bit                                          m_report        [NUM_THREADS];
  logic            [NUM_THREADS-1:0]           m_park_q;
  logic            [NUM_THREADS-1:0]           m_offline_q;
  logic            [NUM_THREADS-1:0]           m_park_ack;
  bit                                          m_room;
  logic            [NUM_THREADS-1:0]           m_offline_ack;

  longint unsigned                             m_count         [NUM_THREADS] [     32];
  logic            [NUM_THREADS-1:0][SLOT_W:0] ev_renamed;
  logic            [NUM_THREADS-1:0][SLOT_W:0] ev_retired;
  logic            [NUM_THREADS-1:0][REPLAY_W-1:0] ev_replayed;
  stall_e          [NUM_THREADS-1:0]           ev_stall;
  logic            [NUM_THREADS-1:0]           ev_fallback;

  int                                          errors;
  int                                          cycle;

  // events seen, for the coverage summary
  int                                          n_refused       [         10];
  int                                          n_mode_done;
  int                                          n_fence_done;
  int                                          n_apply;
  int                                          n_parked;
  int                                          n_offline;
  int                                          n_online;
  int                                          n_drain_timeout;
  int                                          n_report_flush;
  int                                          n_late_capture;

  // counters start at zero when the simulator draws random initial values
  initial begin
    errors          = 0;
    cycle           = 0;
    n_refused       = '{default: 0};
    n_mode_done     = 0;
    n_fence_done    = 0;
    n_apply         = 0;
    n_parked        = 0;
    n_offline       = 0;
    n_online        = 0;
    n_drain_timeout = 0;
    n_report_flush  = 0;
    n_late_capture  = 0;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // Derived values
  // ---------------------------------------------------------------------------
  function automatic bit want_online(int t);
    return t < m_mode && !m_offline_q[t];
  endfunction

  function automatic thread_state_e state_of(phase_e phase);
    case (phase)
      M_OFFLINE, M_INIT:          return TS_OFFLINE;
      M_ACTIVE:                   return TS_ACTIVE;
      M_DRAIN, M_FLUSH, M_SETTLE: return TS_STOPPING;
      M_PARKED:                   return TS_PARKED;
      default:                    return TS_RELEASING;
    endcase
  endfunction

  function automatic bit settled(int t);
    case (m_phase[t])
      M_ACTIVE:  return want_online(t) && !m_park_q[t];
      M_PARKED:  return want_online(t) && m_park_q[t];
      M_OFFLINE: return !want_online(t);
      default:   return 1'b0;
    endcase
  endfunction

  function automatic bit fence_ok(logic [NUM_PORTS-1:0] value);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (value[p]) begin
        int s;
        s = PORT_SIBLING[p];
        if (s < 0) return 1'b0;
        if (value[s]) return 1'b0;
        if ((PORT_CLASSES[p] & ~PORT_CLASSES[s]) != '0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [4:0] apply_checks();
    logic [4:0] fails;
    fails = '0;
    for (int r = 0; r < NUM_RES; r++) begin
      int reserved;
      int limited;
      reserved = 0;
      limited  = 0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (m_reserve_shadow[t][r] > m_limit_shadow[t][r]) fails[0] = 1'b1;
        if (m_reserve_shadow[t][r] < floor_value(r)) fails[2] = 1'b1;
        if (m_limit_shadow[t][r] > pool(r)) fails[3] = 1'b1;
        if (t < m_mode) begin
          reserved += m_reserve_shadow[t][r];
          limited += m_limit_shadow[t][r];
        end
      end
      if (reserved > pool(r)) fails[1] = 1'b1;
      if (limited > pool(r)) fails[3] = 1'b1;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (m_weight_shadow[t] == 0) fails[4] = 1'b1;
    end
    if (m_starve_shadow == 0 || m_starve_shadow > STARVE_BOUND_MAX) fails[4] = 1'b1;
    return fails;
  endfunction

  function automatic bit mode_reserves_fit(int mode);
    for (int r = 0; r < NUM_RES; r++) begin
      int reserved;
      reserved = 0;
      for (int t = 0; t < mode && t < NUM_THREADS; t++) reserved += m_reserve[t][r];
      if (reserved > pool(r)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit mode_limits_fit(int mode);
    for (int r = 0; r < NUM_RES; r++) begin
      int limited;
      limited = 0;
      for (int t = 0; t < mode && t < NUM_THREADS; t++) limited += m_limit[t][r];
      if (limited > pool(r)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic reg_t read_reg(int addr);
    reg_t rd;
    int   t;
    int   r;
    rd.mapped   = 1'b0;
    rd.writable = 1'b0;
    rd.value    = '0;
    t = (addr >> 7) & 3;
    r = (addr >> 2) & 15;
    if ((addr & 3) != 0) return rd;
    if (addr < 'h100) begin
      rd.mapped = 1'b1;
      case (addr)
        A_ID: rd.value = ID_VALUE;
        A_VERSION:
        rd.value = {7'd0, EDGE_BUILD, 8'(NUM_PORTS), 8'(CKPTS), 4'(WIDTH), 4'(NUM_THREADS)};
        A_MODE: begin
          rd.value = 32'(m_mode);
          rd.writable = 1'b1;
        end
        A_CTRL: begin
          rd.value = 32'(m_flush_mode);
          rd.writable = 1'b1;
        end
        A_DRAIN_BOUND: begin
          rd.value = 32'(m_drain_bound);
          rd.writable = 1'b1;
        end
        A_STATUS:
        rd.value = {29'd0, m_fence_pending, m_mode_pending, m_fence_pending | m_mode_pending};
        A_ERROR: begin
          rd.value = 32'(m_error);
          rd.writable = 1'b1;
        end
        A_IRQ_STATUS: begin
          rd.value = {30'd0, |m_error, m_done};
          rd.writable = 1'b1;
        end
        A_IRQ_ENABLE: begin
          rd.value = 32'(m_irq_enable);
          rd.writable = 1'b1;
        end
        A_THREAD_STATE: begin
          for (int k = 0; k < NUM_THREADS; k++) rd.value[4*k+:4] = 4'(state_of(m_phase[k]));
        end
        A_APPLY: rd.writable = 1'b1;
        A_FENCE: begin
          rd.value = 32'(m_fence);
          rd.writable = 1'b1;
        end
        A_FENCE_STATE: begin
          logic [NUM_PORTS-1:0] fenced;
          fenced   = m_fence & ~m_port_busy;
          rd.value = (32'(m_port_busy) << 16) | 32'(fenced);
        end
        A_REPLAY_THRESH: begin
          rd.value = 32'(m_replay);
          rd.writable = 1'b1;
        end
        A_WEIGHT: begin
          for (int k = 0; k < NUM_THREADS; k++) rd.value[4*k+:4] = 4'(m_weight_shadow[k]);
          rd.writable = 1'b1;
        end
        A_STARVE_BOUND: begin
          rd.value = 32'(m_starve_shadow);
          rd.writable = 1'b1;
        end
        A_WEIGHT_LIVE: begin
          for (int k = 0; k < NUM_THREADS; k++) rd.value[4*k+:4] = 4'(m_weight[k]);
        end
        A_STARVE_LIVE: rd.value = 32'(m_starve);
        A_THREAD_REQ: begin
          for (int k = 0; k < NUM_THREADS; k++) begin
            rd.value[k]    = m_park_q[k];
            rd.value[8+k]  = m_park_ack[k];
            rd.value[16+k] = m_offline_q[k];
            rd.value[24+k] = m_offline_ack[k];
          end
        end
        A_FREE_IREG: rd.value = 32'(int_free);
        A_FREE_FREG: rd.value = 32'(fp_free);
        default: rd.mapped = 1'b0;
      endcase
    end else if (addr >= A_SHADOW && addr < A_LIVE + 'h200 && t < NUM_THREADS && r < NUM_RES) begin
      bit upper;
      upper = (addr & 'h40) != 0;
      rd.mapped = 1'b1;
      rd.writable = addr < A_LIVE;
      if (addr < A_LIVE) rd.value = 32'(upper ? m_reserve_shadow[t][r] : m_limit_shadow[t][r]);
      else rd.value = 32'(upper ? m_reserve[t][r] : m_limit[t][r]);
    end else if (addr >= A_OCC && addr < A_COUNTER && t < NUM_THREADS && r < NUM_RES &&
                 (addr & 'h40) == 0) begin
      rd.mapped = 1'b1;
      rd.value  = 32'(occ[t][r]);
    end else if (addr >= A_COUNTER && addr < A_COUNTER + 'h200 && t < NUM_THREADS) begin
      int index;
      index = (addr >> 2) & 31;
      if (index <= 3 || stall_code(index) != 0) begin
        rd.mapped = 1'b1;
        rd.value  = 32'(m_count[t][index]);
      end
    end
    return rd;
  endfunction

  // ---------------------------------------------------------------------------
  // One clock edge
  // ---------------------------------------------------------------------------
  task automatic model_reset();
    m_mode          = 1;
    m_flush_mode    = 1'b0;
    m_drain_bound   = DRAIN_BOUND_RESET;
    m_error         = '0;
    m_done          = 1'b0;
    m_irq_enable    = '0;
    m_fence         = '0;
    m_replay        = 64;
    m_starve_shadow = STARVE_BOUND_RESET;
    m_starve        = STARVE_BOUND_RESET;
    m_mode_pending  = 1'b0;
    m_fence_pending = 1'b0;
    m_fence_settle  = 0;
    m_irq           = 1'b0;
    m_port_busy     = '0;
    m_captured      = 1'b0;
    m_cap_write     = 1'b0;
    m_cap_read      = '0;
    m_cap_refuse    = '0;
    m_park_q        = '0;
    m_offline_q     = '0;
    m_park_ack      = '0;
    m_room          = 1'b0;
    m_offline_ack   = '0;
    ev_renamed      = '0;
    ev_retired      = '0;
    ev_replayed     = '0;
    ev_stall        = {NUM_THREADS{STALL_NONE}};
    ev_fallback     = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      m_weight_shadow[t] = 1;
      m_weight[t]        = 1;
      m_phase[t]         = (t == 0) ? M_ACTIVE : M_OFFLINE;
      m_drained[t]       = 0;
      m_report[t]        = 1'b0;
      for (int r = 0; r < NUM_RES; r++) begin
        m_limit_shadow[t][r]   = pool(r);
        m_limit[t][r]          = pool(r);
        m_reserve_shadow[t][r] = floor_value(r);
        m_reserve[t][r]        = floor_value(r);
      end
      for (int c = 0; c < 32; c++) m_count[t][c] = 0;
    end
  endtask

  task automatic model_step();
    reg_t                     bus;
    logic   [           31:0] lanes;
    logic   [           31:0] merged;
    logic   [            9:0] refuse;
    bit                       busy;
    bit                       done;
    bit                       fire;
    bit                       apply;
    bit                       mode_done;
    bit                       fence_done;
    bit                       all_settled;
    phase_e                   next_phase       [NUM_THREADS];
    logic   [NUM_THREADS-1:0] next_offline_ack;
    bit                       next_irq;
    bit                       next_room;

    busy = m_mode_pending || m_fence_pending;

    // room for a thread to come online, from the limits in force before this edge
    next_room = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int r = 0; r < NUM_RES; r++) begin
        if (int'(occ[t][r]) > m_limit[t][r]) next_room = 1'b0;
      end
    end
    for (int b = 0; b < 4; b++) lanes[8*b+:8] = {8{pstrb[b]}};

    // decision on the transfer in its capture cycle, from the current state
    bus    = read_reg(int'(paddr));
    merged = (bus.value & ~lanes) | (pwdata & lanes);
    refuse = '0;
    if (!bus.mapped) begin
      refuse[E_ADDR] = 1'b1;
    end else if (pwrite && !bus.writable) begin
      refuse[E_READ_ONLY] = 1'b1;
    end else if (pwrite && int'(paddr) == A_MODE) begin
      refuse[E_BUSY] = busy;
      if (!(merged == 1 || (merged == 2 && NUM_THREADS >= 2) || (merged == 4 && NUM_THREADS >= 4))) begin
        refuse[E_MODE] = 1'b1;
      end else begin
        refuse[E_RESERVE_POOL] = !mode_reserves_fit(int'(merged));
        refuse[E_LIMIT_POOL]   = !mode_limits_fit(int'(merged));
      end
    end else if (pwrite && int'(paddr) == A_FENCE) begin
      refuse[E_BUSY]  = busy;
      refuse[E_FENCE] = !fence_ok(merged[NUM_PORTS-1:0]);
    end else if (pwrite && int'(paddr) == A_APPLY && merged[0]) begin
      logic [4:0] fails;
      fails                   = apply_checks();
      refuse[E_BUSY]          = busy;
      refuse[E_RESERVE_LIMIT] = fails[0];
      refuse[E_RESERVE_POOL]  = fails[1];
      refuse[E_FLOOR]         = fails[2];
      refuse[E_LIMIT_POOL]    = fails[3];
      refuse[E_RANGE]         = fails[4];
    end

    // completion of the captured transfer
    done = psel && penable && m_captured;
    fire = done && m_cap_write && m_cap_refuse == '0;
    apply = fire && m_cap_addr == A_APPLY && m_cap_data[0];

    // thread machines, from the current registered requests
    all_settled = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      bit want;
      want = want_online(t);
      if (!settled(t)) all_settled = 1'b0;
      next_phase[t] = m_phase[t];
      case (m_phase[t])
        M_OFFLINE: if (want && m_room) next_phase[t] = M_INIT;
        M_INIT:    next_phase[t] = !want ? M_OFFLINE : m_park_q[t] ? M_PARKED : M_ACTIVE;
        M_ACTIVE:  if (!want || m_park_q[t]) next_phase[t] = m_flush_mode ? M_FLUSH : M_DRAIN;
        M_DRAIN: begin
          if (idle[t] || m_flush_mode) begin
            next_phase[t] = M_FLUSH;
          end else if (m_drained[t] >= m_drain_bound) begin
            next_phase[t] = M_FLUSH;
            n_drain_timeout++;
          end
        end
        M_FLUSH: begin
          if (flush_ack[t]) begin
            next_phase[t] = M_SETTLE;
            if (m_report[t]) n_report_flush++;
          end
        end
        M_SETTLE: begin
          if (idle[t]) begin
            if (!want) next_phase[t] = M_RELEASE;
            else if (m_park_q[t]) next_phase[t] = M_PARKED;
            else next_phase[t] = M_ACTIVE;
          end
        end
        M_PARKED: begin
          if (!want) next_phase[t] = M_RELEASE;
          else if (!m_park_q[t]) next_phase[t] = M_ACTIVE;
        end
        default: if (release_done[t]) next_phase[t] = M_OFFLINE;
      endcase
      next_offline_ack[t] = m_phase[t] == M_OFFLINE && m_offline_q[t];
      if (next_phase[t] == M_PARKED && m_phase[t] != M_PARKED) n_parked++;
      if (next_phase[t] == M_OFFLINE && m_phase[t] == M_RELEASE) n_offline++;
      if (next_phase[t] == M_ACTIVE && m_phase[t] == M_INIT) n_online++;
    end
    mode_done  = m_mode_pending && all_settled;
    fence_done = m_fence_pending && m_fence_settle == 3 && (m_fence & m_port_busy) == '0;
    next_irq   = (m_done && m_irq_enable[0]) || ((|m_error) && m_irq_enable[1]);

    // commit the edge
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (m_phase[t] != M_DRAIN) m_drained[t] = 1;
      else if (m_drained[t] < m_drain_bound) m_drained[t]++;
      if (m_phase[t] != M_FLUSH) m_report[t] = want_online(t);
      m_phase[t] = next_phase[t];
    end
    for (int t = 0; t < NUM_THREADS; t++) m_park_ack[t] = m_phase[t] == M_PARKED;
    m_offline_ack = next_offline_ack;
    m_irq         = next_irq;

    if (m_fence_pending && m_fence_settle < 3) m_fence_settle++;
    if (mode_done) begin
      m_mode_pending = 1'b0;
      n_mode_done++;
    end
    if (fence_done) begin
      m_fence_pending = 1'b0;
      n_fence_done++;
    end

    if (done) begin
      for (int e = 0; e < 10; e++) if (m_cap_refuse[e]) n_refused[e]++;
      m_error = m_error | m_cap_refuse;
    end
    if (fire) begin
      int t;
      int r;
      t = (m_cap_addr >> 7) & 3;
      r = (m_cap_addr >> 2) & 15;
      case (m_cap_addr)
        A_MODE: begin
          m_mode         = int'(m_cap_data[2:0]);
          m_mode_pending = 1'b1;
        end
        A_CTRL:          m_flush_mode = m_cap_data[0];
        A_DRAIN_BOUND:   m_drain_bound = int'(m_cap_data[15:0]);
        A_ERROR:         m_error = (m_error & ~m_cap_ones[9:0]) | (done ? m_cap_refuse : '0);
        A_IRQ_STATUS:    if (m_cap_ones[0] && !(mode_done || fence_done)) m_done = 1'b0;
        A_IRQ_ENABLE:    m_irq_enable = m_cap_data[1:0];
        A_FENCE: begin
          m_fence         = m_cap_data[NUM_PORTS-1:0];
          m_fence_pending = 1'b1;
          m_fence_settle  = 0;
        end
        A_REPLAY_THRESH: m_replay = int'(m_cap_data[7:0]);
        A_WEIGHT: begin
          for (int k = 0; k < NUM_THREADS; k++) m_weight_shadow[k] = int'(m_cap_data[4*k+:4]);
        end
        A_STARVE_BOUND: begin
          m_starve_shadow = int'(m_cap_data[5:0]);
          if (m_starve_shadow != 0 && m_starve_shadow < NUM_THREADS) m_starve_shadow = NUM_THREADS;
        end
        default: begin
          if (m_cap_addr >= A_SHADOW && m_cap_addr < A_LIVE) begin
            if ((m_cap_addr & 'h40) != 0) m_reserve_shadow[t][r] = int'(m_cap_data[9:0]);
            else m_limit_shadow[t][r] = int'(m_cap_data[9:0]);
          end
        end
      endcase
    end
    if (apply) begin
      m_weight  = m_weight_shadow;
      m_starve  = m_starve_shadow;
      m_limit   = m_limit_shadow;
      m_reserve = m_reserve_shadow;
      n_apply++;
    end
    if (mode_done || fence_done || apply) m_done = 1'b1;

    // transfer capture
    if (psel && !m_captured) begin
      if (penable) n_late_capture++;
      m_cap_write  = pwrite;
      m_cap_addr   = int'(paddr);
      m_cap_read   = pwrite ? '0 : bus.value;
      m_cap_data   = merged;
      m_cap_ones   = pwdata & lanes;
      m_cap_refuse = refuse;
    end
    m_captured = psel && !(penable && m_captured);

    // counters, one cycle behind their events
    for (int t = 0; t < NUM_THREADS; t++) begin
      m_count[t][0] = (m_count[t][0] + 64'(ev_renamed[t])) % WRAP;
      m_count[t][1] = (m_count[t][1] + 64'(ev_retired[t])) % WRAP;
      m_count[t][2] = (m_count[t][2] + 64'(ev_replayed[t])) % WRAP;
      m_count[t][3] = (m_count[t][3] + 64'(ev_fallback[t])) % WRAP;
      if (ev_stall[t] != STALL_NONE && int'(ev_stall[t]) <= int'(STALL_STATE)) begin
        m_count[t][16+int'(ev_stall[t])] = (m_count[t][16+int'(ev_stall[t])] + 1) % WRAP;
      end
    end
    ev_renamed  = renamed;
    ev_retired  = retired;
    ev_replayed = replayed;
    ev_stall    = stall;
    ev_fallback = ckpt_fallback;

    m_room      = next_room;
    m_park_q    = park_req;
    m_offline_q = offline_req;
    m_port_busy = port_busy;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) model_reset();
    else model_step();
  end

  // ---------------------------------------------------------------------------
  // Comparison with the unit
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n) begin
      if (pready !== m_captured) fail($sformatf("pready %b, model %b", pready, m_captured));
      if (m_captured) begin
        if (pslverr !== (m_cap_refuse != '0)) begin
          fail($sformatf("pslverr %b at 0x%03x, model refusal %b", pslverr, m_cap_addr, m_cap_refuse
               ));
        end
        if (!m_cap_write && prdata !== m_cap_read) begin
          fail($sformatf("prdata 0x%08x at 0x%03x, model 0x%08x", prdata, m_cap_addr, m_cap_read));
        end
      end
      if (cfg_irq !== m_irq) fail($sformatf("cfg_irq %b, model %b", cfg_irq, m_irq));
      if (park_ack !== m_park_ack) fail($sformatf("park_ack %b, model %b", park_ack, m_park_ack));
      if (offline_ack !== m_offline_ack)
        fail($sformatf("offline_ack %b, model %b", offline_ack, m_offline_ack));
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (state[t] !== state_of(m_phase[t])) begin
          fail($sformatf(
               "thread %0d state %s, model %s", t, state[t].name(), state_of(m_phase[t]).name()));
        end
        if (init[t] !== (m_phase[t] == M_INIT)) fail($sformatf("thread %0d init %b", t, init[t]));
        if (flush_req[t] !== (m_phase[t] == M_FLUSH))
          fail($sformatf("thread %0d flush_req %b", t, flush_req[t]));
        if (flush_report[t] !== (m_phase[t] == M_FLUSH && m_report[t])) begin
          fail($sformatf("thread %0d flush_report %b", t, flush_report[t]));
        end
        if (release_req[t] !== (m_phase[t] == M_RELEASE)) begin
          fail($sformatf("thread %0d release_req %b", t, release_req[t]));
        end
        if (int'(weight[t]) != m_weight[t]) fail($sformatf("weight[%0d] %0d", t, weight[t]));
        for (int r = 0; r < NUM_RES; r++) begin
          if (int'(limit[t][r]) != m_limit[t][r] || int'(reserve[t][r]) != m_reserve[t][r]) begin
            fail($sformatf(
                 "thread %0d resource %0d limit %0d reserve %0d, model %0d %0d",
                 t,
                 r,
                 limit[t][r],
                 reserve[t][r],
                 m_limit[t][r],
                 m_reserve[t][r]
                 ));
          end
        end
      end
      if (int'(starve_bound) != m_starve) fail("starve_bound differs from the model");
      if (fence !== m_fence) fail($sformatf("fence %b, model %b", fence, m_fence));
      if (int'(replay_thresh) != m_replay) fail("replay_thresh differs from the model");
    end else begin
      // no port responds while reset is low, from its first cycle on
      if (pready !== 1'b0 || pslverr !== 1'b0) fail("APB response in reset");
      if (cfg_irq !== 1'b0) fail("cfg_irq high in reset");
      if (park_ack !== '0 || offline_ack !== '0) fail("acknowledge high in reset");
    end
  end

endmodule
