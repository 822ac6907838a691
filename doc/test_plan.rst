==========================
Safi-SMT Engine Test Plan
==========================

1 Design
========

The top-level tests run the engine against the reference model on the
committed instruction streams of freestanding RISC-V programs. Each program
is built by ``dv/tb/programs.mk``, run in QEMU, and its commit trace is fed
to the testbench front end of one thread. Two groups of tests measure
throughput: the rate tests, which check the rename rate of the requirements,
and the share tests, which check the throughput kept by the threads that a
reconfiguration change does not name.

2 Rate Kernel Sets
==================

2.1 Sets
--------

A rate test runs one kernel per thread with a front end that never
mispredicts (``+oracle``) and measures the ops renamed per cycle over a
window of at least 21,000 cycles. The main build must rename at least 5.4
ops per cycle with four threads, and the edge build at least 3.6 with two.
The edge build runs a pair of kernels of a set. The sets are listed in the
table below, thread 0 first.

================  =======================================  ========================================
Set               Kernels                                  Tests
================  =======================================  ========================================
rate kernels      ``kern_checksum``, ``kern_sort``,        ``mt_rate``, ``mt_rate_edge``
                  ``kern_string``, ``kern_chase``
second set        ``mix_copy``, ``mix_matrix``,            ``mt_rate_mix``, ``mt_rate_mix_edge``,
                  ``mix_parse``, ``mix_tree``              ``mt_rate_mix_edge_b``
memory set        ``mem_hash``, ``mem_list``,              ``mt_rate_mem``, ``mt_rate_mem_edge``
                  ``mem_copy``, ``mem_sort``
================  =======================================  ========================================

The first two sets need an ALU port for 74% to 83% of their ops and hold
only 6% to 9% stores and 9% to 18% loads, so the ALU ports bound their rate
near the main build's target. They stay in the suite as ALU-dense code. The
memory set has the memory density of ordinary integer code and is held to
the rule of section 2.2. Its kernels are a chained hash table with inserts,
lookups and removals (``mem_hash``), a least-recently-used cache kept as an
index and a doubly linked list (``mem_list``), word and string library
routines (``mem_copy``) and a byte-wise radix sort of records with binary
searches (``mem_sort``). The edge build runs ``mem_hash`` and ``mem_list``.

2.2 Class-Mix Rule of the Memory Set
------------------------------------

The memory set must meet the limits below for the four threads together
and for each thread alone, on the main build, and its edge pair must meet
them for both threads together and for each thread, on the edge build.
Shares are of all committed instructions of a trace.

=====================================  ===========
Class                                  Share
=====================================  ===========
Loads                                  20% to 30%
Stores                                 8% to 14%
Branches and jumps                     10% to 20%
Ops that need an ALU port              at most 66%
=====================================  ===========

The rule is fixed before any kernel of the set is written and is checked
from the commit traces alone, with no engine run. The kernels are real
integer algorithms, a different one on each thread, and they are not
edited after their first engine run.

2.3 Class-Mix Measurement
-------------------------

``sf_class_mix`` decodes every instruction of a commit trace with the
reference model's decoder and counts its class. An op needs an ALU port
when it is a plain ALU op, a branch or jump, a multiply, a divide or a
system op. Ops that complete at rename need no port: zero idioms on both
builds, and integer and FP register moves on the main build only, which
eliminates them. A load or store of the AMO class counts as neither. The
tool also gives the ceiling that each port group puts on the rename rate,
the number of ports of the group divided by its share of ops.

``make class-mix-check`` runs the tool on the memory set for both builds
and fails when a kernel or a set breaks a limit of section 2.2, or when a
trace is missing or a line of it cannot be decoded. ``make class-mix``
prints the mix of every set without a verdict.

3 Share Window
==============

3.1 Rule
--------

A share test requests a change while every thread runs a long program and
compares the ops accepted by the threads that the change does not name in a
window that starts at the request with those of an equal window just before
it. The requirements ask that the unnamed threads keep at least 80% of their
prior throughput. The rule below applies unchanged to every share test
(``reconf_share_*``, ``reconf_steady_*`` and ``reconf_rand_*``) and is set
once in the reconfiguration scenario of the testbench (``SHARE_WINDOW``).
The test lists carry no window of their own.

* Each window is 4,096 cycles long, or as long as the change if that is
  longer.
* The ops of all unnamed threads that run through both windows are summed,
  and the sum during the change must be at least 80% of the sum before it.
* Changes are at least one window apart, and the first comes three windows
  into the run.

The lowest single-thread share is reported beside the summed one
(``change_<kind>_unnamed_thread_share_min``) but is not judged. Note that
where a change names every thread but one, as most changes of the two-thread
edge build do, the sum holds that one thread only.

3.2 Choice from the Controls
----------------------------

The no-change controls (``reconf_rand_control``, ``reconf_share_control`` and
``reconf_steady_control``) measure the same windows around markers that
change nothing, so every spread they show comes from the programs. Their
windows were recomputed offline for several lengths from the accepted ops
that the testbench logs every eight cycles with ``+share_log=8``, by
``dv/scripts/sf_share_windows.py``. The window had to be the shortest for
which the lowest window of every control on both builds is at least 90%,
both at the controls' own markers and at a marker placed every 64 cycles
from three windows into the run. The main build was logged with
``make test-top-main TOP_FILTER='^reconf_(rand|share|steady)_control$'
TOP_ARGS='+share_log=8 +share_window=8192'`` and the edge build with
``make test-top-edge TOP_ARGS='+share_log=8'`` in the share test run, both
on the RTL of 127b2a2. ``reconf_share_control`` runs on the main build only.

The table below gives the lowest windows of the controls, at every 64th
cycle, for a single thread and for the unnamed threads summed.

===========================  =====  =============  =============  ======
Control                      Build  Window cycles  Single thread  Summed
===========================  =====  =============  =============  ======
``reconf_rand_control``      main   1,024          78.2%          81.9%
``reconf_rand_control``      main   2,048          85.6%          90.6%
``reconf_rand_control``      main   4,096          85.5%          94.3%
``reconf_rand_control``      main   6,144          86.1%          94.2%
``reconf_share_control``     main   1,024          73.2%          90.5%
``reconf_share_control``     main   2,048          79.0%          92.3%
``reconf_share_control``     main   4,096          77.6%          92.3%
``reconf_share_control``     main   6,144          76.9%          94.7%
``reconf_steady_control``    main   1,024          76.4%          77.5%
``reconf_steady_control``    main   2,048          88.5%          89.0%
``reconf_steady_control``    main   4,096          92.0%          92.5%
``reconf_steady_control``    main   6,144          94.7%          95.2%
``reconf_rand_control``      edge   1,024          76.9%          78.0%
``reconf_rand_control``      edge   2,048          85.6%          91.1%
``reconf_rand_control``      edge   4,096          81.9%          92.3%
``reconf_steady_control``    edge   1,024          78.3%          78.4%
``reconf_steady_control``    edge   2,048          88.9%          89.2%
``reconf_steady_control``    edge   4,096          94.6%          94.8%
===========================  =====  =============  =============  ======

No window length that the programs allow brings a single thread of the
rate kernels to 90%, because each kernel changes pace between its phases by
more than the windows can average. Summed over the threads, windows of
2,048 cycles still fall to 89.0% on the steady loop, and windows of 4,096
cycles keep every control at 92.3% or more, so 4,096 cycles summed is the
rule. The single-thread floor is the weakness of this rule: a change that
leaves one thread unnamed is judged against a spread that reaches 81.9% on
the edge build's random control.

3.3 Results
-----------

The table below gives the lowest summed window of every share test for each
kind of change, with the number of windows measured in parentheses, from
``make regress`` at 77f1c4e. A test stops at its first window under 80%, so
a failing test counts only the windows up to it. The ``reconf_share_*``
tests run on the main build only. The misses are listed with their causes
in the Safi-SMT Known Issues.

