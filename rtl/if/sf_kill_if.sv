// =============================================================================
// sf_kill_if.sv : per-thread kill bus from recovery
// =============================================================================

interface sf_kill_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  logic [NUM_THREADS-1:0] valid;
  seq_t [NUM_THREADS-1:0] seq;

  modport src (output valid, seq);
  modport dst (input  valid, seq);

  // op of thread t with sequence s is killed this cycle
  function automatic logic hits(tid_t t, seq_t s);
    return valid[t] && seq_at_or_after(s, seq[t]);
  endfunction

endinterface
