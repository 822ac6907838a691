// =============================================================================
// sf_sched_if.sv : issue queues, busy table and replay control
// =============================================================================

interface sf_sched_if;
  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int NWK = 16;

  // issue registers, the packets on the ports this cycle (S+1)
  logic  [NUM_PORTS-1:0]             iss_valid;
  pkt_t  [NUM_PORTS-1:0]             iss_pkt;

  // Registered tag wakeups, consumers may be selected next cycle. Each
  // receiver applies the kill, cancel and hit clear of the cycle itself.
  logic  [NWK-1:0]                   wk_valid;
  ptag_t [NWK-1:0]                   wk_tag;
  shadow_t [NWK-1:0]                 wk_shadow;

  // class may not be picked on the port this cycle
  logic  [NUM_PORTS-1:0][NUM_CLASSES-1:0] block;

  // divider accept or reject of the divide issued two cycles before
  logic                              div_acc;
  logic                              div_rej;
  logic                              fdiv_acc;
  logic                              fdiv_rej;

  // shadow slot that a load picked this cycle takes on each load port
  logic  [$clog2(SHADOW_SLOTS)-1:0]  slot_now;

  // shadow bits cancelled (miss or bank conflict) or confirmed (hit)
  shadow_t                           cancel_mask;
  shadow_t                           clear_mask;

  // outcome for the load that owns each shadow bit
  logic  [SHADOW_W-1:0]              ld_done;
  logic  [SHADOW_W-1:0]              ld_replay;

  // consumers of this thread's loads wake on confirmed hit only
  logic  [NUM_THREADS-1:0]           throttle;

  modport iq     (output iss_valid, iss_pkt,
                  input  wk_valid, wk_tag, wk_shadow, block, div_acc, div_rej, fdiv_acc, fdiv_rej,
                         slot_now, cancel_mask, clear_mask, ld_done, ld_replay);
  modport busy   (input  iss_valid, iss_pkt, slot_now, cancel_mask, clear_mask, throttle,
                  output wk_valid, wk_tag, wk_shadow, block, div_acc, div_rej, fdiv_acc, fdiv_rej);
  modport replay (input  iss_valid, iss_pkt,
                  output slot_now, cancel_mask, clear_mask, ld_done, ld_replay, throttle);

endinterface
