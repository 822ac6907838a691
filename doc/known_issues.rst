=========================
Safi-SMT Known Issues
=========================

1 Failing Tests
===============

A failing test stays in the suite. The top-level runner reports a test of
``dv/tb/known_failures.list`` as KNOWN, so it does not fail CI, and it fails
CI for any other failure. The thread select unit test lists its own known
failures in ``dv/unit/thread_sel/unit.mk`` the same way. The table below
groups the listed tests by cause.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Tests
     - Build
     - Cause
   * - ``mt_rate``, ``mt_rate_edge``, ``mt_rate_mix``, ``mt_rate_mix_edge``,
       ``mt_rate_mix_edge_b``, ``mt_rate_mem``, ``mt_rate_mem_edge``
     - main, edge
     - The rename rate misses its target on all three kernel sets
       (section 2).
   * - ``reconf_share_park_weight``, ``reconf_share_park_steps``
     - main
     - In the sixth round of parks, threads 0 and 1 have finished their
       programs and the sum holds thread 3 alone. Thread 3 enters the slow
       last phase of its program within 200 cycles of the park or the
       weight apply, so the windows keep 67.1% and 65.7%
       (``make test-top-main`` at 77f1c4e, section 2).
   * - ``reconf_rand_park``, ``reconf_rand_off_flush``,
       ``reconf_rand_off_drain``, ``reconf_rand_mode``
     - edge
     - Under random traffic the one unnamed thread keeps 72.6% to 78.4%
       after an unpark, an online or a MODE write that brings the other
       thread back, because the returning thread competes again for rename
       slots and ALU ports (``make regress`` at 3464394, section 2).
   * - ``reconf_off_walks_edge``
     - edge
     - After the onlines of thread 1 beside the backward walks of thread 0,
       thread 0 keeps 69.0% to 92.5% of its ops (``make regress`` at
       3464394). The lowest was 80.0% at 98dae76, before retire continued
       past a mispredicted branch and the replay throttle took whole
       replay counts. The cause is not analysed.
   * - ``reconf_apply_stream``, ``reconf_apply_stream_edge``,
       ``reconf_park_stream``
     - main, edge
     - A stream of integer limit and reserve applies of thread 1, or of
       parks of threads 2 and 3, leaves the unnamed threads 63.1% to 72.1%
       of their summed ops. Each change of a limit or a reserve most likely
       costs every thread the three rename cycles that the Safi-SMT Engine
       Interface Specification excuses after it, and the park stream of two
       threads costs the other two as much, while the waits stay within the
       bound (section 2, Design Review case U7).
   * - ``mt_starve_b32``, ``mt_starve_b6_edge``
     - main, edge
     - The longest judged rename wait is 12 cycles against the bound of 32,
       and 2 cycles against 6, so neither test shows that it reached half
       its bound. The three weight-15 threads of ``mt_starve_b32`` fill
       whole groups only for short runs after an exception, and 8,360 of
       the 8,960 candidate cycles of thread 0 are left out as limit-bound.
       In ``mt_starve_b6_edge`` 5,279 of the 5,285 candidate cycles of
       thread 1 are left out as limit-bound (Safi-SMT Engine Test Plan,
       section 6.2).
   * - ``mt_starve_b2_edge``
     - edge
     - The monitor measures a wait of 3 cycles against the bound of 2, but
       the rename groups inside that run of low ``in_ready`` hold ops of
       the waiting thread, and the starvation assertion of thread select,
       which sees the slots, holds in every cycle. The monitor's waits are
       upper bounds (section 4).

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
     - 4.98 (rate kernels), 4.97 (second set), 4.47 (memory set)
     - ``make test-top-main``, tests ``mt_rate``, ``mt_rate_mix`` and
       ``mt_rate_mem`` (at 77f1c4e), a 21,000-cycle window; the ALU ports
       allow 5.18, 5.43 and 6.30, and the store port 5.56 on the memory set
   * - Micro-ops renamed per cycle, two threads, edge build
     - at least 3.6
     - 3.26 (rate kernels), 3.19 and 3.26 (second set), 2.87 (memory set)
     - ``make test-top-edge``, tests ``mt_rate_edge``, ``mt_rate_mix_edge``,
       ``mt_rate_mix_edge_b`` and ``mt_rate_mem_edge`` (at 77f1c4e); the ALU
       ports allow 3.61, 3.97, 3.90 and 4.68
   * - Throughput kept by threads a change does not name, rate kernels
     - at least 80%
     - 67.1% (park of the sixth round, one thread left in the sum), 65.7%
       (weight apply after the park of the sixth round, weight raised again
       in two steps)
     - ``make test-top-main`` at 77f1c4e, tests
       ``reconf_share_park_weight`` and ``reconf_share_park_steps``, lowest
       summed 4,096-cycle window (Safi-SMT Engine Test Plan, section 3);
       every other ``reconf_share_*`` and every ``reconf_steady_*`` test
       passes on both builds
   * - Throughput kept by threads a change does not name, random traffic
     - at least 80%
     - edge 72.9% (mode), 76.5% (unpark), 73.5% and 76.8% (online in drain
       and flush policy), 78.7% (fence of ALU2)
     - ``make test-top-edge`` at 77f1c4e, tests ``reconf_rand_*``,
       lowest summed 4,096-cycle window; every ``reconf_rand_*`` test passes
       on the main build, and apply, interrupt and FP fence on the edge
       build
   * - Throughput kept by threads a change does not name, change streams
     - at least 80%
     - main 70.8% (apply stream), 63.1% (park stream); edge 68.0% (apply
       stream)
     - ``make test-top-main`` and ``make test-top-edge`` on the RTL of
       98dae76, tests ``reconf_apply_stream``, ``reconf_park_stream`` and
       ``reconf_apply_stream_edge``, lowest summed window of a 4,096-cycle
       stream (Safi-SMT Engine Test Plan, section 3.4); the weight stream
       and the edge park stream pass
   * - Whole engine at 400 MHz, slow corner, main build
     - 0 ps or more
     - not measured on the current RTL; -331.5 ps at b7e56c9, inside
       ``sf_rob``
     - ``sf_rob`` has since been restructured and meets alone (+60.2 ps,
       ``make synth-rob``) and as the engine part (+219.4 ps, ``make
       eng-part PART=sf_rob``) at 1bf3c15 (Data Sheet, section 7.6), but
       ``make synth`` has not been run on it. ``make synth`` fails on a
       negative engine slack. The edge build met, +367.7 ps at b7e56c9
   * - ``make pnr``, every unit of the reduced build
     - every unit laid out, every net routed, no DRC, no negative slack
     - fails: ``sf_replay``, ``sf_dispatch``, ``sf_cfg`` and
       ``sf_freelist`` and ``sf_ckpt`` pass; ``sf_rat``,
       ``sf_thread_sel``, ``sf_busy``, ``sf_iq`` and ``sf_rob`` have not
       been laid out
     - ``make pnr UNIT=<module>`` at ee88adf, one unit at a time (Data
       Sheet, section 10.1). The five units not laid out hold 48,957 to
       97,393 cells at the reduced sizes, and the router holds about
       0.33 GB per thousand cells, which is 16 GB to 32 GB against the
       machine's 24 GB. The sizes of a smaller layout build for them, and
       at the smallest legal sizes (16 reorder buffer entries, 4
       checkpoints) ``sf_rob`` holds 47,675 cells, ``sf_rat`` 48,888,
       ``sf_thread_sel`` 45,632, ``sf_busy`` 75,356 and ``sf_iq`` 81,063
       (``make synth-<unit> SYN_BUILD=small`` on a scratch package). Two
       lanes bring the first three under 40,000 cells, while ``sf_busy``
       and ``sf_iq`` would need to be laid out per ready table or per queue.
       Plain ``make pnr`` has not been run whole
   * - Coverage cover points
     - every point hit
     - 62 of 63 hit
     - ``make regress`` at 77f1c4e, listed in
       ``dv/cov/known_shortfalls.list`` (section 3)
   * - Time of ``bash .ci/run`` on a clean clone
     - about 30 minutes
     - 33 minutes 42 seconds on two processors (``taskset -c 0,1``) with a
       cold compiler cache and the packages already installed
     - ``bash .ci/run`` at 4307c99 (31 minutes 14 seconds at f17f8c4); the
       full suites, the coverage report and the mutants run in
       ``make regress`` (27 minutes 53 seconds on eight processors at
       77f1c4e)

