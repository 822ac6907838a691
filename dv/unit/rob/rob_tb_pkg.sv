// =============================================================================
// rob_tb_pkg.sv : op record and helpers for the reorder buffer testbench
// =============================================================================

package rob_tb_pkg;

  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int NEVER = 32'h3fff_ffff;

  // ---------------------------------------------------------------------------
  // Deterministic generator (xorshift64)
  // ---------------------------------------------------------------------------
  class Rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'h1;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[31:0];
    endfunction

    // value in [0, n)
    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return next() % n;
    endfunction

    // true with probability per_mille / 1000
    function bit chance(int unsigned per_mille);
      return below(1000) < per_mille;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One micro-op as the testbench sees it
  // ---------------------------------------------------------------------------
  class RobOp;
    int        uid;
    int        tid;
    seq_t      seq;
    op_class_e cls;
    areg_t     adst;
    ptag_t     pdst;
    preg_t     pold;
    bit        alloc;
    bit        elim;
    bit        zero;
    bit        done_at_ds;
    bit        two_halves;
    bit        serial;
    brtag_t    br_tag;

    // branch
    bit        is_branch;
    bit        mispredict;
    bit        want_ckpt;
    bit        force_ckpt;
    bit        ckpt_valid;
    int        ckpt;

    // completion plan
    int        latency;
    bit        withhold;
    bit        exc;
    cause_t    cause;
    fflags_t   fflags;

    // life
    int        pick_cycle   = NEVER;
    int        ds_cycle     = NEVER;
    rob_id_t   rob;
    int        kill_cycle   = NEVER;
    int        retire_cycle = NEVER;
    int        ready_at     = NEVER;
    bit        late;
    int        done_vis     = NEVER;
    int        exc_vis      = NEVER;
    int        halves_seen;
    int        resolve_pin  = NEVER;
    bit        resolved;

    function bit maps();
      return adst.valid && (adst.fp || adst.idx != '0);
    endfunction

    function bit owes_release();
      return maps() && pdst.preg != '0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Completion events on the pins
  // ---------------------------------------------------------------------------
  typedef enum int {
    EV_WB,
    EV_LD,
    EV_REFILL,
    EV_BR,
    EV_STALE_WB,
    EV_STALE_BR,
    EV_BAD_SEQ_BR
  } ev_kind_e;

  class CplEvent;
    ev_kind_e kind;
    RobOp     op;
    bit       exc;
  endclass

  function automatic int map_index(areg_t a);
    return int'({a.fp, a.idx});
  endfunction

endpackage
