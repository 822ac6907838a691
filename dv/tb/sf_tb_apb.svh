// =============================================================================
// sf_tb_apb.svh : APB4 master with read checks
// =============================================================================

// A transfer fills in done, rdata and slverr when its access phase ends, so
// a class that keeps the handle can act on the outcome.
class sf_tb_apb_xfer;

  bit          write;
  logic [11:0] addr;
  logic [31:0] data;
  logic [3:0]  strb          = 4'hf;
  bit          check;
  logic [31:0] expect_data;
  logic [31:0] check_mask    = '1;
  bit          expect_slverr = 1'b0;

  bit          done;
  logic [31:0] rdata;
  bit          slverr;
  longint      done_cycle;

endclass

class sf_tb_apb;

  virtual sf_tb_if vif;
  sf_tb_apb_xfer   pending [$];
  sf_tb_apb_xfer   active;
  int              completed;

  function new(virtual sf_tb_if vif);
    this.vif = vif;
  endfunction

  function void reset();
    pending.delete();
    active = null;
  endfunction

  function void push(bit write, logic [11:0] addr, logic [31:0] data, bit check = 1'b0,
                     logic [31:0] expect_data = '0);
    sf_tb_apb_xfer x = new();
    x.write       = write;
    x.addr        = addr;
    x.data        = data;
    x.check       = check;
    x.expect_data = expect_data;
    pending.push_back(x);
  endfunction

  function void push_xfer(sf_tb_apb_xfer x);
    pending.push_back(x);
  endfunction

  // Read whose outcome the caller inspects through the returned handle
  function sf_tb_apb_xfer read(logic [11:0] addr);
    sf_tb_apb_xfer x = new();
    x.write = 1'b0;
    x.addr  = addr;
    pending.push_back(x);
    return x;
  endfunction

  function sf_tb_apb_xfer write(logic [11:0] addr, logic [31:0] data);
    sf_tb_apb_xfer x = new();
    x.write = 1'b1;
    x.addr  = addr;
    x.data  = data;
    pending.push_back(x);
    return x;
  endfunction

  function bit idle();
    return active == null && pending.size() == 0;
  endfunction

  // Setup and access phases back to back. The access phase is checked in
  // its own cycle, because the engine answers without wait states.
  function void step();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;

    if (active != null) begin
      string kind = active.write ? "write" : "read";
      vif.psel    = 1'b1;
      vif.penable = 1'b1;
      if (!vif.pready) begin
        tb_error($sformatf("APB %s of 0x%03h: pready low in the access phase", kind, active.addr));
      end else begin
        active.done       = 1'b1;
        active.rdata      = vif.prdata;
        active.slverr     = vif.pslverr;
        active.done_cycle = tb_cycle;
        if (vif.pslverr != active.expect_slverr)
          tb_error($sformatf("APB %s of 0x%03h: pslverr %0b, expected %0b", kind, active.addr,
                             vif.pslverr, active.expect_slverr));
        else if (!active.write && active.check &&
                 (vif.prdata & active.check_mask) !== (active.expect_data & active.check_mask))
          tb_error($sformatf("APB read of 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h",
                             active.addr, vif.prdata, active.expect_data, active.check_mask));
      end
      completed++;
      active = null;
      return;
    end

    if (pending.size() > 0) begin
      active      = pending.pop_front();
      vif.psel    = 1'b1;
      vif.pwrite  = active.write;
      vif.paddr   = active.addr;
      vif.pwdata  = active.data;
      vif.pstrb   = active.write ? active.strb : 4'h0;
      vif.pprot   = '0;
    end
  endfunction

endclass