The rename rate is bounded by the four ALU ports of the main build (three on
the edge build). In the rate windows of ``mt_rate`` 77.2% of the renamed ops
need one of them, which allows at most 5.18 ops a cycle (edge 83.1% and
3.61), and the engine reaches 96% of that ceiling (4.98), with its ALU ports
issuing 0.91 to 0.98 packets a cycle. The second set needs an ALU port for
73.7% of its ops (ceiling 5.43) and reaches 4.97. With up to four threads a
group and one dispatch lane per store, the slots lost to packing fell from
8% to 14% to 1% to 3% on the main build, and none is lost to lanes. The
largest loss is now fit timing (9% to 13%), where a thread's fit, formed a
cycle ahead of the pick, is shorter than the room the pick leaves, and next
the thread's own queue limits (5% to 10%). The slot table and the class mix
of every set are given in the README (``make class-mix-window``).

The edge build renames one thread of ``int_rate`` at 3.13 ops a cycle,
4.2% below the 3.27 before the larger edge queues. The single thread's
own-limit slots moved from INT_B and MEM to MEM alone, which kept its 24
entries, and its fit timing rose from 7.4% to 9.8% (Safi-SMT Engine
Microarchitecture, section 2.17). Every rate test with two threads rose.

Every change still completes within 1,500 cycles, but two worst
completions grew. A MODE write on the edge build now takes up to 311
cycles in ``reconf_mode_pool`` (143 before), where the threads it stops
drain behind refills held for 150 to 300 cycles, so the completion follows
the last of those refills. This cause was not traced further. A park in
``mt_stall_park`` takes 409 cycles, because the test parks a thread with
ops staged while its refills are held, so the stop runs to its drain bound
of 400 cycles before the flush. The ``reconf_*`` tests park within 47
cycles. The replayed issues of ``mt_miss10`` on the edge build rose from
0.60% to 0.67%, because 9.7% of its loads missed against 8.4% before.