===============================  =======  ============  ============
Test                             Change   Main          Edge
===============================  =======  ============  ============
``reconf_share_control``         irq      100.1% (16)   main only
``reconf_share_fence``           fence    82.8% (4)     main only
``reconf_share_fence``           unfence  101.4% (4)    main only
``reconf_share_irq``             irq      93.2% (6)     main only
``reconf_share_offline``         offline  91.0% (3)     main only
``reconf_share_offline``         online   92.1% (3)     main only
``reconf_share_offline_steps``   apply    88.6% (9)     main only
``reconf_share_offline_steps``   offline  101.0% (3)    main only
``reconf_share_offline_steps``   online   93.7% (3)     main only
``reconf_share_offline_weight``  apply    88.0% (6)     main only
``reconf_share_offline_weight``  offline  102.7% (3)    main only
``reconf_share_offline_weight``  online   96.2% (3)     main only
``reconf_share_park``            park     91.1% (6)     main only
``reconf_share_park``            unpark   96.3% (6)     main only
``reconf_share_park_steps``      apply    65.7% (10)    main only
``reconf_share_park_steps``      park     97.2% (3)     main only
``reconf_share_park_steps``      unpark   95.5% (3)     main only
``reconf_share_park_weight``     apply    84.3% (8)     main only
``reconf_share_park_weight``     park     67.1% (5)     main only
``reconf_share_park_weight``     unpark   93.4% (4)     main only
``reconf_steady_apply``          apply    98.4% (2)     94.1% (2)
``reconf_steady_control``        irq      98.9% (16)    98.7% (16)
``reconf_steady_fence``          fence    89.6% (4)     91.3% (3)
``reconf_steady_fence``          unfence  100.0% (4)    99.7% (3)
``reconf_steady_irq``            irq      99.5% (6)     99.1% (6)
``reconf_steady_mode``           mode     92.7% (4)     94.8% (2)
``reconf_steady_off_drain``      offline  103.8% (6)    105.5% (6)
``reconf_steady_off_drain``      online   94.5% (6)     93.9% (6)
``reconf_steady_off_flush``      offline  104.2% (6)    105.6% (6)
``reconf_steady_off_flush``      online   94.4% (6)     94.1% (6)
``reconf_steady_park``           park     104.0% (6)    106.7% (6)
``reconf_steady_park``           unpark   94.4% (6)     92.4% (6)
``reconf_rand_apply``            apply    98.8% (2)     94.3% (2)
``reconf_rand_control``          irq      98.4% (16)    93.9% (16)
``reconf_rand_fence``            fence    80.3% (4)     78.7% (2)
``reconf_rand_fence``            unfence  99.7% (4)     119.5% (1)
``reconf_rand_fence_fp``         fence    92.4% (4)     83.7% (3)
``reconf_rand_fence_fp``         unfence  99.1% (4)     100.5% (3)
``reconf_rand_irq``              irq      93.3% (6)     86.6% (6)
``reconf_rand_mode``             mode     92.9% (4)     72.9% (2)
``reconf_rand_off_drain``        offline  97.5% (6)     127.9% (1)
``reconf_rand_off_drain``        online   93.1% (6)     73.5% (1)
``reconf_rand_off_flush``        offline  98.8% (6)     125.0% (1)
``reconf_rand_off_flush``        online   91.7% (6)     76.8% (1)
``reconf_rand_park``             park     101.0% (6)    126.7% (1)
``reconf_rand_park``             unpark   91.5% (6)     76.5% (1)
===============================  =======  ============  ============

3.4 Change Streams
------------------

The stream tests make changes to named threads back to back, as fast as the
APB port and the change allow, while the other threads run the rate kernels
with ``+oracle``. Each test runs two rounds of 4,096 cycles. The first
starts three windows into the run and the second a whole window after the
end of the first. A round
is one change under the rule of section 3.1, with its window as long as the
round, and a window under 80% does not stop the test. The table below lists
the tests.

==============================  =====  ==========  =================================================
Test                            Build  Named       Stream
==============================  =====  ==========  =================================================
``reconf_apply_stream``         main   1           shadow write, ``APPLY`` and a read of the value in
                                                   force, taking in turn the integer limit (the even
                                                   share or 8 below it), the weight (1 or 2) and the
                                                   integer reserve (the floor or 8 above it)
``reconf_apply_stream_edge``    edge   1           as ``reconf_apply_stream``
``reconf_apply_stream_weight``  main   1           as ``reconf_apply_stream``, the weight alone
``reconf_park_stream``          main   2 and 3     park, unpark once ``park_ack`` is high, and park
                                                   again after 0 to 32 active cycles, in flush
                                                   policy in the first round and drain in the second
``reconf_park_stream_edge``     edge   1           as ``reconf_park_stream``
==============================  =====  ==========  =================================================

Each test checks the items below.

* Every retired op matches the reference model.
* Every apply, park and unpark completes within the change bound of 1,500
  cycles. An apply is complete in the setup phase of the first read that
  returns its value in force, and every park must give its park trap report.
* The unnamed threads keep 80% of their summed ops under section 3.1.
* The longest rename wait of every unnamed thread, as the monitor of
  section 6.1 counts it, stays within ``STARVE_LIVE`` (16).
* The stream reaches its aim. A test fails when fewer changes complete than
  its ``+stream_min``, or fewer than its ``+stream_met_min`` take effect in a
  cycle in which an unnamed thread offers ops with ``in_ready`` low.

The Safi-SMT Engine Interface Specification, section 5.1, leaves out the
three cycles after a change of thread state, limit, reserve or fence, and
does not restrict this to changes of the waiting thread. The monitor
therefore excuses every thread for the first three cycles in which a new
limit, reserve or thread state is in force. Because a pick shows in
``in_ready`` one cycle later, the excused cycles are taken one cycle later at
the ports. A weight change, and an apply that copies the values already in
force, excuse nothing. An apply is taken to be in force in the cycle after
its access phase, which every read of the streams confirmed. The state change
of a park request cannot be seen at the ports, so its excuse starts in the
second cycle after the request and runs for four cycles. The state changes
to PARKED and back are taken from ``park_ack``.

The table below gives the figures of each test, summed over both rounds,
from ``make regress`` at d353ad2.
A park stream gives the worst park and the worst unpark.

==============================  =====  =======  ==========  =========  ==============  ======
Test                            Build  Changes  Worst       Met by a   Longest         Lowest
                                                completion  wait       unnamed wait    window
==============================  =====  =======  ==========  =========  ==============  ======
``reconf_apply_stream``         main   1,366    1           1,366      6 (thread 0)    70.8%
``reconf_apply_stream_edge``    edge   1,366    1           743        5 (thread 0)    68.0%
``reconf_apply_stream_weight``  main   1,366    1           1,360      4 (thread 3)    97.3%
``reconf_park_stream``          main   541      28 and 2    1,074      10 (thread 0)   63.1%
``reconf_park_stream_edge``     edge   245      32 and 2    356        7 (thread 0)    97.4%
==============================  =====  =======  ==========  =========  ==============  ======

Every thread, the named one included, falls from about 700 to about 460 ops
per 512 cycles when an apply stream starts and recovers when it ends. A
stream of integer limit applies alone, or of integer reserve applies alone,
leaves the unnamed threads 56.2%, and applies that copy the values already
in force, one every four cycles, leave them 96.8% (``+stream_fields`` 1, 4
and 0 on the same seed). Each change of a limit or a reserve therefore most
likely costs every thread about three rename cycles, the cycles that the
specification excuses, so the waits stay within the bound while the share
falls. In the main park stream threads 0 and 1 fall from about 770 ops per
512 cycles each to 400 to 550, although threads 2 and 3 are parked for much
of the stream. The edge park stream passes, most likely because thread 0
runs alone on the ALU ports while thread 1 is parked, which hides lost
picks.

Note that the rate kernels run at their own limits in most cycles, so the
monitor leaves out 76% to 99.9% of each thread's candidate cycles as
limit-bound. The weight stream judges only 2 to 84 cycles per thread, and
its wait figure says little about the bound.

