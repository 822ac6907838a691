=========================
Safi-SMT Known Issues
=========================

1 Failing Tests
===============

A failing test stays in the suite. The top-level runner reports a test of
``dv/tb/known_failures.list`` as KNOWN, so it does not fail CI, and it fails
CI for any other failure. The table below groups the listed tests by cause.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Tests
     - Build
     - Cause
   * - ``mt_rate``, ``mt_rate_edge``
     - main, edge
     - The rename rate misses its target (section 2).
   * - ``reconf_share_fence``, ``reconf_steady_fence``
     - main
     - A fence of ALU port 2 or 3 leaves its sibling to run the ops of both,
       so threads that are bound by the ALU ports keep less than 80% of
       their throughput: 79% on the steady loop and 56% on the four rate
       kernels, which together ask for more than the engine can rename
       (section 2).
   * - ``reconf_share_park``, ``reconf_share_offline``
     - main
     - With the four rate kernels, a thread that unparks or comes back
       online takes slots that the other threads were using, and they keep
       78% and 76% of their throughput. The steady-loop tests of the same
       changes keep more than 91%.
   * - ``mt_reserve``, ``mt_reserve_edge``
     - main, edge
     - The test expects thread 0 to come within a group of its
       integer-register limit while the other threads hold their reserves.
       On these kernels its issue-queue limits bind first (about 2,000
       issue-queue stall cycles and none on integer registers), so it peaks
       at 117 of 127 (main) and 100 of 117 (edge). The same limits on the
       rate kernels reach the full limit in ``mt_reserve_fill`` and
       ``mt_reserve_edge_fill``, which pass.

2 Missed Targets
================

The table below lists the measured figures that miss the specification, with
the make target that measured each. Timing figures are taken at the slow
corner after synthesis, before placement, and are described in the Safi-SMT
Engine Implementation Data Sheet.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - Figure
     - Target
     - Measured
     - Make target and note
   * - Micro-ops renamed per cycle, four threads, main build
     - at least 5.4
     - 4.96
     - ``make test-top-main``, test ``mt_rate``, a 21,000-cycle window
   * - Micro-ops renamed per cycle, two threads, edge build
     - at least 3.6
     - 3.42
     - ``make test-top-edge``, test ``mt_rate_edge``, a 21,000-cycle window
   * - Throughput kept by threads a change does not name
     - at least 80%
     - 79% (fence, main)
     - ``make test-top-main``, test ``reconf_steady_fence``; every other
       kind of change keeps 89% or more on both builds (``reconf_steady_*``)
   * - ``sf_thread_sel`` worst setup slack
     - 0 ps or more
     - -1,195 ps
     - ``make synth-thread_sel``, from the pool allowance input through the
       rank select of the second-pass room to the stall register, 65 cells,
       11 of them a buffer chain of about 560 ps
   * - ``sf_rat`` worst setup slack
     - 0 ps or more
     - -419 ps
     - ``make synth-rat``, kill input to the snapshot output; measured
       before the snapshot was moved to a DS register, not re-timed since
   * - Whole engine, ``make synth``
     - a timed netlist
     - none
     - two runs, no netlist (section 3)

The rename rate was worked in two attempts. Spare picks between the two
ports of a queue raised it from 4.67 to 4.96 (main) and from 3.29 to 3.37
(edge), and steering an ALU op to the integer queue with fewer entries per
port raised the edge figure to 3.42. The ALU ports now run at 0.92 to 0.98
packets a cycle. In the rate kernels 77.7% of the renamed ops need one of
the four ALU ports of the main build (83% of the three of the edge build),
so no scheduling can pass about 5.15 (main) or 3.63 (edge) on this code. The
port count and classes are fixed by the specification, and the kernels are
ordinary compiled code, so the miss stands.

The share of unnamed threads is measured on a steady CRC loop that each
unnamed thread runs at about 0.8 ops a cycle, in equal 1,024-cycle windows
before and during the change. With no change at all the windows agree within
96% to 104%, which is the noise floor of the measure. A fence of an ALU port
on the main build halves the ALU capacity of that queue, so the loss follows
from the fence itself. A probe that steered ALU ops by unfenced ports only
left the figure unchanged, because each thread's room in the queue binds
before the steering preference, and it was not kept. The fences of ports 5 and 8 are not measured, because
the test stops at its first failure.

``sf_thread_sel`` was worked in two attempts. Room as thermometers with
precomputed outcomes reached -1,246 ps (120,073 cells), and the second-pass
room formed behind every possible first thread for every pick length
reached -1,195 ps (140,303 cells, about three times the area before). Both
pick exactly the same ops as before in every unit test, and the rename rate
did not change.