The memory set (Safi-SMT Engine Test Plan, section 2) meets its class-mix
rule over whole traces, but it does not raise the rate. ``mt_rate_mem``
renames 4.47 ops a cycle and ``mt_rate_mem_edge`` 2.87, against ALU-port
ceilings of 6.30 and 4.68, and own-limit slots are their largest loss
(10.1% and 11.4%). The 21,000-cycle window covers only the first 20,000 to
31,000 ops of each kernel, which are their fill and insert phases. Over
those ops the main set holds 18.0% stores and 16.6% loads, so the one
store-address port allows at most 5.56, and the edge pair holds 16.9%
stores and 19.0% loads. Alone, the kernels rename the rates in the table
below (``make test-top-main`` and ``make test-top-edge``, tests
``mem_<kernel>_rate`` at 78b6094, 21,000 cycles from reset). These rates
are reported and not checked.

============  =========  =========
Kernel        Main       Edge
============  =========  =========
``mem_hash``  3.186      2.413
``mem_list``  3.601      2.535
``mem_copy``  3.836      2.641
``mem_sort``  3.380      2.664
============  =========  =========

Two changes to the allowances were measured and not kept (Safi-SMT Engine
Microarchitecture, section 2.16). Headroom formed in one cycle from the
groups in RN2 and DS, with the reach of a queue left at its largest value
whenever the limits of the threads fit it, raised the rates by up to 3%
(``mt_rate`` 4.85, ``mt_rate_mix`` 4.88, ``mt_rate_edge`` 3.26). The ALU
ports then grew busier, and the share tests ``reconf_share_control`` and
``reconf_share_offline``, which pass today, fell to 79.7% and 78.9%, so the
allowances stay in two cycles. In ``mt_rate`` the four ALU ports already
issue 94% of what they can, and the rate ceiling of that kernel mix is
itself below 5.4.