4 Register Accounting
=====================

4.1 Count at the End of Every Test
----------------------------------

Every top-level test ends with a count of both register files once traffic
has drained. A test that stops at the end of its rate window (``+window_stop``)
holds every front end first and waits until no thread has an op in flight,
and fails when ops are still in flight 20,000 cycles later. The occupancies
of every thread are then read through APB until each reads zero, within the
progress bound of 3,000 cycles, because the walker's release of killed ops
cannot be seen at the ports. Two cycles later the free count of each file
must satisfy the drained identity of the Safi-SMT Engine Interface
Specification, section 5.15, with ``N(t)`` taken from the committed maps of
the reference model over the threads that keep their registers. The free
counts are read at ``FREE_IREG`` and ``FREE_FREG``. Each test reports the
count in a ``register_count`` line.

4.2 Event Counters at the End of Every Test
-------------------------------------------

Every top-level test that runs its programs to the end reads the retired,
renamed, replayed and fallback counters of every thread 20 cycles after its
programs have retired and its scenario has ended. The retired counter must
equal the ops of the thread on the retire report. The other three are
judged against ranges formed from port events and the reference model,
because the ports do not show every event that a kill removes. A kill can remove staged ops before rename and
cancelled ops before their reissue, and an op that never issued shows
neither its rename nor its checkpoint. The ranges are given in the table
below.

===========  ===========================================  ============================================
Counter      Lowest value                                 Highest value
===========  ===========================================  ============================================
Renamed      ops retired, plus killed ops that had been   ops accepted on the input lanes
             on a port without a kill in that cycle
Replayed     packets of an op after its first, not        cancels: shadow drops, bank-conflict
             killed in their port cycle, less divides     answers and divider rejects
             sent again after a divider reject
Fallback     branch packets whose first packet carries    the lowest value, plus killed branches that
             no checkpoint (``F_JAL`` left out)           had no packet before their kill
===========  ===========================================  ============================================

A thread with no kill since reset has every accepted op renamed and every
cancel issued again, so each range is one value and the counter is exact.
A counter outside its range fails the test, and each test reports the
values and ranges in a ``thread<t>_counts`` line. The rate tests that stop
at the end of their window do not read the counters.

The Safi-SMT Engine Interface Specification, section 5.7, has the engine
issue a rejected divide again but does not say whether that is a replay, so
such a divide widens the replayed range of every thread. The engine does not
count it on either build, where thread 0 of ``mt_div_reject`` reads 0 after
16 such divides.

4.3 Occupancy Across a Mode Change
----------------------------------

The reconfiguration tests that write ``MODE`` (``reconf_mode``,
``reconf_mode_pool``, ``reconf_mix``, ``reconf_busy``, ``reconf_status`` and
the ``reconf_*_mode`` share tests) read the occupancy registers where the
Safi-SMT Engine Interface Specification, section 5.15, makes them exact, and
every read must be zero. The table below lists the reads.

==============================  ============================================  ===============
Thread                          When read                                     Resources
==============================  ============================================  ===============
OFFLINE before the write        ahead of the ``MODE`` write                   integer and FP
Stopped by the change           after ``STATUS`` shows the change complete    all but the ROB
Brought online by the change    in its first cycles with ``in_ready`` high    integer and FP
==============================  ============================================  ===============

A thread brought online is offered no op until its reads return, so it is
still drained when it is read. The reference model must hold no op of a
thread in flight when it is read. The writes of ``reconf_mix``, which are
aimed at a kill cycle, and the write of ``reconf_busy`` that a reset
interrupts are not preceded by reads. Each test reports its reads in a
``mode_occupancy_threads`` line and fails when no stopped thread, or no
thread brought online, was read.

4.4 Tests
---------

The table below lists the tests aimed at register accounting.

=====================  =====  ==================================================================
Test                   Build  Stimulus and checks
=====================  =====  ==================================================================
``regs_acct``          all    exception, park and offline flush kills landed in the cancel
                              cycle of a missed load of the same thread, and exception kills
                              released from held refills; the integer and FP occupancy of
                              every PARKED or OFFLINE thread, and of every ACTIVE thread with
                              nothing in flight and no kill since it came online, is read
                              throughout and must be zero
``reconf_pool_empty``  main   every thread runs ``reg_hold``, which gives each integer
                              register a register of its own and then runs ALU ops behind
                              loads; thread 3 parks, and the limits of threads 1 and 2 are set
                              from the counts read through APB so that the free list runs
                              empty; ``FREE_IREG`` must read zero and stay zero while the
                              refills are held, threads 1 and 2 must count stall reason 3 in
                              every cycle of the empty list, the parked thread's occupancy
                              must read zero and its committed map and values must be
                              unchanged, and every thread must retire again after the holds
=====================  =====  ==================================================================

``reconf_pool_empty`` builds the case of the Safi-SMT Engine
Microarchitecture, section 2.4, in which the takers' summed headroom is
exactly the free count. Thread 0 fills two thirds of the pool behind held
refills while threads 1 and 2 drop to their floors, and their refills are
then held as well. An apply lowers thread 0's limit to its floor. Once the
integer occupancies and ``FREE_IREG`` read the same in four rounds with no
retire in between, the free count is split between threads 1 and 2, and
each gets its occupancy plus its share as its limit. The stall counts are
read over a span of at least 256 cycles that starts and ends with a zero
read of ``FREE_IREG``. After the holds the limits are set back to the
shares of mode 4, so the rename wait is not judged against a limit of six
registers, and no integer room is judged until every thread has retired
200 ops. At seed 318 (``make test-top-main`` at f7e515e) thread 0 holds
108 registers, threads 1 and 2 hold 6 each, and 43 are free. The list reads zero for 306 cycles, and both takers
count stall reason 3 in each of 254 counted cycles.

The edge build cannot reach the case. Its one active thread holds at most
the 123 registers that an apply allows beside the parked thread's floor of
6, which leaves 6 of the pool of 129 free, so the test runs on the main
build only.

4.5 Replayed Count of a Full Cancel Cycle
-----------------------------------------

``replay_count_full`` runs ``replay_burst`` on thread 0 of the main build
in mode 1 and checks counter index 2 of the Safi-SMT Engine Configuration
Registers, section 8, when a packet on every port is cancelled in one
cycle. Each of the four rounds starts with a fence, so nothing
older is in flight. A load of x3 from x1 is made to miss on its first
packet, and its refill comes 40 cycles after the miss answer. Behind it
are nine ops that read x3: a multiply, two ALU ops, two branches, two loads
with x3 as base, a store with x3 as base and data, and two conversions of
x3 to FP. They are selected in the load's speculative wakeup, and the
shadow kill drops their packets in the cycle after the miss answer. One of
the two ALU ops finds no free port in that cycle and waits for the refill,
so the packets dropped in the cycle fill all ten ports.

The testbench counts the packets of thread 0 dropped in the cancel cycle of
each round, and at least four rounds must reach eight or more. Twenty
cycles after the last retire the counter is read through APB, at the
address that the register header gives, and it must equal the packets
issued again after a cancel, as the reissue monitor counts them at the
ports. The table below gives the run at b7e56c9, which holds the mend,
and at cc44280, the revision before it.

=========  ===============  ===========  ========  =======
Revision   Dropped a round  Reissues     Counter   Result
=========  ===============  ===========  ========  =======
b7e56c9    10 10 10 10      40           40        pass
cc44280    10 10 10 10      40           28        fail
=========  ===============  ===========  ========  =======

5 Coincidence and Limit Tests
=============================

5.1 Kills at a Load Cancel
--------------------------