3 Not Built or Not Measured
===========================

The items below are part of the specification but are not built, not
verified at the top level, or not measured:

* the whole engine has no netlist. The first ``make synth`` run was stopped
  by the kernel for lack of memory after 76 minutes, before mapping. The
  second reached the technology mapping after about two hours at 8.0 GB,
  mapped only the first few of the engine's modules in the next hour, and was
  stopped at the end of the work without a netlist. Cross-unit paths are not timed;
* ``sf_freelist`` has no timing figure. Two runs stopped at their time limits
  (1,570 s and 1,500 s) in the mapping of one register file, the second after
  the count update, slot writes and reads were split into modules of their
  own; the later split of the lane compares into those modules is not timed;
* ``sf_ckpt``, ``sf_dispatch``, ``sf_rob``, ``sf_busy`` and the current
  ``sf_rat`` have no figure from the stock flow step;
* ``sf_iq``, ``sf_rat`` and ``sf_thread_sel`` are each over 40,000 cells,
  so layout must take them at reduced sizes;
* coverage, formal proofs, ``make pnr`` and the gate-level check from unknown
  values;
* the occupancy registers and event counters are not checked across mode,
  park or offline changes, only across kills, walks and an apply; the
  renamed counter, the replay and fallback counters and the occupancy
  registers are checked against bounds, not exact values; the busy flags of
  ``FENCE_STATE``, ``THREAD_REQ`` while requests are active and the set
  cycle of ``STATUS.MODE_CHANGE`` are checked only for their reserved bits;
* at the top level the stall-reason counters are checked by rules that hold
  under any order (an idle thread, a thread held at one of its limits, a
  credit-starved thread, no recovery without a kill); the order itself is
  checked cycle by cycle only in the thread select unit test;
* the release of a thread's 63 committed registers is checked through the
  occupancy registers and the model's count of registers taken afterwards,
  which shows that none is lost but not that all 63 came back at once;
* raised and lowered reserves are checked only through the values in force,
  and ``reconf_pool`` reports the peak occupancy but does not check that the
  free list ran empty.

4 Weaknesses
============

The weaknesses below were found by reasoning, by probes or by the tests and
are not yet removed:

* the top-level starvation monitor reads the ports only. It leaves out a
  thread whose ops in flight beyond staging are under its smallest limit,
  64 cycles after a mispredict without a checkpoint, a thread at its own
  branch cap (32 ops past a branch not seen with a checkpoint, which also
  leaves out waits behind a branch that has a checkpoint but has not
  issued), and cycles within 8 of a withheld grant, so in the tests that
  hold back grants it judges almost no waits;
* the starvation assertion of the thread select checker counts a thread as
  waiting only while its oldest op fits its allowance and the free pools,
  so a wait caused by the allowance itself is not judged by it;
* on the edge build ``regs_count_kill`` once held thread 0 for 34 cycles at
  its branch cap with at most 16 ops in flight; the monitor now leaves this
  case out and it is not analysed;
* the walk tests bound the time of an offline change under continuous
  mispredictions, but they pass with or without the walker's guaranteed
  turn, so that turn is checked only by its assertion;
* ``reconf_mix`` on the edge build reaches its required coincidence of a
  mispredict kill, an exception kill and a mode change once per run, so the
  check is fragile against timing changes;
* a ``MODE`` write that raises the mode is refused until the limits of the
  threads it makes active fit the pools, so software must lower and apply
  limits first;
* while any walk or release is pending, retire is capped at four of its six
  lanes for every thread;
* a writeback, load response or refill carries no sequence number. Under the
  protocol a killed op sends no completion and a killed entry is reused only
  several cycles after its kill, so a late completion cannot reach a reused
  entry, but a unit that breaks the protocol would not be caught;
* ``DRAIN_BOUND`` can be written up to 65,535 cycles, and the 1,500-cycle
  bound holds only at or below its reset value of 1,024;
* after a divider reject the divide class waits one shortest divide before
  the divide is tried again, and a killed divide keeps its divider and
  result slot until its reported latency has passed;
* the models in the testbenches of ``sf_cfg``, ``sf_busy`` and
  ``sf_replay`` were written by the designers of those units, so they are not
  independent of the RTL;
* ``sf_regmap_chk`` relies on the recovery hold covering every cycle in which
  an alias table is incomplete;
* a unit build folder that already exists keeps the C++ optimization level
  it was built with, because Verilator skips identical inputs; this changes
  speed only;
* the shared lint waivers for interface signals that no unit reads hide such
  signals in the whole-engine lint.