Thread select now forms each thread's fit a cycle ahead from registered room
and checks it against the room left at the pick, so the pick cycle holds the
thread choice, the rank select and the slot mux. With it the unit meets
400 MHz alone (+60.7 ps, ``make synth-thread_sel`` on the RTL of d95966f,
1,737 s), where earlier attempts reached -1,246 ps, -1,195 ps, -716 ps and
-961 ps. It held 231,930 cells against 173,249 before, and 189,282 now
(``make synth-thread_sel`` at ddb876b, +89.8 ps), after the thermometers
and the staging buffers were reworked. A version without the pool sums of
each pair of threads reached 150,704 cells but kept the heavy thread of
``mt_reserve`` from its limit, so the cell target is missed. The change costs
about 2% of the rename rate on the main build: ``mt_rate`` fell from 4.90 to
4.81 and ``int_rate`` from 4.42 to 4.31, and the unit test ``rename_rate``
from 5.43 to 5.34. The edge build rose from 3.05 to 3.27 on ``int_rate``.

The share of unnamed threads is judged on their summed ops in equal
4,096-cycle windows before and during a change (Safi-SMT Engine Test Plan,
section 3). The rule was chosen from the no-change controls alone, whose
summed windows stay at 92.3% or more on both builds, where the former
1,024-cycle windows of single threads fell to 73.2%. At this revision every
share test of the main build passes except the two weighted park tests, and
on the edge build the steady tests and the random apply, interrupt and FP
fence tests pass. The figures below come from ``make test-top-main`` and
``make test-top-edge`` at 77f1c4e. The ops of single threads come
from reruns of the failing tests with
``TOP_ARGS='+verbose +share_log=8 +max_errors=50'``, which log every
thread's accepted ops every eight cycles and measure every window. Without
``+max_errors`` a test stops at its first failing window.

An unpark, an online or a MODE write that brings a thread back makes it
compete again for the rename slots and ALU ports that the other threads
were using. On the edge build thread 0 is then the only unnamed thread.
Before the first return of the random park, offline and online tests it
runs alone at 1,700 to 1,810 ops per 1,024 cycles, and after it at 1,240
to 1,490, while the returning thread takes 1,370 to 1,610, so it keeps
73.5% to 76.8%. Each of these tests returns thread 1 six times, and the
other windows keep up to 100.8%. The lowest are the first and the last,
where thread 0 ran alone in a fast phase of its program. In the third and
fourth returns it ran alone at 1,430 to 1,640 and keeps 95.1% or more. In
``reconf_rand_mode`` thread 0 ran alone at 1,630 to 2,020, slowing through
the window, and keeps 72.9% after the MODE write that brings thread 1 back.
Thread 1 is now held from its first ``in_ready`` until its occupancy reads
return, and the window keeps 73.4% (5,242 of 7,144 ops), with thread 0 at
1,290 to 1,330 ops per 1,024 cycles after the write and thread 1 at 1,530 to
1,630. On the main build every return keeps 91.5% or more.

The two weighted park tests of the main build fail in the sixth round of
parks. By then threads 0 and 1 have finished their programs, and thread 3
is the only unnamed thread that runs through both windows. In
``reconf_share_park_weight`` the park of thread 2 at cycle 61,751 keeps
67.1% (4,374 of 6,514 ops). In ``reconf_share_park_steps`` the park of
cycle 61,740 names thread 1, whose program has already ended, and the
weight apply six cycles later keeps 65.7% (4,453 of 6,780 ops). Thread 2 is
left out there, because its program ends inside the window. In both tests
thread 3 (``kern_chase``) reaches the last phase of its program, which
walks the rebuilt lists, after about 69,300 accepted ops, between 100
cycles before and 200 cycles after the request. It falls from 1,580 to
1,710 ops per 1,024 cycles to 1,070 to 1,100 and keeps that pace to the end
of its program while thread 2 is parked, running or finished, so the parked
thread takes none of its throughput. The rule judges these windows,
because thread 3 runs through both of them, so the two tests fail on the
pace of one program. The unparks that follow, with both windows in that
phase, keep 99.4% and 98.7%. The first of them was the lowest window of
``reconf_share_park_weight`` before, and the apply that raises the weight
again, formerly the lowest of ``reconf_share_park_steps``, keeps 80.7%.