``mt_kill_cancel`` aims exception kills and park and offline flush kills at
the cycle in which a load of the same thread is cancelled, four cycles after
the load is on its port. The delay from a released refill to its trap and
from a stop request to its flush kill is not fixed by the interface, so each
round assumes one delay, swept from 1 to 8 cycles on every other round of a
kind and taken as the delay seen most often on the others. From the trigger
until the kill every load of the thread misses or conflicts, so a round
meets its cancel whenever a load of the thread was on its port four cycles
before the kill. Each kill is judged at the ports. A kill that meets a
cancel must come with a set ``skill_mask`` bit, an exception kill must start
at the excepting load, and no op of the thread from the kill point may be
issued again before the front end sends it again. The test fails when a kind
of kill meets no cancel, or fewer than its line in the test list asks.

5.2 Mode Write at a Mispredict and an Exception Kill
----------------------------------------------------

``reconf_mix`` switches the SMT mode while the testbench steers a
mispredict kill of one thread and an exception kill of another into one
cycle. The write and the mispredict kill act a fixed three cycles after they
are sent, but the exception kill follows its released refill by a delay
that the interface does not fix. Each aimed round therefore assumes one
delay, swept from 1 to 7 cycles on every other round and taken as the delay
seen most often at the ports on the others, and sends the write in the cycle
in which the steered branch is picked. A swept delay whose aim finds no
branch within 1,000 cycles is replaced by the delay seen most often. The
kill bus in the cycle in which the write acts judges the round. The test
runs 16 rounds on the main build and 32 on the edge build, where only the
writes in mode 2 can be aimed, and goes on two rounds at a time up to three
times that count until 6 rounds have met. It fails with fewer. Every retired
op is checked against the reference model as in the other reconfiguration
tests.

5.3 One Thread at Its Register Limit
------------------------------------

The reserve tests set a partition in which thread 0 may take nearly all
integer registers and check through the occupancy registers that it comes
within a rename group of its limit while the other threads rename from their
reserves. ``mt_reserve_edge`` reaches the limit by holding the refill of one
missed load of thread 0 at a time for 1,500 cycles, 100 cycles apart, with no
other misses. The ops behind the held load complete and keep their
destinations until it retires, so the thread's window grows until its
integer limit stops rename. ``mt_reserve_edge_fill`` runs the rate kernels
with a fifth of the loads missing and refills of 200 to 400 cycles, long
enough that the destinations written behind a missed load stay live until
the limit is reached (117 of 117 at its seed). The knobs are listed below.

================  ======================================================
Knob              Effect
================  ======================================================
``+hold_thread``  thread whose next answered load misses and is held
``+hold_cycles``  cycles from the miss answer to the refill
``+hold_gap``     cycles from the end of one hold to the next
================  ======================================================

A hold may be of any length. The replay checker requires a cancelled op to
be issued again within 2,048 cycles, but it counts only the cycles in which
every source of the op is ready, so the time before the refill is left out.

5.4 A Thread Parked With Ops Staged
-----------------------------------

``mt_stall_park`` parks thread 1 in drain mode while its staging buffer
holds ops, so that the thread-state stall reason counts in every cycle from
the first STOPPING cycle up to the flush kill. Thread 1 runs at its ROB floor
of two segments, and the refill of one missed load of thread 1 at a time is
held for 600 cycles, 200 cycles apart, with the knobs of section 5.2. A held
miss stops its rename, and its staging fills while the front end keeps
offering ops. The park is requested once ``in_ready[1]`` has been low for 16
cycles with no kill, inside a hold with at least 64 cycles left, and
``in_ready[1]`` must still be low in the cycle after the request, which is
the last ACTIVE cycle. The search starts 800 cycles after the set-up, and
the test fails when no such cycle comes within 1,800 cycles.

The stop must end in a park flush with its trap report, and the
thread-state count between the two counter reads must equal the cycles from
the first STOPPING cycle to the flush kill to within two. ``in_ready[1]``
must stay low while the thread is parked, and the unpark must complete
within the change bound.

Both parks fall in the first hold, because no load of thread 1 is answered
between the set-up and cycle 2,026 on the main build or cycle 2,061 on the
edge build. Both stops run to the drain bound of 400 cycles. The table below
gives the park of each build.

=====  =======  ============  ==========  ===========  ==================
Build  Request  Last ACTIVE   Flush kill  Stop cycles  Thread-state count
=====  =======  ============  ==========  ===========  ==================
Main   2,040    2,041         2,443       402          402
Edge   2,075    2,076         2,478       402          402
=====  =======  ============  ==========  ===========  ==================

5.5 Flush Stops Beside Backward Walks
-------------------------------------

The walk tests (``reconf_park_walks`` and ``reconf_off_walks`` on the main
build, with ``_edge`` lines on the edge build) park thread 1, or take it
offline, in flush mode eight times while the other threads keep walking
back from mispredicts. Every conditional branch and JALR of the other
threads mispredicts (``+mispredict=1000``) into a wrong path of 24 to 128
ops, no thread may hold a checkpoint, and a tenth of the loads miss with
refills of 30 to 80 cycles, so a branch that waits on a missed load lets
its wrong path fill the window. Thread 1 runs ``kern_string`` and never mispredicts, so it holds a
full window when it stops. Thread 0 runs ``kern_sort``, and on the main
build threads 2 and 3 run ``kern_chase`` and ``mix_parse``. Each stop is
requested in a cycle in which a branch of another thread resolves
mispredicted and at least eight ops of thread 1 are issued and not
retired, so the other thread's kill lands two cycles into the stop. The
knobs are listed below.

======================  ==================================================
Knob                    Effect
======================  ==================================================
``+wrong_path``         shortest and longest wrong path in ops (1,16 if not
                        given)
``+predicted_thread``   thread whose branches never mispredict
``+walk_meets_min``     stops that must meet a walk of another thread
======================  ==================================================

The testbench finds the walks at the ports. A mispredict kill of a branch
without a checkpoint starts a backward walk when at least one younger op of
the thread was on an issue port before the kill. Those ops are counted as
the entries of the walk, which is a lower bound. The walk is taken to run
from the second cycle after the kill up to the first packet of the new
path, which can issue only once rename has resumed, so that span is an
upper bound. A stop meets a walk when another thread walks in any cycle
from the second after the stop's flush kill up to its acknowledge, and the
test fails when fewer stops than ``+walk_meets_min`` meet one.

Every park, offline, unpark and online must complete within the change
bound, every retired op is checked against the reference model, and the
unnamed threads are held to the share rule of section 3. The oracle lines
run the same seeds and stops with no mispredict at all (``+oracle``) and
do not judge the share. They give the completion of the same stop without
walks.

The table below gives the stops that met a walk, the most entries of a
walk that one of them met, and the worst completion from the request to
the acknowledge beside that of the oracle line. The figures come from
``make test-top-main`` and ``make test-top-edge`` on the RTL of 98dae76.

==========================  =====  ==========  ===============  ==========  ==============
Test                        Build  Stops met   Walk entries     Worst       No mispredicts
                                                                (cycles)    (cycles)
==========================  =====  ==========  ===============  ==========  ==============
``reconf_park_walks``       main   8 of 8      21               41          15
``reconf_off_walks``        main   8 of 8      49               74          28
``reconf_park_walks_edge``  edge   8 of 8      78               77          25
``reconf_off_walks_edge``   edge   8 of 8      85               110         42
==========================  =====  ==========  ===============  ==========  ==============

On the main build the other threads walked back 9,759 and 9,863 times,
with up to 70 entries (10.4 on average) and spans of up to 40 cycles. On
the edge build thread 0 walked back about 3,040 times, with up to 92
entries (12.7 on average) and spans of up to 52 cycles. The worst stops
take 2.6 to 3.1 times as long as without mispredicts, and every one of them
stays far inside the change bound. The runs measure the wait and do not bound
it. The unnamed threads kept at least 94.9% of their ops after an unpark
and 89.5% after an online on the main build. On the edge build thread 0
kept 83.7% after an unpark and 80.0% after an online at 98dae76, which met
the rule with no margin. ``make regress`` at 3464394 gives 81.5% after an
unpark and 69.0% after an online, so ``reconf_off_walks_edge`` is listed as
a known failure.

