// =============================================================================
// sf_tb_frontend.svh : front end feeding committed and wrong paths
// =============================================================================

class sf_tb_frontend;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  longint          accepted;
  int              offered [NUM_THREADS];

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
  endfunction

  function void reset();
    accepted = 0;
  endfunction

  // Lanes that carry nothing still get random contents
  function void idle_lanes();
    for (int t = 0; t < NUM_THREADS; t++)
      for (int k = 0; k < WIDTH; k++) begin
        vif.in_valid[t][k] = 1'b0;
        vif.in_uop[t][k]   = uop_t'({$urandom(), $urandom(), $urandom()});
      end
  endfunction

  function void step();
    idle_lanes();
    for (int t = 0; t < NUM_THREADS; t++) begin
      int count;

      if (vif.in_ready[t] && vif.kill_valid[t])
        tb_error($sformatf("in_ready[%0d] high in a kill cycle of the thread", t));
      if (vif.in_ready[t] && !cfg.state.may_accept[t])
        tb_error($sformatf("in_ready[%0d] high while the thread is not active", t));

      count = cfg.state.hold[t] ? 0 : sfm_fe_avail(t);
      offered[t] = count;
      if (count > 0 && chance(cfg.lane_hold))
        count = $urandom_range(count, 0);
      if (t == cfg.trickle && count > 0)
        count = !chance(cfg.trickle_rate) ? 0 : (count < cfg.trickle_ops) ? count : cfg.trickle_ops;

      for (int k = 0; k < count; k++) begin
        int   cls, func, src1, src2, src3, dst, use_imm, imm, br_tag;
        uop_t u;
        sfm_fe_uop(t, k, cls, func, src1, src2, src3, dst, use_imm, imm, br_tag);
        u.cls     = op_class_e'(cls[3:0]);
        u.func    = func_t'(func);
        u.src1    = areg_t'(src1[6:0]);
        u.src2    = areg_t'(src2[6:0]);
        u.src3    = areg_t'(src3[6:0]);
        u.dst     = areg_t'(dst[6:0]);
        u.use_imm = use_imm[0];
        u.imm     = imm;
        u.br_tag  = brtag_t'(br_tag);
        vif.in_uop[t][k]   = u;
        vif.in_valid[t][k] = 1'b1;
      end

      if (vif.in_ready[t] && count > 0) begin
        sfm_fe_accept(t, count);
        accepted += 64'(count);
        cfg.state.accepted[t] += 64'(count);
        if (cfg.verbose)
          $display("[tb] cycle %0d: thread %0d accepts %0d ops", tb_cycle, t, count);
      end
    end
  endfunction

endclass