A fence under random traffic on the edge build kept too little at
77f1c4e. ``make regress`` at 3464394 gives 80.3%, which meets the rule with
no margin, so ``reconf_rand_fence`` is no longer listed. At 77f1c4e, in
``reconf_rand_fence`` the fence of ALU2 at cycle 20,622 kept 78.7% of the
two threads' summed ops (9,171 of 11,650), thread 0 78.0% and thread 1
79.4%. Neither program changes phase, and the packets of the ALU ports
(ALU, branch, multiply and divide) stay at 68% of all packets, but they
fall to 79% of their count before. The open INT_B port, ALU1, issues 0.92
packets a cycle and ALU0 0.61, so INT_B is saturated while ALU0 has room.
The steering of ALU ops between the integer queues counts a queue as one
port only when a fence halves its limits (Safi-SMT Engine Microarchitecture,
section 2.13), and a fence of the edge build halves no limit. The fence of
ALU1 keeps about 85%, with ALU2 at 0.95 packets a cycle, the fence of LD1
keeps 91.6%, and the same test passes on the main build. The test
passed at 81.3% before thread select ranked several threads a group and
stores took a dispatch lane each.

Summing hides single threads. In ``reconf_share_fence`` one thread keeps
66.6% while the sum keeps 82.8%, and in ``reconf_rand_fence`` on the main
build 72.3% against 80.3%. Where a change leaves one thread unnamed, the sum
is that thread, and the random control's single-thread windows reach 81.9%
on the edge build with no change at all (Safi-SMT Engine Test Plan,
section 3.2). The interrupt window of ``reconf_rand_irq`` on the edge build
was of this kind (78.5% at 78b6094, where the unnamed thread left a faster
phase of its program), and it keeps 86.6% at 77f1c4e.

``sf_rob`` now counts its load and store frees from registers, writes a
dispatch group into its banks a cycle late from held copies, forms every
thread's walker window beside the thread choice and gives the walker the
release lanes that retire leaves unused. ``make synth-rob`` at c0486c9 maps
633,617 cells in 2,274 s, inside the 60-minute bound, and misses by
681.6 ps reg-to-reg, 374.4 ps in-to-reg, 141.4 ps reg-to-out and 31.2 ps
in-to-out. The input of 321 loads and the walker path into the counts are
gone. The leading paths run through the RT1 fill into the sum of the retire
and walker frees ahead of their register. The whole-engine run has not been
repeated on these revisions.

The whole engine of both builds synthesizes bottom up and is timed as one
netlist. The main build at 790b13a took 9,616 s from its start to its
report on a machine shared with a layout run and the CI suites, inside the
three-hour bound, and misses by 941.2 ps inside ``sf_rob``. The
move-elimination count path meets 400 MHz with 610.9 ps of slack, and no
path between units ends in a queue since the queue write moved a cycle
later (Safi-SMT Engine Implementation Data Sheet, section 7).

3 Not Built or Not Measured
===========================

The items below are part of the specification but are not built, not
verified at the top level, or not measured:

* ``make pnr`` passes on the reduced ``sf_replay``, ``sf_dispatch``,
  ``sf_cfg``, ``sf_freelist`` and ``sf_ckpt``, one unit at a time. The
  reduced ``sf_rat``, ``sf_thread_sel``, ``sf_busy``, ``sf_iq`` and
  ``sf_rob`` have not been laid out, because their routers would need more
  memory than the machine has (section 2), so plain ``make pnr`` fails;
* only the netlists of ``sf_replay`` and ``sf_cfg`` have run top-level
  tests (``make gl-top``, four and nine tests, every log the same as on
  RTL), without the checkers that read their internal signals. No
  whole-engine netlist has run a test. The reset check from unknown values
  passes on the unit netlists listed in the Safi-SMT Engine Implementation
  Data Sheet, section 11;
* formal proofs cover the free list, the age-matrix pick, the thread
  handshakes of ``sf_cfg``, thread isolation in ``sf_rat``, ``sf_ckpt`` and
  ``sf_rob``, retire order and reissue once per cancel. Retire order and the
  isolation of the reorder buffer are bounded at 10 cycles, and reissue once
  per cancel at 8 cycles, which reaches one cancel and its reissue but not a
  second cancel of the same op or a divider reject behind a busy divider.
  The reorder buffer proof completes ops through two writeback lanes and
  the branch lanes only, with no loads, stores or checkpoints, and the queue
  proof uses two of the wakeup lanes. The isolation of the reorder buffer
  counts is checked only for a thread that has been idle for four cycles,
  because the walker's releases after the hold of the thread itself are not
  visible at the ports of ``sf_rob``. The entries of a busy thread are
  covered through its retire reports instead. The age-matrix pick is proved at 8 entries and 3 lanes, and the handshakes
  are bounded at 14 cycles without the drain bound, mode changes or fences.
  The reference-count proof of the free list assumes that every head
  offered is free, which is proved to depth 8 in CI and without a bound by
  ``make formal-freelist-heads_pdr``. The unbounded proofs of the free
  totals and of the counts without that assumption (``make formal-full``)
  were undecided after 1,200 s;