5.6 Picks After a Kill at the ROB Limit
---------------------------------------

``kill_rob_limit`` of ``make test-thread_sel`` runs thread 0 alone at its
ROB floor of two segments with no checkpoints, its staging kept full and a
fifth of its branches mispredicted. While no op of the thread is in RN1 or
RN2, it is killed now and then at its oldest staged op. Such a kill needs no
walk, so the thread is held only in the kill cycle, and the testbench offers
a zero tail room in the cycle after every kill, as ``sf_rob`` does. The
first fit after the kill is then formed from the allowance before the zero
and picked in the cycle after it. The test counts the picks whose ROB
allowance read zero in the cycle before the pick and fails when there are
none. The thread select checker and the limit checks of the testbench judge
every pick.

The other threads stay offline. A thread that takes the rest of a fit at
rank 0 reports slots, the reason that ended the whole fit, even when its
next op needs a ROB segment past its limit, and the testbench expects ROB
there.

5.7 Retire After a Mispredicted Branch
--------------------------------------

``retire_after_mispredict`` (main build) and ``retire_after_mispredict_edge``
(edge build) check the retire width of the Safi-SMT Engine Interface
Specification, section 5.10, in the cycles after a mispredicted branch
whose new path completed before the branch could retire. They run
``retire_mispredict`` and ``retire_mispredict_edge`` on thread 0 with a front
end that never mispredicts. Each of the four rounds starts with a fence,
after seven registers were loaded with immediates. A divide of a 63-bit
quotient follows, which the divider accepts with a latency of 36, then
``W-1`` ALU ops, a conditional branch on x1 and x2, and a new path of
``14*W`` ALU ops whose sources are ready at rename (``W`` is the retire
width). The testbench makes the branch mispredict when its packet is on its
port and the op ``W`` places before it is a divide. The kill must come at
the op after the branch, and the divide must be accepted with latency 36.

An op counts as ready when its completion was on the pins no later than the
divide's. The divide is the oldest op of the round, so from the cycle in
which it retires every ready op has been complete at least as long as an op
that has already retired. From that cycle on, each cycle in which thread 0
has ``W`` or more ready ops from its oldest unretired op must retire ``W``
ops of the thread, until fewer than ``W`` are ready. The only walk of a
round releases the ops that the kill removed, more than 30 cycles before the
divide retires, so the walker's turn does not apply. A round is reached when
the branch and at least ``W-1`` new-path ops are ready in the cycle after
the divide retires. The test fails when fewer than four rounds are reached,
when a measured cycle retires fewer than ``W`` ops, or when a retired op
differs from the reference model.

The table below gives the runs at b7e56c9, which holds the mend, and at
cc44280, the revision before it.

================================  ==========  ===============  ==============  ===============
Test                              Revision    Rounds reached   New path ready  Measured cycles
================================  ==========  ===============  ==============  ===============
``retire_after_mispredict``       b7e56c9     4                76 - 80 of 84   55, none short
``retire_after_mispredict``       cc44280     stopped at 1     76 of 84        2, 1 short
``retire_after_mispredict_edge``  b7e56c9     4                51 - 52 of 56   56, none short
``retire_after_mispredict_edge``  cc44280     stopped at 1     52 of 56        2, 1 short
================================  ==========  ===============  ==============  ===============

At cc44280 the cycle after the divide's retires the branch alone, with 77
ops ready on the main build and 53 on the edge build, and the test stops
at that error.

5.8 Kills Against the Reorder Buffer's Room
-------------------------------------------

The tests of ``dv/tb/tests_rob_kill.list`` aim kills at the tail room, the
allowances and the freed-entry counts of the reorder buffer, whose timing
the Safi-SMT Engine Interface Specification, section 5.14, bounds but does
not fix. Each runs on both builds, every thread of the build at once, and
is checked against the reference model as every top-level test is. Thread 0
runs ``rob_fill``, which puts an issued op in every segment, so the
segments of a thread are seen at the ports. In the hold phases every load
of a held thread misses and its refill waits, so the window fills to its
ROB limit behind the load. Kills come from mispredicts forced on branches
on their ports and from load faults (cause 13) given with the release of a
held refill.

An op holds the entry that its packets show from its first packet until it
retires or is killed, and its segment is the entry shifted right by three.
The checks below are made in every cycle of these tests.

* No entry is given to an op while another op holds it.
* No segment holds ops of two threads.
* An op issued again keeps its entry.
* A thread holds ops in no more segments than its ROB limit, and its ROB
  occupancy read through APB, one thread every two cycles, stays within the
  limit.
* After the last retire each thread reads at most one segment, the one of
  its last retired op, within the progress bound.

The knobs are listed in the table below.

=========================  ====================================================
Knob                       Effect
=========================  ====================================================
``+rob_kill``              scenario: ``burst``, ``limit``, ``pair`` or ``drain``
``+expect_rob_kill``       times that each judged case must be reached
``+rob_kill_hold``         cycles of a hold phase (600)
``+rob_kill_free``         cycles between hold phases (150)
``+rob_kill_target``       thread aimed at by ``limit`` and ``pair`` (0)
``+rob_kill_neighbour``    thread whose share ``limit`` requires held (1)
=========================  ====================================================

The scenarios and the cases they judge are given in the table below. A case
is counted at the ports whatever aim led to it. The buffer is near full
when the segments seen hold at least seven eighths of the ROB.

===============  =====================================  =================================================
Scenario         Case                                   Reached when
===============  =====================================  =================================================
``burst``        one thread                             a thread resolves mispredicts, or is killed, in
                                                        two cycles in a row, near full, with another
                                                        thread taking ops
``burst``        two threads                            two threads are killed in a run of kill cycles
                                                        in a row, near full, with another thread taking
                                                        ops on the main build
``burst``        all threads                            every thread is killed in such a run, near full
``limit``        at limit                               thread 0 is killed holding its ROB limit while
                                                        thread 1 holds its limit or one segment less
``limit``        at reserve                             the same, with thread 0 holding its reserve
                                                        or falling to it at the kill
``limit``        whole window                           thread 0 is killed from its oldest load at its
                                                        limit
``limit``        refill to limit                        thread 0 comes back to its limit after a kill
                                                        there, before its next kill
``pair``         mispredict, then exception two cycles  an exception kill of thread 0 two cycles after
                 later                                  a mispredict kill of it
``pair``         exception, then mispredict one cycle   a mispredict resolution of a branch that the
                 later                                  exception kill removes, one cycle before it
``pair``         exception, then mispredict two cycles  the same resolution in the cycle of the kill,
                 later                                  given by the testbench
``drain``        every segment held                     an exception kill with every segment of the
                                                        ROB seen held
``drain``        refill to full                         the thread so killed refills to its limit
                                                        with every segment held again
``drain``        kill to empty                          an exception kill leaves its thread with
                                                        nothing in flight while the front ends are held
``drain``        kill in refill from empty              a kill within 40 cycles of the front ends
                                                        opening on an empty buffer
===============  =====================================  =================================================

A ``burst`` round starts on a branch packet once the buffer is near full
and forces branches of the threads that its kind still needs in the cycles
that follow. When every thread has sat at its limit for four cycles, or no
aim was possible for 256 cycles, each is killed from its oldest load, the
refills a cycle apart, so that all of them fill again at once. The
``limit`` partitions range from thread 0 at
its floor of two segments to an even split. A ``pair`` round takes the
held load that is the oldest op of thread 0, releases its refill with the
fault and forces a younger branch, with the refill-to-kill delay assumed
as in section 5.1. The mispredict kill follows its packet by a fixed three
cycles. A ``drain`` round fills every thread to its limit, kills one of
them from its oldest load, holds the front ends until no op is in flight,
with the same thread killed again on the way, and then forces the first
branch of each thread. A thread killed in one round is left alone in the
next, so that it keeps its progress.

