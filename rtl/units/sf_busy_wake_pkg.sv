// =============================================================================
// sf_busy_wake_pkg.sv : wakeup lane layout for busy table and queues
// =============================================================================

package sf_busy_wake_pkg;

  import sf_build_pkg::*;
  import sf_pkg::*;

  localparam int NUM_WK = 16;

  typedef logic [NUM_WK-1:0] lanes_t;

  // ---------------------------------------------------------------------------
  // Lane groups
  // ---------------------------------------------------------------------------
  localparam logic [NUM_CLASSES-1:0] ONE_CLASSES = 11'b100_0000_0011;
  localparam logic [NUM_CLASSES-1:0] SCHED_CLASSES = 11'b001_0001_0100;
  localparam logic [NUM_CLASSES-1:0] LOAD_CLASSES = 11'b000_0001_0000;

  // ports below p that execute one of the classes
  function automatic int rank(logic [NUM_CLASSES-1:0] classes, int p);
    int count = 0;
    for (int q = 0; q < p; q++) if (|(PORT_CLASSES[q] & classes)) count++;
    return count;
  endfunction

  localparam int L_ONE = 0;
  localparam int L_SCHED = L_ONE + rank(ONE_CLASSES, NUM_PORTS);
  localparam int L_CONF = L_SCHED + rank(SCHED_CLASSES, NUM_PORTS);
  localparam int L_DIV = L_CONF + rank(LOAD_CLASSES, NUM_PORTS);
  localparam int L_FDIV = L_DIV + 1;
  localparam int L_REFILL = L_FDIV + 1;
  localparam int L_USED = L_REFILL + NUM_LD_PORTS;

  // ---------------------------------------------------------------------------
  // Lanes of each file and lanes with a shadow
  // ---------------------------------------------------------------------------
  // A one-cycle op, a multiply or an integer divide writes an integer
  // register, and an FP divide an FP register. Loads, FMA-pipe ops and
  // refills may write either file. Only one-cycle and scheduled wakeups carry
  // a shadow mask.
  function automatic lanes_t file_lanes(bit fp);
    lanes_t lanes = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (|(PORT_CLASSES[p] & ONE_CLASSES)) lanes[L_ONE+rank(ONE_CLASSES, p)] = !fp;
      if (|(PORT_CLASSES[p] & SCHED_CLASSES)) begin
        lanes[L_SCHED+rank(SCHED_CLASSES, p)] = !fp || PORT_CLASSES[p][OC_LOAD] ||
            PORT_CLASSES[p][OC_FPU];
      end
      if (|(PORT_CLASSES[p] & LOAD_CLASSES)) lanes[L_CONF+rank(LOAD_CLASSES, p)] = 1'b1;
    end
    lanes[L_DIV]  = !fp;
    lanes[L_FDIV] = fp;
    for (int k = 0; k < NUM_LD_PORTS; k++) lanes[L_REFILL+k] = 1'b1;
    return lanes;
  endfunction

  function automatic lanes_t shadow_lanes();
    lanes_t lanes = '0;
    for (int l = L_ONE; l < L_CONF; l++) lanes[l] = 1'b1;
    return lanes;
  endfunction

  localparam lanes_t INT_LANES = file_lanes(1'b0);
  localparam lanes_t FP_LANES = file_lanes(1'b1);
  localparam lanes_t SHADOW_LANES = shadow_lanes();

endpackage