* one cover point is not hit by a passing test, a kill meeting a cancel in
  the replay unit. ``mt_kill_cancel`` lands exception kills and park and
  offline flush kills in the cycle in which a
  load of the same thread has its miss or bank-conflict cancel, on both
  builds, and checks the retire stream and that no killed op issues again.
  The point counts only an op that left its port in an earlier cycle and
  still waits on the cancelled bit. A dependent of a load picked in S
  leaves its port in S+5 at the earliest, the cycle of the load's cancel,
  so the checker meets every such cancel at the dependent's port and no
  earlier packet carries the bit. The point is therefore not expected to
  be hit while the engine keeps its load latency, and a coverage run of
  ``mt_kill_cancel`` on the main build leaves it at zero;
* the limits in force always fit the pools and a parked thread holds no
  speculative register, so the integer free list can run empty beside a
  parked thread only after an apply lowers the limit of a thread that holds
  more, and only when the takers' summed headroom is exactly the free
  count. With more headroom the shared part is offered less the guard band
  of one group's take, and the list stops six registers above the unmet
  reserves. ``reconf_pool_empty`` sets the headroom from the counts read
  through APB on the main build. The edge build cannot reach the case,
  because its one active thread holds at most the 123 registers that an
  apply allows beside the parked thread's floor of 6, six short of the
  pool of 129;
* a divider that rejects only a divide arriving while it holds an accepted
  one never rejects, because the engine holds the divide class from a
  divide's packet until its latency has run out, also after a kill. ``mt_div_reject`` and ``mt_div_reject_kill`` let
  an idle divider be taken now and then for one to eight cycles by a user
  that the engine cannot see (``+div_reject``), and check that every
  rejected divide is issued again within 2,048 cycles unless it is killed.
  While a test still owes rejects of a divider (``+expect_div_rejects``),
  every other divide that finds it idle is rejected, so a short program
  reaches the count by construction;
* the renamed, replay and fallback counters of a thread that has been
  killed are held to ranges, not to one value. A kill removes staged ops
  before rename and cancelled ops before their reissue, and neither shows
  at the ports (Safi-SMT Engine Test Plan, section 4.2). Threads with no
  kill are checked by value at the end of every test, except that a divide
  issued again after a divider reject may or may not count as replayed,
  because the specification does not say;
* occupancy is read only where it is exact: for offline and parked
  threads, for threads that a mode change stops or brings online, and at
  the end of a test. A thread that stays active across a mode change has
  ops in flight and is not read;
* raised and lowered reserves are not shown by their effect, and
  ``reconf_pool`` fills its limits without running the free list empty;
* a load killed in the cycle of its response is answered only as a miss
  (``mt_kill_response``). Its check is that the engine replays nothing and
  every retired op matches the model;
* the release of a thread's committed registers is shown by the model's
  count of released registers that other threads take again. The order of
  reuse is not specified, so a return of all 63 at once is not shown;
* at the top level the stall-reason counters are checked by rules that hold
  under any order. The order itself is checked cycle by cycle only in the
  thread select unit test.

4 Weaknesses
============

The weaknesses below were found by reasoning, by probes or by the tests and
are not yet removed:

* a thread renames past any number of open branches without a checkpoint,
  at most one per group. A misprediction of the oldest of them walks back as
  far as the thread's ROB limit, which reopens the case of design review
  finding R9 for the walking thread. ``mt_walk_deep`` and
  ``mt_walk_long_edge`` (``make test-top-main`` and ``make test-top-edge``
  at d82762e) walk 291 to 298 ops of a 304-op limit and 115 to 122 of a
  128-op limit, and the thread renames again within 63 and 49 cycles of the
  kill, against bounds of 152 and 64 cycles. The Interface Specification
  fixes no walk rate, so the bounds take the 150 cycles per 300 ops of R9
  as an assumption. The other threads keep renaming during the walks
  (Safi-SMT Engine Test Plan, section 8). A walk from a limit of the whole
  ROB in mode 1 is not run;