Each ``pair`` round also aims at an exception kill in the cycle after a
mispredict kill of the same thread, which the specification allows but does
not require. The case is reported and not judged, because the engine never
gave it. The refill-to-kill delay is 3 cycles, and 4 cycles when a
mispredict kill of the thread falls two cycles after the refill, so those
rounds land two cycles apart.

The table below gives the counts of the five tests of each scenario on the
RTL of the branch point, with their minimum.

===============  ===========================  ==========  ==========  =======
Scenario         Case                         Main        Edge        Minimum
===============  ===========================  ==========  ==========  =======
``burst``        one thread                   19 - 48     11 - 23     5
``burst``        two threads                  7 - 36      14 - 39     5
``burst``        all threads                  14 - 44     14 - 39     5
``limit``        at limit                     89 - 160    77 - 208    20
``limit``        at reserve                   94 - 192    111 - 208   20
``limit``        whole window                 27 - 232    26 - 328    20
``limit``        refill to limit              70 - 599    51 - 739    20
``pair``         mispredict, exception 2      18 - 30     21 - 34     2
``pair``         exception, mispredict 1      3 - 8       11 - 18     2
``pair``         exception, mispredict 2      2 - 8       4 - 18      2
``pair``         mispredict, exception 1      0           0           none
``drain``        every segment held           32 - 62     56 - 108    10
``drain``        refill to full               16 - 31     28 - 54     10
``drain``        kill to empty                42 - 46     41 - 56     10
``drain``        kill in refill from empty    126 - 155   83 - 113    10
===============  ===========================  ==========  ==========  =======

Every test passes on both builds and runs for 5,100 to 15,000 cycles, in
13 s or less on the main build and 6 s or less on the edge build. Note that the
programs set how many rounds a test has, so runs of different seeds can
give the same counts.

6 Starvation Bound
==================

6.1 Tests
---------

The starvation tests run busy rate kernels at weights 1 and 15, with every
thread of the build running. The bound is written through ``STARVE_BOUND``
and applied before traffic, and ``STARVE_LIVE`` is read back against it.
Each test stops after a window of 8,000 or 20,000 cycles.

At the two smallest bounds of each build the kernels run as they are. In
``mt_starve_b4`` one weight-15 thread is fed a single op in 30% of the
cycles (``+trickle``), so it keeps few ops staged and is often first in the
in-flight order.

At the larger bounds a busy weight-1 thread spends nearly every cycle at its
own queue or ROB limit, and such cycles are not counted. The weight-1 thread
is therefore fed a few ops at a time (``+trickle`` with an op count).
Except in ``mt_starve_b32`` it also has its loads held for 40 cycles back
to back (``+hold_thread``), so its in-flight count stays high enough to
keep it behind the other threads in the order, and its issue-queue, ROB
and integer register limits are lowered in favour of the other threads.
Planted exceptions (``+exc``) empty the windows from time to time. A
thread whose window has just been emptied takes every slot of the group
until its queue limits fill, and the weight-1 thread waits through that
refill with room under its own limits. ``mt_starve_b32`` keeps even limits
and free loads for the weight-1 thread, and plants exceptions in the three
other threads only, at 40 per thousand ops (``+thread_exc``).

The testbench measures the wait of every thread in every multi-thread test,
from the ports and the reference model. A rename slot is not visible at the
ports, so a cycle is taken as a wait while the thread is active, its front
end offers ops and ``in_ready`` is low. The rules below decide each such
cycle.

* The recovery cycles, up to 16 after a kill of the thread and up to 64
  after a mispredict without a checkpoint, start the count again, because
  the thread is held.
* A cycle in which the model finds that the oldest staged op may be held by
  serialization, or may not fit the thread's limits or the credit pool,
  starts the count again. Limits are judged up to 8 cycles late and credits
  up to 4, and a queue entry counts as held until 8 cycles after its issue.
* The three cycles after a change of any thread's state, limit or reserve
  are neither counted nor start the count again.
* A cycle before a rise of ``in_ready``, with the thread still active and
  not killed, took a slot, because staging gave up ops in it. It starts the
  count again.

A thread that takes fewer ops than staging holds keeps ``in_ready`` low, so
the measured wait is an upper bound. With ``+bound_check`` a test fails when
a wait exceeds the bound in force, and also when the longest wait of the run
stays under half the bound, because the test has then not reached the
pressure it is aimed at. The table below lists the tests. The waiting thread
is the one at weight 1, and the limits are given as the waiting thread's
share against that of each other thread.

======================  =====  =====  ===========  ==============  ===========  =========
Test                    Build  Bound  Weights      Trickle         Queue limit  ROB limit
======================  =====  =====  ===========  ==============  ===========  =========
``mt_starve_b4``        main   4      1,15,15,15   none            8 / 8        10 / 10
``mt_starve_b8``        main   8      15,1,15,15   6 ops, 30%      5 / 9        7 / 11
``mt_starve_b16``       main   16     15,15,1,15   1 op, 100%      5 / 9        7 / 11
``mt_starve_b32``       main   32     1,15,15,15   6 ops, 30%      8 / 8        10 / 10
``mt_starve_b2_edge``   edge   2      1,15         none            12 / 12      12 / 12
``mt_starve_b6_edge``   edge   6      15,1         none            12 / 12      12 / 12
``mt_starve_b16_edge``  edge   16     15,1         1 op, 100%      6 / 18       8 / 16
``mt_starve_b32_edge``  edge   32     15,1         1 op, 60%       6 / 18       8 / 16
======================  =====  =====  ===========  ==============  ===========  =========

The trickle of ``mt_starve_b4`` feeds one op to thread 3 in 30% of the
cycles. The queue limit is that of the INT_A and MEM queues. INT_B has the
same split on the main build and 6 against 26 entries on the edge build.
The integer register limit is 31 against 44 on the main build (40 against
41 in ``mt_starve_b32``) and 39 against 90 on the edge build. At bounds of
8 and 16 on the main build and from 16 on the edge build the weight-1
thread has its loads held and ``+exc=5`` is set.

``regs_starve_low`` writes every value from 1 up to one below the smallest
legal bound, each after a legal bound that differs from it, and then 0, 33
and 63. After each write it reads ``STARVE_BOUND``, writes ``APPLY``, and
reads ``STARVE_LIVE`` and ``ERROR``. A value below the smallest legal bound
must read back as that bound and come into force. 0, 33 and 63 must read
back as written, and their apply must complete with ``pslverr`` high, leave
``STARVE_LIVE`` unchanged and set ``RANGE``, which the test then clears.

6.2 Results
-----------

The table below gives the longest judged wait of each starvation test with
the thread that waited (``make test-top-main`` and ``make test-top-edge`` at
86c87d5).

======================  =====  ==============  ========================
Test                    Bound  Longest wait    Verdict
======================  =====  ==============  ========================
``mt_starve_b4``        4      2 (thread 1)    pass
``mt_starve_b8``        8      5 (thread 1)    pass
``mt_starve_b16``       16     8 (thread 2)    pass
``mt_starve_b32``       32     12 (thread 0)   fails, under half
``mt_starve_b2_edge``   2      3 (thread 1)    fails, wait above bound
``mt_starve_b6_edge``   6      2 (thread 1)    fails, under half
``mt_starve_b16_edge``  16     11 (thread 1)   pass
``mt_starve_b32_edge``  32     22 (thread 1)   pass
======================  =====  ==============  ========================

A thread goes first once its wait reaches the bound less the thread count,
so on the edge build the waits can reach about 14 cycles at a bound of 16
and 30 at a bound of 32, and on the main build 12 and 28. The wait is read
from ``in_ready``, which goes low only once staging holds more than a group,
so a trickle of one op a cycle shows a wait about 3 cycles late on the edge
build and 6 late on the main build. Taking the cycle before a rise of
``in_ready`` as a slot shortens each longest wait by one cycle, and
counting the cycles at a branch cap lengthens none.

