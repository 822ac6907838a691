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
   * - ``reconf_share_fence``
     - main
     - A fence of ALU port 2 leaves three ALU ports to threads that are bound
       by them. With the four rate kernels, which together ask for more than
       the engine can rename, the unnamed threads keep 75.1% (section 2).
   * - ``reconf_share_park``, ``reconf_share_park_weight``,
       ``reconf_share_offline_weight``, ``reconf_share_park_steps``
     - main
     - With the four rate kernels, a thread that unparks or comes back online
       competes again for rename slots and ALU ports, and the unnamed threads
       keep 72.0% after an unpark. Lowering the returning thread's weight
       moves the loss to the write that sets the weight back (74.9% to
       78.1%), in one step or two. ``reconf_share_offline`` and
       ``reconf_share_offline_steps`` pass, at 80.2% and 84.6% in their
       lowest windows.
   * - ``mt_reserve``, ``mt_reserve_edge``
     - main, edge
     - The test expects thread 0 to come within a group of its
       integer-register limit while the other threads hold their reserves.
       On these kernels its issue-queue limits bind first, so it peaks at 111
       of 127 (main) and 89 of 117 (edge). The same limits on the rate
       kernels reach the full limit in ``mt_reserve_fill`` and
       ``mt_reserve_edge_fill``, which pass.
   * - ``mt_retire_walk``, ``mt_retire_walk_edge``
     - main, edge
     - While another thread walks after a mispredict without a checkpoint,
       retire leaves two lanes to the walker in one cycle of four, and a lane
       that releases no register still counts against the walker. The
       retiring thread, whose completed ops need no release, then gets 4 of 6
       lanes (2 of 4 on edge) in that cycle. Before the retire change every
       cycle of a walk was capped, and 96 of 112 measured cycles were short.

2 Missed Targets
================

The table below lists the measured figures that miss the specification, with
the make target that measured each. Timing figures are taken at the slow
corner after synthesis, before placement, and are described in the Safi-SMT
Engine Implementation Data Sheet with their revisions.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - Figure
     - Target
     - Measured
     - Make target and note
   * - Micro-ops renamed per cycle, four threads, main build
     - at least 5.4
     - 4.91
     - ``make test-top-main``, test ``mt_rate``, a 21,000-cycle window
   * - Micro-ops renamed per cycle, two threads, edge build
     - at least 3.6
     - 3.30
     - ``make test-top-edge``, test ``mt_rate_edge``, a 21,000-cycle window
   * - Throughput kept by threads a change does not name, rate kernels
     - at least 80%
     - 75.1% (fence), 72.0% (unpark)
     - ``make test-top-main``, tests ``reconf_share_fence`` and
       ``reconf_share_park``; on the steady loop every kind of change keeps
       87% or more on both builds (``reconf_steady_*``)
   * - ``sf_thread_sel`` worst setup slack
     - 0 ps or more
     - -961 ps
     - ``make synth-thread_sel`` at revision 98368f8, the RTL on main,
       reg-to-reg from the summed takes of every thread through the pick;
       the best revision, 2b6f543, reached -716 ps
   * - ``sf_dispatch`` worst setup slack
     - 0 ps or more
     - -467 ps
     - ``make synth-dispatch`` at revision 81ab441, in-to-reg from the kill
       input through the kill compare into the headroom register; -3,201 ps
       at a5dfe67
   * - ``sf_busy`` worst setup slack
     - 0 ps or more
     - -992 ps
     - ``make synth-busy`` at revision 5505296, the RTL on main, the
       feedthrough from the cancel mask to the shadow output of dispatch,
       20 cells on unbuffered nets of 149 and 133 loads; the run at a5dfe67
       stopped at its limit without a figure
   * - ``sf_rob`` worst setup slack
     - 0 ps or more
     - none
     - ``make synth-rob``: two runs stopped at their limits in the mapping
       (section 3)
   * - Move-elimination count path across ``sf_rat`` and ``sf_freelist``
     - 2,500 ps
     - 2,645 ps (sum of unit legs)
     - OpenSTA on the unit netlists of a5dfe67 and 8fc3395, no wires; the
       later registered move source of ``sf_rat`` is not timed
   * - Whole engine, ``make synth``
     - a timed netlist
     - none
     - two runs, no netlist (section 3)

The rename rate was worked in two attempts. Spare picks between the two
ports of a queue raised it from 4.67 to 4.96 (main) and from 3.29 to 3.37
(edge), and steering an ALU op to the integer queue with fewer entries per
port raised the edge figure to 3.42. The ALU ports run at 0.92 to 0.98
packets a cycle. In the rate kernels 77.7% of the renamed ops need one of
the four ALU ports of the main build (83% of the three of the edge build),
so no scheduling can pass about 5.15 (main) or 3.63 (edge) on this code. The
port count and classes are fixed by the specification, and the kernels are
ordinary compiled code, so the miss stands. The allowance registered for
timing in the dispatch unit and in thread select later lowered the figures
to 4.91 and 3.30. Which part of that change costs the rate is not yet known.

