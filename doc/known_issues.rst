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
   * - ``rename_rate`` of ``make test-thread_sel``
     - main
     - Thread select forms each thread's fit a cycle ahead of the pick, and
       the unit renames 5.34 ops a cycle against 5.4 (5.43 before the
       change). The change, which lets the unit meet 400 MHz, and its cost
       are described in section 2.
   * - ``reconf_share_park_weight``
     - main
     - In the last unpark, two of the four rate kernels have ended, and the
       sum holds one thread, which slows on its own before the request
       (section 2).
   * - ``reconf_share_park_steps``
     - main
     - After the APPLY that raises the returning thread's weight again, the
       unnamed threads keep 79.0% of their summed ops, because that thread
       then takes more of the rename slots and ALU ports they were using
       (``make test-top-main`` at 260f840; it passed at 78b6094, before the
       restructure of ``sf_rob`` moved the schedule).
   * - ``reconf_rand_park``, ``reconf_rand_off_flush``,
       ``reconf_rand_off_drain``, ``reconf_rand_mode``
     - edge
     - Under random traffic the one unnamed thread keeps under 80% after an
       unpark, an online or a MODE write that brings the other thread back
       (section 2).
   * - ``mt_reserve_edge``
     - edge
     - Thread 0 reaches 79 of its 117 integer registers, where the test
       asks for 113. It counts no stall cycle on integer registers and
       2,725 on issue-queue room, so its queue limits bind first, and how
       near the register limit ``int_kernels`` comes depends on the timing
       of its loads, which the Interface Specification does not fix. With
       larger edge queues it reached 89, and ``mt_reserve_edge_fill``
       reaches 115 of 117 (``make test-top-edge`` at 76a2646).
   * - ``mt_starve_low``
     - main
     - Under a ``STARVE_BOUND`` of 4 with four busy threads, a thread just
       served can lead the next group again, and another thread waits six
       groups, so the starvation assertion fires (section 4).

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
     - 4.80 (rate kernels), 4.78 (second set), 4.32 (memory set)
     - ``make test-top-main``, tests ``mt_rate``, ``mt_rate_mix`` and
       ``mt_rate_mem`` (at 260f840), a 21,000-cycle window; the ALU ports
       allow 5.17, 5.43 and 6.28, and the store port 5.49 on the memory set
   * - Micro-ops renamed per cycle, two threads, edge build
     - at least 3.6
     - 3.21 (rate kernels), 3.12 and 2.99 (second set), 2.85 (memory set)
     - ``make test-top-edge``, tests ``mt_rate_edge``, ``mt_rate_mix_edge``,
       ``mt_rate_mix_edge_b`` and ``mt_rate_mem_edge`` (at 260f840); the ALU
       ports allow 3.61, 3.98, 3.96 and 4.68
   * - Throughput kept by threads a change does not name, rate kernels
     - at least 80%
     - 75.1% (last unpark of a thread at weight 1, one thread left in the
       sum), 79.0% (weight raised again in two steps)
     - ``make test-top-main`` at 260f840, tests ``reconf_share_park_weight``
       and ``reconf_share_park_steps``,
       lowest summed 4,096-cycle window (Safi-SMT Engine Test Plan,
       section 3); every other ``reconf_share_*`` and every
       ``reconf_steady_*`` test passes on both builds
   * - Throughput kept by threads a change does not name, random traffic
     - at least 80%
     - edge 72.5% (mode), 77.1% (unpark), 78.1% and 74.8% (online in drain
       and flush policy)
     - ``make test-top-edge`` at 260f840, tests ``reconf_rand_*``, lowest
       summed 4,096-cycle window; every ``reconf_rand_*`` test passes on the
       main build, and apply, interrupt and fence on the edge build
   * - ``sf_rob`` worst setup slack
     - 0 ps or more
     - -681.6 ps after three attempts (-659.0 ps at 3856cda, -755.3 ps
       for a third attempt that was not kept, -1,553.2 ps at 2b6bc76)
     - ``make synth-rob`` at c0486c9, from the segment head through the RT1
       fill and the sum of the retire and walker frees into a free
       register, and from ``ctl_state`` into the same register (-374.4 ps)
       (Data Sheet, section 5). The current RTL adds one term to the held
       undo of ``sf_rob_entries`` and was not synthesized again
   * - Whole engine at 400 MHz, slow corner, main build
     - 0 ps or more
     - -913.5 ps (-941.2 ps at 790b13a, -2,507.2 ps on the RTL of ffcd817)
     - the steps of ``make synth`` with the parts of 127b2a2 and the
       ``sf_rob`` part of c0486c9; worst path inside ``sf_rob``, from the
       kill through the walker's thread choice into the tail room. Every
       path that leaves a unit meets, the closest +66.8 ps from ``sf_cfg``
       into a credit count of ``sf_rob``. The edge build meets, +261.3 ps
       in one run of ``make synth-edge`` on the RTL of 76a2646 (2,479 s)
   * - Layout of ``sf_cfg``
     - every net routed, no DRC, no negative slack
     - no figure, stopped in detailed routing twice
     - ``make pnr UNIT=sf_cfg`` (main, 10,800 s limit, 7,742 violations
       80% into the first iteration) and ``make pnr UNIT=sf_cfg
       SYN_BUILD=small`` (5,100 s limit, 4,835 violations after the first
       iteration)
   * - Layout of ``sf_ckpt``, reduced build
     - every net routed, no DRC, no negative slack
     - no figure, stopped twice; the second run passed the clock tree step
       and was 30% into the third iteration of detailed routing with 714
       violations left
     - ``make pnr UNIT=sf_ckpt SYN_BUILD=small`` (hold repair at the
       flow's 20% buffer cap) and the same with ``PNR_HOLD_BUFFERS=40``
       (router stopped by the kernel for lack of memory at 7,215 s, at
       9.9 GB, on a machine shared with other runs)
   * - Layout of ``sf_freelist``, reduced build
     - every net routed, no DRC, no negative slack
     - no figure, stopped twice in detailed routing; the second run was
       halfway through the fourth iteration with 1,150 violations left
       (1,573 after the third)
     - ``make pnr UNIT=sf_freelist SYN_BUILD=small`` at 40% utilization
       (three cores, 3,300 s limit, 2,456 violations after the second
       iteration) and at 30% with one empty site beside every cell (four
       cores, 7,200 s limit, router at 10.0 GB)
   * - Coverage cover points
     - every point hit
     - 61 of 63 hit
     - ``make regress`` at f17f8c4, listed in
       ``dv/cov/known_shortfalls.list`` (section 3)
   * - Time of ``bash .ci/run`` on a clean clone
     - about 30 minutes
     - 31 minutes 14 seconds on two processors (``taskset -c 0,1``) with a
       cold compiler cache and the packages already installed
     - ``bash .ci/run`` at f17f8c4; the full suites, the coverage report and
       the mutants now run in ``make regress`` (35 minutes 17 seconds on
       six processors)

The rename rate is bounded by the four ALU ports of the main build (three on
the edge build). In the rate kernels 77.4% of the renamed ops need one of
them, which allows at most 5.17 ops a cycle (edge 83.1% and 3.61). The
second kernel set, written to span ordinary integer code, needs an ALU port
for 73.7% of its ops (ceiling 5.43), and the engine reaches 91% of that
ceiling on main before the latest changes (4.94, now 4.78). On the edge build its ALU ports run at 0.76 to 0.85
packets a cycle, below the ceiling, and issue-queue room is the first stall
reason of every thread. The limit rule makes every queue partition hard in
modes 2 and 4, so a thread waits for queue room that another thread leaves
unused. The class mix of both sets is given in the README and by
``make class-mix-window``.

The memory set (Safi-SMT Engine Test Plan, section 2) meets its class-mix
rule over whole traces, but it does not raise the rate. ``mt_rate_mem``
renames 4.32 ops a cycle and ``mt_rate_mem_edge`` 2.85, against ALU-port
ceilings of 6.28 and 4.68, and issue-queue room is again the first stall
reason of every thread (8,542 to 12,335 of the 21,000 cycles), with rename
slots second. The 21,000-cycle window covers only the first 20,000 to
31,000 ops of each kernel, which are their fill and insert phases. Over
those ops the main set holds 18.2% stores and 16.3% loads, so the one
store-address port allows at most 5.49, and the edge pair holds 16.9%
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
1,024-cycle windows of single threads fell to 73.2%. With it the fence,
park, two-step and random fence tests of the main build and the fence tests
of the edge build pass. An unpark, an online or a MODE write that brings a
thread back makes it compete again for the rename slots and ALU ports that
the other threads were using. On the edge build the one unnamed thread then
falls from about 1,800 ops per 1,024 cycles to 1,225 to 1,315, which is 73%
to 76% of its rate, and a longer window does not change that figure,
because the loss lasts as long as both threads run. On the main build the
same returns keep 87.1% or more, except the last unpark of
``reconf_share_park_weight`` (77.5%). There threads 0 and 1 have finished
their programs, so the sum holds thread 3 alone, and thread 3 falls from
about 1,760 to 1,150 ops per 1,024 cycles near cycle 64,500, while thread 2
is still parked and before the unpark request of cycle 65,851.

Summing hides single threads. In ``reconf_share_fence`` one thread keeps
67.8% while the sum keeps 85.0%, and in ``reconf_rand_fence`` 71.9% against
83.4%. Where a change leaves one thread unnamed, the sum is that thread, and
the random control's single-thread windows reach 81.9% on the edge build
with no change at all. The interrupt window of ``reconf_rand_irq`` on the
edge build was of this kind (78.5% at 78b6094, where the unnamed thread left
a faster phase of its program), and it keeps 81.4% since the restructure of
``sf_rob`` moved the schedule (``make test-top-edge`` at 260f840). The longer
windows also leave fewer windows per test. On the edge build the random
park, offline and online tests measure one window of six rounds, because a
thread that returned less than two windows before a request is left out.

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

* the stall flag of thread select (dcaaa31) is timed with its unit alone
  and not in the engine, and the edge engine links parts of two runs;
* ``make pnr`` passes on ``sf_replay`` and the reduced ``sf_dispatch``
  only. The runs of ``sf_cfg`` (main and reduced build), of the reduced
  ``sf_ckpt`` and of the reduced ``sf_freelist`` stopped twice each
  (section 2). The reduced ``sf_rat``, ``sf_thread_sel``, ``sf_busy``,
  ``sf_iq`` and ``sf_rob`` (48,957 to 97,393 cells) are synthesized but
  have not been laid out, because the reduced ``sf_freelist`` at 26,538
  cells did not finish detailed routing in 7,200 s with its router at
  10.0 GB;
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
  rejected divide is issued again within 2,048 cycles unless it is killed;
* the renamed counter and the replay and fallback counters are checked by
  value only for threads with no kills (``regs_count_exact``). Occupancy is
  checked by value for offline and parked threads and at the end of a test,
  but not across a mode change;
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

* thread select forms the order of the next group from wait counts that do
  not yet include the services of the current cycle, so a thread just served
  can lead the next group on its old wait and take rank 0 twice in a row.
  With four busy threads a thread can then wait six groups, which breaks a
  ``STARVE_BOUND`` below 6 (``mt_rate`` with ``+starve_bound=4`` fires the
  starvation assertion for thread 3 at cycle 2,735). At the reset bound and
  in every test of the suites the waits stay within the bound, and the
  longest measured wait is 15 cycles against the 32 of the requirements. A
  fix that forms the order with each thread's wait cleared as well was
  built, but it is not part of this revision, because ``sf_thread_sel`` has
  not been synthesized with it and its in-to-reg margin in the engine is
  46.6 ps;
* a thread renames past any number of open branches without a checkpoint,
  at most one per group. A misprediction of the oldest of them walks back as
  far as the thread's ROB limit, which reopens the case of design review
  finding R9 for the walking thread. No test bounds the walk time;
* the top-level starvation monitor still leaves out cycles it takes as held
  at a branch cap, which thread select no longer has, so its judgement is
  more lenient than the bound. It also counts a queue entry as held until 8
  cycles after its issue and leaves out 16 cycles after a kill and 64 after
  a mispredict without a checkpoint;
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
  is never aimed at. ``mt_kill_cancel`` still learns its refill-to-trap and
  stop-to-flush delays from one release and one stop of each kind, and
  aims nothing when the trap comes four cycles or more after its refill or
  the flush kill more than four cycles after its request. A version that
  swept both delays and made every load of the thread miss while the kill
  could come was tried. It reached 3 of the 5 required exception meets, 9
  park and 8 offline meets, and its end-of-run register check read an
  integer occupancy of 40 for thread 0 where 0 was expected, which was not
  explained. It was not kept;
* the age matrix marks an entry older than itself if a lane's order bit for
  itself is set, and that entry is then never granted. The proof assumes
  that the lanes form a strict order, and the checker asserts it;
* the reset check from unknown values holds every data input at 0 and picks
  the control outputs by name;
* the coverage cover points merge both builds, so a point counts if either
  build hits it, and stall reasons and refused changes are seen only when a
  test reads the counters or ``ERROR``;
* the shared lint waivers for interface signals that no unit reads hide such
  signals in the whole-engine lint.