In ``mt_starve_b2_edge`` thread 1 is still measured waiting 3 cycles up to
cycle 4,343. The rename groups traced inside that run of low ``in_ready``
hold ops of thread 1, so the run most likely contains cycles in which the
thread took fewer ops than staging held. ``mt_starve_b6_edge`` runs its
kernels as they are, and 5,279 of the 5,285 candidate cycles of thread 1
are left out as limit-bound, so its longest wait of 2 cycles falls under
half the bound.

In ``mt_starve_b32`` the three weight-15 threads keep every slot of a group
only for short runs after an exception. With the stimulus of the table,
8,360 of the 8,960 candidate cycles of thread 0 are left out as
limit-bound, against 15,014 of 15,385 with held loads and 5-entry queue
limits. Queue limits of 11 or 14 entries for thread 0, a trickle of one op
a cycle, exception rates of 10 to 40 per thousand ops in the other threads,
and FP programs for thread 0 or for the others all gave longest waits of 4
to 12 cycles. The engine renames 5.1 to 5.3 ops per cycle with these
programs, so the other threads fill whole groups for 16 cycles in a row
only rarely. The monitor may also see only the end of a wait. Thread 0
waits 12 cycles up to cycle 19,347, and in the 15 cycles before them its
``in_ready`` is high, after 10 cycles at or just past a limit. Any part of
a wait with ``in_ready`` high is not counted.

7 Store Runs
============

``store_runs`` holds rows of 22 stores and one load. Each row writes eight
doublewords, then eight words, halves and bytes, then five FP doublewords
and one doubleword on the stack, in runs of eight, eight and six stores.
Eight ALU ops lie between the first two runs and the load and its add
between the last two. ``mt_store_runs`` runs it on the four threads of the
main build and ``mt_store_runs_edge`` on the two of the edge build, to the
end of the program and checked against the model, and both report their
rename rate. At b6e300e the main build renamed 1.575 ops per cycle over
42,587 cycles, with the issue queues (about 26,500 cycles per thread) and
the store credits (about 10,200) as the first stall reasons. The edge build
renamed 1.347 over 24,891 cycles, held by the store credits in about 20,900
cycles per thread.

8 Deep Backward Walks
=====================

8.1 Stimulus
------------

The walk tests run ``walk_long`` on thread 0 with a front end that never
mispredicts, beside rate kernels on the other threads. Each of the twelve
loop iterations of ``walk_long`` starts with 48 nops, then has three
loads, each followed by a branch on its result, and then 110 rows of a
branch, an ALU op and a branch. The branches of the rows are ready at
rename and never taken. Thread 0 has two checkpoints. The nops let the
older branches resolve, so the first two branches on loads take both
checkpoints and every later branch of the iteration renames without one.
The tests are listed in the table below, with the limits of thread 0.

=====================  =====  ====  =====================  ============  ===================================
Test                   Build  Mode  ROB limit              Integer regs  Other threads
=====================  =====  ====  =====================  ============  ===================================
``mt_walk_long``       main   4     22 segments (176 ops)  100           kern_sort, kern_string, kern_chase
``mt_walk_deep``       main   2     38 segments (304 ops)  140           kern_sort
``mt_walk_long_edge``  edge   2     16 segments (128 ops)  80            kern_sort
=====================  =====  ====  =====================  ============  ===================================

Every load of thread 0 misses, and its refill is held. A round starts when
the oldest held load is the oldest op of the thread and the thread has
neither accepted an op nor had one on a port for 24 cycles, so it has
stopped renaming at its ROB limit. The testbench reads the renamed counter
of thread 0, releases the refill of the youngest held load and makes the
branch behind it mispredict if its packet shows no checkpoint. A branch that
shows one ends the round without a kill. Once the thread renames again, the
other held loads are released. Their branches show on their packets whether
they held the two checkpoints during the walk.

8.2 Measurement
---------------

The walk depth is the number of ops from the mispredicted branch to the
youngest op of the thread seen on a port. Every op of the rows is issued,
so this is the youngest renamed op. The kill must start at the op after the
branch, and the depth must not exceed the ROB limit.

The recovery time runs from the kill to the first of three events, each of
which comes at or after the first rename of the new path:

* a packet of an op at or after the kill point;
* ``in_ready`` of the thread rising again after the staging buffer has
  taken ops and filled;
* a read of the renamed counter that differs from the count read before
  the release. The reads follow each other every two cycles from the kill.

The recovery time is therefore an upper bound. The Safi-SMT Engine
Interface Specification fixes no walk rate. The bound assumes the rate of
design review finding R9, 300 ops in 150 cycles, and adds the three cycles
after a kill in which thread select picks nothing (section 5.14 of that
specification). A walk of ``d`` ops must therefore see its thread rename
again within ``3 + ceil(d/2)`` cycles.

While thread 0 recovers, the starvation monitor counts its cycles as
recovery up to the measured end, in place of its fixed 64 cycles after a
mispredict without a checkpoint. It also reports the longest judged rename
wait of every other thread inside these windows, which must not exceed the
bound in force (16). The other threads must rename at least one op in the
windows. A test fails when fewer rounds than ``+expect_rounds`` (6) walk at
least three quarters of the ROB limit, when no round had both checkpoints
held by older open branches, or when any retired op differs from the
reference model.

8.3 Results
-----------

The table below gives the rounds of the three tests at d82762e. Every round
walked at least three quarters of the ROB limit with both checkpoints held
by the older open branches.

=====================  ======  ===========  =================  ==============  ==============
Test                   Rounds  Depth (ops)  Recovery (cycles)  Bound (cycles)  Most cycles/op
=====================  ======  ===========  =================  ==============  ==============
``mt_walk_long``       10      163 - 170    40 - 44            85 - 88         0.265
``mt_walk_deep``       10      291 - 298    61 - 63            149 - 152       0.213
``mt_walk_long_edge``  11      115 - 122    40 - 49            61 - 64         0.408
=====================  ======  ===========  =================  ==============  ==============

After a walk of 296 ops the thread renames again 63 cycles after its kill,
against the 150 cycles for 300 ops of R9. The edge build comes closest to
its bound, with 49 cycles after a walk of 120 ops. ``in_ready`` was the first of the three events in every round
but one of ``mt_walk_deep``, where a packet came first.

The table below gives the ops that the other threads renamed per cycle in
the walk windows and from the release to the kill, and their share of the
ops renamed in the windows.

=====================  ============  ===============  =====  =============  ============
Test                   In the walks  Before the kill  Share  Judged cycles  Longest wait
=====================  ============  ===============  =====  =============  ============
``mt_walk_long``       4.07          3.47             93.5%  0              none
``mt_walk_deep``       0.83          0.80             81.0%  0              none
``mt_walk_long_edge``  2.28          1.90             92.5%  22             2
=====================  ============  ===============  =====  =============  ============

On the main build every window cycle in which another thread had ops staged
and ``in_ready`` low was held by that thread's own limits, so no wait was
judged. Each test runs in under 10 s, and all three are in the CI list.

9 Power-Up Reset in the Unit Tests
==================================

``make test-cfg`` and ``make test-freelist`` run each build again with a
power-up reset of one cycle and of two cycles, each on seeds 11 to 14. The
simulator draws every flop and testbench variable at random, and the
testbench clears its own state before the reset. The configuration test
reads every register against its reset value, completes two mode changes
and then runs its whole sequence. The free-list test drives every tag of the
rename and release lanes at random with no lane valid through the reset and
the 16 cycles after it, then runs its directed cases and 2,000 cycles of
random traffic. In the random traffic of every run, one count-read lane in
eight carries a tag that may lie past its file, as an empty rename slot can.

The table below gives the options of these runs.

=============================  ================================================
Option                         Effect
=============================  ================================================
``+reset_cycles=<n>``          power-up reset of n cycles
``+verilator+rand+reset+2``    random initial value of every variable
``+verilator+seed+<s>``        seed of the initial values, equal to ``+seed``
=============================  ================================================