The share of unnamed threads is measured in equal 1,024-cycle windows before
and during a change. With no change at all the windows of the steady loop
agree within 96% to 104%, which is the noise floor of the measure. A fence
names a port, so every thread is unnamed. It was worked in two attempts.
Steering ALU ops by unfenced ports alone changed nothing, because a thread
whose room in INT_A ran out still spilled into INT_B, whose one open port
then saturated while the INT_A ports waited. Halving every thread's INT_B
limit while a port of INT_B is fenced, together with that steering, raised
the steady-loop figure from 76% to 87% or more (``reconf_steady_fence``
passes) and the rate-kernel figure from 56% to 75.1%. On the rate kernels
the three open ALU ports issue about 77% of the packets that four issued,
and three fully busy ports would give at most 81%, so the miss stands.

An unpark or an online brings back a thread that competes for the same
rename slots and ALU ports. With four threads asking for more than the
engine renames, three threads that go back to sharing with a fourth keep
about three quarters of their rate, and the 72.0% of ``reconf_share_park``
is that share. Lowering the returning thread's weight through ``WEIGHT``
protects the unnamed threads at the return (85.6% and 86.2%) but moves the
loss to the write that restores the weight, and a two-step restore keeps
76.8% at one of its steps. No design change was made for this case.

``sf_thread_sel`` was worked in three attempts. Room as thermometers with
precomputed outcomes reached -1,246 ps (120,073 cells), and the second-pass
room formed behind every possible first thread reached -1,195 ps (140,303
cells). Registering the room derived from the allowance, with the takes of
the groups picked since subtracted exactly, moved every input path off the
pick and reached -716 ps (153,630 cells). Registering each thread's window
(98368f8) gave -961 ps, because the sum of every thread's takes now starts
the cycle. The dispatch allowance, which missed by 3,201 ps, was split into
two registered stages with headroom and reach sent apart, and reached
-467 ps. The RTL on main holds the thread select of 98368f8 and a later,
untimed fence rule in the dispatch unit.

3 Not Built or Not Measured
===========================

The items below are part of the specification but are not built, not
verified at the top level, or not measured:

* the whole engine has no netlist. The first ``make synth`` run was stopped
  by the kernel for lack of memory after 76 minutes, before mapping. The
  second reached the technology mapping after about two hours at 8.0 GB,
  mapped only the first few of the engine's modules in the next hour, and was
  stopped without a netlist. Paths between units are not timed, except the
  move-elimination count path, whose legs were added by hand (section 2);
* ``sf_rob`` has no timing figure. Its run at a5dfe67 stopped at 4,000 s in
  the mapping of the entry store, one module of 1.2 million AND nodes. The
  entry store was then split into 40 segment banks with separate read
  modules (b72ce65), and that run stopped at 4,200 s with 24 of the 40 banks
  mapped, after 620 s spent on a branch-tag array inferred as a memory. The
  tag table is now written with constant indices (56963c1), which is not
  timed;
* the RTL on main differs from the timed revision in ``sf_dispatch`` (the
  fence rule), ``sf_rat`` (a registered move source) and ``sf_rob_tags``;
  these changes are not timed;
* the edge build has not been synthesized;
* every unit but ``sf_replay`` and ``sf_cfg`` is over 40,000 cells, so
  layout must take them at reduced sizes;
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

* the top-level starvation monitor reads a wait as the run of cycles with
  ``in_ready`` low, which bounds the real wait from above. It counts a queue
  entry as held until 8 cycles after its issue, counts moves and zero idioms
  as ordinary ops, may charge slots not yet granted back to any thread, and
  leaves out 16 cycles after a kill and 64 after a mispredict without a
  checkpoint. In the tests that hold back load-store grants it judges few
  cycles, because the threads there are held by credits;
* a thread whose branches hold no checkpoint renames one unresolved branch
  at a time, so its wait behind that branch follows the branch's operand
  latency and is outside the 32-cycle bound (34 cycles once on the edge
  build in ``regs_count_kill``). The interface specification states only the
  32-op cap;
* the starvation assertion of the thread select checker counts a thread as
  waiting only while its oldest op fits its allowance and the free pools,
  so a wait caused by the allowance itself is not judged by it;
* the walker's offline turn is checked only by the ROB checker's assertion
  and by mutant m42 through that assertion. With the turn removed, every
  testbench check of five walker-heavy stimuli still passes, because wrong
  paths are short and the walker keeps finding idle cycles, so the offline
  change stays far inside its bound. The ROB unit test does not keep the
  walker busy while an offline release waits;
* a thread that leaves OFFLINE while its ``park_req`` is high passes through
  ACTIVE for at least a cycle before it parks, so ``in_ready`` can rise. This
  was seen once in ``reconf_offline_to_park`` on an intermediate revision of
  thread select and passes on main;
* the move-elimination count path crosses ``sf_rat`` and ``sf_freelist``
  twice in RN2 and is timed only as a sum of unit legs;
* the fence rule halves every thread's INT_B limit while an INT_B port is
  fenced and INT_A keeps two open ports. A thread whose occupancy is above
  the halved limit allocates no more INT_B entries until it falls below;
* a ``MODE`` write that raises the mode is refused until the limits of the
  threads it makes active fit the pools, so software must lower and apply
  limits first;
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
