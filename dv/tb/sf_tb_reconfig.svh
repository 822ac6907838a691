// =============================================================================
// sf_tb_reconfig.svh : reconfiguration traffic and checks
// =============================================================================

class sf_tb_reconfig;

  virtual sf_tb_if vif;
  sf_tb_cfg        cfg;
  sf_tb_apb        apb;

  function new(virtual sf_tb_if vif, sf_tb_cfg cfg, sf_tb_apb apb);
    this.vif = vif;
    this.cfg = cfg;
    this.apb = apb;
  endfunction

  function void reset();
  endfunction

  function void step();
  endfunction

  function bit done();
    return 1'b1;
  endfunction

  function void report();
  endfunction

endclass