The configuration checker compares a mode change with the busy flag of the
cycle before only from the second cycle after a reset, because the values
sampled at the reset edge are power-up values. The free-list property
checker compares only the count reads whose tag names a register of its
file.

10 Power-Up Reset at the Top Level
==================================

10.1 Stimulus
-------------

The Safi-SMT Engine Interface Specification, section 7, sets no minimum
length for reset, and the reset of the engine is synchronous. The power-up
reset tests therefore start every flop of the engine from a random value
and hold ``rst_n`` low from time zero for one or two rising clock edges only.
The top-level simulators are built with ``--x-initial unique``. A run with
``+verilator+rand+reset+2`` gives every variable without an initial value a
random value drawn from ``+verilator+seed``, and a run without it starts
them at zero as before. Each test uses one number as its Verilator seed and
as its testbench seed. The inputs carry random values until the first
falling edge and the random traffic of the other reset cycles after it.
The knobs are listed in the table below.

==================  ==============================================================
Knob                Effect
==================  ==============================================================
``+power_reset=N``  ``rst_n`` low from time zero for ``N`` rising clock edges
                    (at least 1), in place of the six edges of the other tests
``+random_state``   the run fails when the engine did not start from random values
``+idle=N``         every front end offers nothing for ``N`` cycles after reset
==================  ==============================================================

10.2 Checks
-----------

Every output is read one time unit after time zero, before the first clock
edge. ``in_ready`` must be low, because ``rst_n`` is. From zero values no
output bit is high, while random values set 632 to 692 of the 1,371 output
bits of the main build and 387 to 449 of the 859 of the edge build in the
runs of section 10.4. With ``+random_state`` a run with fewer than one output bit in eight high
fails, so a test run on a simulator built without ``--x-initial unique`` or
without the Verilator plusargs fails at once. The testbench counts the
rising edges with ``rst_n`` low and fails when the count differs from
``+power_reset``. With two edges, every output must be low in the cycle
between them, as in any reset cycle after the first. In the first cycle
after reset ``in_ready[0]`` must be high and ``in_ready`` of every other
thread low.

While the front ends are held by ``+idle``, no op has been given to the
engine, so ``is_valid``, ``rt_valid``, ``kill_valid``, ``trap_valid`` and
``skill_mask`` must stay low. The set-up writes of the partition and of
``MODE`` are made in that time. The programs then run to the end, and every
retired op is checked against the reference model with every bound checker
in place, as in every top-level test. Each test reports the edges and idle
cycles in a ``power_reset`` line and the output bits in a ``start_outputs``
line.

10.3 Tests
----------

The table below lists the tests, which are in ``dv/tb/tests_reset.list``
and run on both builds. Each of the letters ``a`` to ``d`` stands for one
seed and stimulus.

==============================  =====  ====================================================
Tests                           Edges  Stimulus
==============================  =====  ====================================================
``power_reset1_idle_a-d``       1      ``+idle=400``, thread 0 alone (``a``, ``b``) or
                                       every thread of the build (``c``, ``d``)
``power_reset1_traffic_a-d``    1      every thread with misses and mispredicts (``a``),
                                       backpressure and bank conflicts (``b``), exceptions
                                       and refetches (``c``), thread 0 alone (``d``)
``power_reset2_idle_a-d``       2      as ``power_reset1_idle_a-d``
``power_reset2_traffic_a-d``    2      as ``power_reset1_traffic_a-d``
==============================  =====  ====================================================

10.4 Results
------------

The seeds were chosen so that every test makes ``sf_cfg_chk`` or
``sf_busy_chk`` fire on both builds at b7e56c9, where the checkers were
written before these tests. The runs below used
``+verilator+error+limit+100000`` to see every checker that fires, and the
table gives the tests of the 16 of each build in which each checker fired.

==============================================  ==========  ==========  ===================
Checker and assertion                           Main build  Edge build  Cycle
==============================================  ==========  ==========  ===================
``sf_iq_pick_prop_chk`` ``a_pick_inputs``       14          11          time 0, before the
                                                                        first edge
``sf_cfg_chk`` ``a_mode_change_not_busy``       7           7           first after a reset
                                                                        of one edge
``sf_busy_chk`` ``a_ds_third_source_fp``        11          14          first or second
                                                                        after reset
==============================================  ==========  ==========  ===================

``a_pick_inputs`` judges the pickers of the issue queues on their power-up
values while ``rst_n`` is low and before any clock edge has reset them. It
fires on 59 of 64 seeds of a one-thread run on the main build and on 59
of 100 on the edge build. ``a_mode_change_not_busy`` fires after a reset of
one edge only, on 41 of 64 seeds of the main build and 62 of 100 of the edge
build. ``a_ref_counts`` of ``sf_freelist_prop_chk`` fired in none of these
runs. Apart from the checkers, every run retired every op as the reference
model did and passed every check of the testbench. Without
``+verilator+rand+reset+2`` a test fails the ``+random_state`` check in its
first cycle. Run without that check as well, seeds 501, 503, 504 and 516 of
``int_kernels`` pass on both builds and fire no checker.

With the checkers judged out of reset and on legal lanes only (the pick
properties of the issue queues, the mode change rule of ``sf_cfg_chk`` and
the third-source rule of ``sf_busy_chk``), all 32 tests pass at revision
7552407 with no checker firing.

10.5 Simulator Build
--------------------

``--x-initial unique`` changes nothing in a run without the Verilator
plusargs. The tests of ``dv/tb/ci_tests.list`` were run on simulators of
b7e56c9 built with and without the option, side by side on the same
machine. Every log is the same line for line apart from the source line of
``$finish`` and the wall-clock lines. The table below gives the summed
simulator CPU time of each suite.

=====  =====  =======================  ====================
Build  Tests  Without the option (s)   With the option (s)
=====  =====  =======================  ====================
main   64     671                      647
edge   57     185                      179
=====  =====  =======================  ====================

The compile took 11.4 and 11.7 CPU minutes for the main build and 6.5 and
6.4 for the edge build, without and with the option.


11 Legal Inputs for the Bound Checkers
======================================

The bound checkers are bound into every top-level test, so each must hold
for every input that the Safi-SMT Engine Interface Specification allows. The
tests of ``dv/tb/tests_checkers.list`` drive three such inputs on both
builds, and each is in the CI list. Every retired op is checked against the
reference model as in every test, and each test fails when its input was
not reached.

The table below gives the tests and the count that each must reach.

======================  =============================================  ===================================
Test                    Input                                          Reached when
======================  =============================================  ===================================
``mt_floor_walks``,     four threads (edge two), every limit and       at least 20 mispredict kills of a
``mt_floor_walks_b``    reserve at its floor, no checkpoints, a        thread counted at its ROB segment
                        fifth of the branches mispredicted             limit
``mt_rob10_walks``,     the same with ten ROB segments and one         at least 10 such kills
``mt_rob10_walks_b``    checkpoint, two threads filling their
                        segments behind loads that miss for 300 to
                        600 cycles
``zero_refill_pair``    two loads to x0 of one thread miss, and the    at least 20 pairs of refills on
                        load-store queue drives both refills in one    lanes 0 and 1 in one cycle
                        cycle, each naming register zero
``refill_long_wait``    refills held 2,500 cycles after the miss,      at least 4 holds whose cancelled
                        with the ALU ops that read the load            ALU dependents (two on the main
                        cancelled by the shadow kill                   build, one on the edge build) are
                                                                       issued again after the refill
======================  =============================================  ===================================

The segments of a thread are counted from the ROB entries of its packets on
the issue ports, so the count is a lower bound, and a thread counted at its
limit holds exactly its limit. The tests also fail when a thread is counted
above its limit. At revision b7e56c9 the thread select checker
(``a_within_allowance``), the busy checker (``a_lane_tags_distinct``) and
the replay checker (``a_reissue_within_bound``) fired on these tests. At
the current revision every test passes on both builds. In
``refill_long_wait`` the longest wait of a cancelled dependent from its
cancel to its reissue was 2,502 cycles on both builds.
