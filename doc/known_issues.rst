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
   * - ``atomics_base``, ``atomics_stress``
     - both
     - An atomic that closely follows another atomic is accepted but never
       issued (``amomin.d`` on the main build, ``sc.d`` on the edge build),
       so thread 0 stops retiring. Thread select renames the op; where it
       stops after rename is not found yet.
   * - ``mt_rate``, ``mt_rate_edge``
     - main, edge
     - The rename rate misses its target (section 2).
   * - ``mt_reserve_edge``
     - edge
     - Thread 0 never comes within a group of its integer-register limit of
       117 while the other thread holds its reserve, so the fill check of the
       test fails. Whether the engine or the test's other limits hold it
       below is not analysed yet. The main-build test passes.
   * - ``reconf_park``, ``reconf_pool``, ``reconf_share_park``,
       ``reconf_irq``, ``reconf_share_irq``
     - see the list
     - The park and interrupt trap reports name the right resume point but
       give ``trap_brtag`` zero while that op is in flight.
   * - ``reconf_offline_to_park``
     - both
     - ``park_ack`` and ``in_ready`` of a thread are high together in the
       cycle it unparks. The interface specification forbids it and the
       register specification allows it, so one of them and the engine must
       be brought into line.
   * - ``reconf_mode``
     - both
     - A ``MODE`` write refused because the limits of the threads it makes
       active sum past a pool sets only ``RESERVE_POOL`` in ``ERROR``, not
       ``LIMIT_POOL`` (section 3).
   * - ``reconf_mode_pool``
     - main
     - After a change from mode 1 to mode 4 with thread 0 holding most of
       the integer registers, a ready thread waited 141 cycles for a rename
       slot, over the 32-cycle bound. The edge-build test passes.
   * - ``reconf_share_control``
     - main
     - With no change at all, a thread's accepted ops differ by up to 28%
       between two 1,024-cycle windows, so the 80% throughput figure cannot
       be judged by this measure yet.

Mutant row ``m08`` changes the order of the stall reasons of thread select.
It is still waived in the mutant table. A unit test that compares every
thread's stall reason with the documented order exists only with the thread
select rework of section 4, which has not landed.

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
     - 4.67
     - ``make test-top-main``, test ``mt_rate``, a 21,000-cycle window
   * - Micro-ops renamed per cycle, two threads, edge build
     - at least 3.6
     - 3.29
     - ``make test-top-edge``, test ``mt_rate_edge``, a 21,000-cycle window
   * - ``sf_thread_sel`` worst setup slack
     - 0 ps or more
     - -1,978 ps
     - ``make synth-thread_sel``, allowance input through both slot runs to
       the staging count, 81 cells
   * - ``sf_rat`` worst setup slack
     - 0 ps or more
     - -419 ps
     - ``make synth-rat``, kill input to the snapshot output; measured
       before the snapshot was moved to a DS register, not re-timed since
   * - ``sf_iq`` worst setup slack
     - 0 ps or more
     - -239 ps
     - ``make synth-iq``, dispatch thread number to the free-entry count;
       the wakeup-select loop itself has +1,417 ps

The rename rate has had one look at its cause and no fix yet. Every thread's
stall cycles are dominated by the issue-queue reason and by slots taken by
other threads. In modes 2 and 4 the limits of the active threads may not sum
past a pool, so with equal limits each thread owns 8 entries of each integer
queue and a thread waiting on a load fills its share. A group of six ops that
holds a store also needs seven dispatch lanes on the main build, because the
data half of a store takes a lane of its own. The thread select unit test
reaches 5.39 ops per cycle with its lane check in place and 5.72 on a probe
copy without it. The four ALU ports also bound the rate of code that is
mostly ALU ops.

3 Not Built or Not Measured
===========================

The items below are part of the specification but are not built, not
verified at the top level, or not measured:

* a ``MODE`` write is not refused when the limits in force of the threads it
  makes active sum past a pool (``LIMIT_POOL``); only the reserves are
  checked on a mode change;
* a pending offline release has the lowest priority at the walker, so its
  share of the 1,500-cycle bound has no limit of its own while other threads
  keep walking (found by reasoning);
* the 80% throughput figure of threads that a change does not name is not
  judged (section 1); the fence and offline share tests pass it, and the
  park and interrupt share tests stop earlier on the faults of section 1;
* the occupancy registers and event counters are not checked across mode,
  park or offline changes, only across kills, walks and an apply; the
  renamed counter, the stall, replay and fallback counters and the
  occupancy registers are checked against bounds, not exact values; the busy
  flags of ``FENCE_STATE``, ``THREAD_REQ`` while requests are active and the
  set cycle of ``STATUS.MODE_CHANGE`` are checked only for their reserved
  bits;
* the release of a thread's 63 committed registers is checked through the
  occupancy registers and the model's count of registers taken afterwards,
  which shows that none is lost but not that all 63 came back at once;
* raised and lowered reserves are checked only through the values in force,
  and ``reconf_pool`` reports the peak occupancy but does not check that the
  free list ran empty;
* timing of ``sf_freelist``, ``sf_ckpt``, ``sf_dispatch``, ``sf_rob`` and
  ``sf_busy`` through the stock flow step (``sf_freelist`` and ``sf_rob``
  were still in mapping after about an hour); ``sf_ckpt`` reached +490 ps
  with the earlier project synthesis script, which has been retired;
* the whole engine: the one ``make synth`` run was stopped by the kernel for
  lack of memory after 76 minutes at 8.1 GB, before mapping, so cross-unit
  paths are not timed; ``sf_iq``, ``sf_rat`` and ``sf_thread_sel`` are each
  over 40,000 cells, so layout must take them at reduced sizes;
* coverage, formal proofs, ``make pnr`` and the gate-level check from unknown
  values;
* CI time: ``bash .ci/run`` takes about 34 minutes on 8 cores against the
  ten-minute aim for lint, test and elab.

4 Weaknesses
============

The weaknesses below were found by reasoning, by probes or by the tests and
are not yet removed:

* a rework of thread select that registers its room and checks the second
  thread of a group through thermometers reached -392 ps with the earlier
  synthesis script, but lowered the one-thread rename rate from 4.22 to 3.13
  (main) and from 3.41 to 2.70 (edge), so it has not landed;
* the top-level starvation monitor reads the ports only. It counts a wait
  while the thread's ops in flight beyond staging are under its smallest
  limit, and leaves out 64 cycles after a mispredict without a checkpoint,
  because the end of the thread's own walk is not visible at the ports; it
  does not judge tests that hold back load-store grants;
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
* the ``sf_iq`` unit test takes about 65 s of CPU time a build, over the
  one-minute aim;
* the shared lint waivers for interface signals that no unit reads hide such
  signals in the whole-engine lint.