* the top-level starvation monitor cannot see the recovery hold of a
  thread, so it starts the count again in the 16 cycles after a kill and
  the 64 after a mispredict without a checkpoint. It also counts a queue
  entry as held until 8 cycles after its issue, and it follows the changes
  of thread state, limit and reserve as the testbench sees them, but not
  fence changes. The walk tests also leave out the walking thread's cycles
  up to the measured end of its walk. Each of these makes its judgement
  more lenient than the bound;
* the wakeup lanes leave ``sf_busy`` without that cycle's kill, cancel and
  clear, and every receiver applies them itself. A load of a throttled
  thread wakes its consumers one cycle later than before (S+6);
* the dispatch same-group source match compares tags only. It relies on a
  newly allocated register being mapped only in its own thread's table,
  which the assertion ``a_own_sources`` checks in every test;
* ``sf_regmap_chk`` takes each register's mapped state from the free-list
  checker's model, because the counts no longer show a register mapped once;
* the synthesis flow merges identical module bodies before mapping, but
  banks whose number is part of their body (the port stages of ``sf_busy``,
  the banks of ``sf_rob``) still map once per instance, and every part of
  the bottom-up engine run elaborates the whole engine again;
* the fence rule halves every thread's INT_B limit while an INT_B port is
  fenced and INT_A keeps two open ports. A thread above the halved limit
  allocates no more INT_B entries until it falls below;
* a ``MODE`` write that raises the mode is refused until the limits of the
  threads it makes active fit the pools, so software must lower and apply
  limits first;
* a writeback, load response or refill carries no sequence number. Under the
  protocol a late completion cannot reach a reused entry, but a unit that
  breaks the protocol would not be caught;
* ``DRAIN_BOUND`` can be written up to 65,535 cycles, and the 1,500-cycle
  bound holds only at or below its reset value of 1,024;
* after a divider reject the divide class waits one shortest divide before
  the divide is tried again, and a killed divide keeps its divider and
  result slot until its reported latency has passed;
* the models in the testbenches of ``sf_cfg``, ``sf_busy`` and
  ``sf_replay`` were written by the designers of those units, so they are not
  independent of the RTL;
* mutant row m47 (an inverted hold of the segment head offset in
  ``sf_rob_segs``) is waived on proofs at the sizes of the formal and the
  reduced builds (four and eight segments) only. At the main sizes the induction
  fails on states whose segment numbers lie past the 40 segments, and no
  strengthening for them was written. The proof of the segment lists assumes
  that a branch kill names a thread that holds a segment. The unit test
  checks this in every cycle on both builds, but it is not proved;
* the bounded check of the segment pool and lists runs to a depth of twelve
  cycles, without the walker and without branch kills;
* ``mt_kill_mix`` and ``reconf_mix`` aim their kills at a refill-to-trap
  delay that the Safi-SMT Engine Interface Specification does not fix
  (section 5.14). Every other aim assumes the delay seen most often in the
  same run and the rest sweep 1 to 7 cycles, so a delay outside that range
  is never aimed at. ``mt_kill_cancel`` learns its delays from one probe
  and then sweeps 1 to 8 cycles for each kind of kill, so a delay beyond
  that range is not reached either;
* the integer occupancy of 40 that an earlier version of ``mt_kill_cancel``
  read for thread 0 was a read taken before the thread had drained. The
  program was cut after 200 quiet cycles while refills were still held, and
  the counters were read 20 cycles after the end. The same stimulus read
  after the drain gives zero on both builds, and the end-of-test count of
  every test checks the pool identity of the Interface Specification,
  section 5.15. The occupancy registers are exact only on a drained thread,
  as that section states;
* a stopping thread's flush walk waits behind the backward walks of other
  threads, and continuous mispredicts of those threads could hold it without
  a bound (Design Review case U4). No bound is derived, and the directed
  scenario ``stop_walks`` of ``test-rob`` shows steps of at most 12 cycles.
  ``reconf_park_walks`` and ``reconf_off_walks`` stop a thread in flush mode
  eight times while every branch of the other threads mispredicts with no
  checkpoint. Every stop met a backward walk of another thread, and the
  worst park took 41 cycles and the worst offline 74 on the main build
  (15 and 28 with no mispredicts), and 77 and 110 on the edge build (25
  and 42). These runs stay far inside the change bound of 1,500 cycles but
  do not show a bound;
