=========================
Safi-SMT Known Issues
=========================

1 Failing Tests
===============

A failing test stays in the suite. The top-level runner reports a test of
``dv/tb/known_failures.list`` as KNOWN, so it does not fail CI, and it fails
CI for any other failure. No test fails at present. The last entry, an FP
divide trap after which the thread never renamed again (test
``fp_traps_alt``), came from a ROB room sum in thread select that wrapped at
a whole free tail segment, and is fixed.

One mutant survives its unit test: row ``m08`` changes the order of the
stall reasons that thread select reports, and no test checks the stall
reasons yet. It is waived in the mutant table for that reason.

2 Missed Targets
================

The table below lists the timing figures that miss the specification's
400 MHz clock, with the make target that measured each. All are taken at the
slow corner before placement.

==================  ===========  ======================================  ========================
Unit                Worst slack  Worst path                              Target
==================  ===========  ======================================  ========================
``sf_thread_sel``   -570 ps      TS group register to the staging         ``make synth-thread_sel``
                                 head sequence number
``sf_rat``          -633 ps      kill input to the snapshot output,       ``make synth-rat``
                                 a feedthrough inside the I/O budget
``sf_ckpt``         -209 ps      kill input to the occupancy counters     ``make synth-unit UNIT=sf_ckpt``
==================  ===========  ======================================  ========================

The wakeup-select loop of ``sf_iq`` has not been timed, because synthesis of
the whole unit did not finish. ``make synth-iq_loop`` times one integer queue
with its grant loop closed. Its result is given in the Safi-SMT Engine
Implementation Data Sheet once it has run.

3 Not Built or Not Measured
===========================

The items below are part of the specification but are not built, not
verified at the top level, or not measured:

* multithreaded top-level traffic: every top-level test runs one thread, so
  the four-thread rename rate (5.4 micro-ops per cycle, 3.6 on the edge
  build), the 32-cycle starvation bound at the top level, and the isolation
  of threads that a change does not name are not measured;
* reconfiguration at the top level: mode changes, park, offline, fencing and
  the apply command are tested in the configuration unit's own testbench
  against a model of the reorder-buffer side only, and the 1,500-cycle bound
  and the 80% throughput figure are not measured;
* the Murphi model of the reconfiguration handshake;
* coverage, formal proofs, the full-design ``make synth``, ``make pnr`` and
  the gate-level check from unknown values;
* atomic memory operations: the reference model decodes none, so their paths
  are not exercised at the top level;
* the requirement that every dependent is cancelled within two cycles of a
  miss is checked at the top level only through retired values, and directly
  only in the scheduler's unit testbench.

4 Weaknesses
============

The weaknesses below were found by reasoning or by the tests and are not yet
removed:

* the models in the testbenches of ``sf_cfg``, ``sf_busy`` and
  ``sf_replay`` were written by the designers of those units, so they are not
  independent of the RTL;
* a writeback carries no sequence number, so a late writeback to a reused
  reorder-buffer entry would be accepted; the design relies on the execution
  units dropping killed ops;
* after a divider reject, the divide class waits one shortest divide before
  the divide is tried again, because the engine cannot see what keeps the
  divider busy;
* a killed divide keeps its divider and result slot reserved until its
  reported latency has passed;
* limits of the active threads must not sum past a pool, so an apply with
  the reset limits is refused in modes 2 and 4 until the limits are lowered;
* the shared lint waivers for interface signals that no unit reads hide such
  signals in the whole-engine lint;
* the ``sf_iq`` unit test takes about two minutes, over the one-minute aim
  for a unit test.