* a stream of changes of one thread holds the rename picks of the others
  (Design Review case U7). Applies that change an integer limit or reserve
  of thread 1 every six cycles leave the unnamed threads 56.2% of their ops,
  while weight applies and applies that change nothing leave 97%. The
  Safi-SMT Engine Interface Specification, section 5.1, excuses the three
  cycles after a change of any thread's limit, reserve or state, so the
  waits of the stream tests stay within the bound. Applies at the APB rate,
  one every four cycles, could therefore leave only one counted cycle in
  four, and the bound does not limit a wait in cycles while such a stream
  lasts;
* when two shared-room checks cut the same op at the pick, thread select
  reports the resource with the lowest index, which differs from the order
  of the stall-reason table of the Safi-SMT Engine Configuration Registers
  in two cases: a load credit and a queue together give reason 6 where the
  table gives 5, and a register and a checkpoint together give reason 3 or
  4 where the table gives 11. The priority was not changed because it lies
  in the pick cycle, whose timing margin is 30.1 ps in the engine;
* the top-level starvation monitor reads a wait from ``in_ready``, because
  no port shows when a thread's ops leave staging. Only a rise of
  ``in_ready`` proves a slot in the cycle before. ``in_ready`` stays low
  while a thread renames fewer ops than its staging holds, so a thread that
  is given a slot every cycle but fewer than it offers can count as
  waiting, and the waits are upper bounds. The bound itself is checked
  exactly by the thread select assertion bound into every test and by the
  unit scenario ``starve_low``;
* the age matrix marks an entry older than itself if a lane's order bit for
  itself is set, and that entry is then never granted. The proof assumes
  that the lanes form a strict order, and the checker asserts it;
* the reset check from unknown values holds every data input at 0 and picks
  the control outputs by name;
* the coverage cover points merge both builds, so a point counts if either
  build hits it, and stall reasons and refused changes are seen only when a
  test reads the counters or ``ERROR``;
* the shared lint waivers for interface signals that no unit reads hide such
  signals in the whole-engine lint;
* the reorder buffer and scheduler unit tests and the top-level testbench of
  both builds compile with every Verilator warning an error. Six warnings
  of the checkers in ``rtl/chk`` are waived line by line in
  ``dv/tb/sf_tb.vlt`` until the checker is fixed. They are the index
  widths of ``sf_iq_reissue_prop_chk`` (lines 75 and 106 to 111). The
  issue-queue and thread select unit tests still accept warnings, and the
  gate-level build of the top level accepts those of the netlist. The
  coverage build also waives a loop report on the retire head flags of
  ``sf_rob`` (``dv/cov/sf_cov.vlt``), and the mutant copies build with
  warnings not fatal, because a fault can add a width warning.
* the busy table checker takes the valid bits of the dispatch lanes from
  the renamed group of the enclosing level (``rn_grp``), and the replay
  checker takes the wakeup lanes from the busy table beside it
  (``u_busy``), by name in their binds, because no interface of either unit
  carries them. The two checkers therefore bind only where the units sit as
  in the engine and the scheduler unit testbench;
* a thread that takes the rest of a fit at rank 0 counts the slots stall
  reason even when its next op needs a ROB segment past its limit, where
  the ROB reason is expected, so the unit test ``kill_rob_limit`` runs
  thread 0 alone;
* ``sf_dispatch`` takes a tail room that is reported too low as a fresh
  empty segment for the live ops of its thread in DS, RN2 and RN1. The
  kills of the engine always clear those stages, so this was seen only in a
  unit test stimulus that killed at an arbitrary staged op;
* a branch resolution that arrives after a new-path op with the same number
  has been written to the same ROB entry would be taken for that op. The
  execution units drop killed packets and the queues free killed entries,
  so the engine cannot produce it, but section 5.8 of the Safi-SMT Engine
  Interface Specification bounds no delay of a resolution of a removed
  branch;
* sections 5.7 and 5.12 of the Safi-SMT Engine Interface Specification
  differ on a killed divide: the first says that it frees its divider, the
  second that the divider and the port's busy flag are kept until the
  reported latency runs out.
