=====================================
Safi-SMT Reconfiguration Model
=====================================

1 Design
========

The reconfiguration handshake is checked in Murphi as a set of messages
between the configuration unit, the reorder buffer with its walker, the
control unit and software. The model (``model/reconfig.m``) follows the
thread sequence of the Safi-SMT Engine Configuration Registers (section 5)
and the protocol of the Safi-SMT Engine Interface Specification (section
5.12). It is not a model of the RTL. Every rule fires in any order, so each
message can arrive at any point of the other sequences. ``make model``
translates it with rumur, compiles the verifier with ``-O2 -mcx16`` into
``build/model`` and fails on any error or on a run longer than five minutes.

Two threads share four physical registers besides p0, one fenceable port
and its divider. Each thread loops over two ops that write its one
architectural register. Thread 1 has a limit of one register. Thread 0 has a
limit of one, or of the whole speculative pool of two after an apply in
mode 1, so it can hold both ops in flight. Op 1 of
thread 1 is a divide, which issues on the fenceable port while the port is
open and on its sibling otherwise. This is the smallest size at which a
stop meets ops in flight and a divide on a port being fenced, and at which
a thread that comes online competes for registers with one that ran alone.

The messages are modelled as the levels of the specification:

* the control unit sets and clears ``park_req`` of both threads,
  ``offline_req`` of thread 1 and ``irq_req`` of thread 0 at any time,
  including before the acknowledge;
* the configuration unit raises ``flush_req`` with its report flag and
  ``release_req``, and the reorder buffer answers with ``flush_ack`` and
  ``release_done``, each of which is checked against the state that waits
  for it;
* software writes ``MODE`` (1 or 2), ``FENCE`` (port open or fenced) and
  thread 0's limit through ``APPLY``. A write while a change is in progress
  is refused and changes nothing, and so is a ``MODE`` write or an apply
  after which the limits in force of the threads below the mode sum past the
  pool;
* the walker frees the registers of killed ops and releases the committed
  register of a thread going offline, one at a time, for either thread.

Registers are counted by owner and state (free, speculative, being walked,
committed), so a release of a register that is not held, or a leak, breaks
the count. The run explores 1,233,432 states in 133 to 191 seconds with two
verifier threads on a loaded machine (``make model``).

2 Properties
============

The model checks the properties below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - How it is checked
   * - Every register is free, speculative, walked or committed, once
     - Invariant on the counts of every owner. A release below zero is an
       error of the range check.
   * - A parked thread keeps its committed registers
     - Only the release of a RELEASING thread lowers its committed count,
       and a PARKED thread has no op in flight.
   * - An offline thread holds no register
     - Invariant on OFFLINE and the init pulse.
   * - A running thread under its reserve finds a free register
     - Invariant that the free list holds at least the unmet reserves of
       every active or stopping thread.
   * - No op is lost or run twice
     - Every kill starts at the next op to retire, every retire is the next
       op in program order, and the front end resumes from the kill point.
   * - A message that a state does not expect is an error
     - ``flush_ack`` outside a flush, ``release_done`` outside RELEASING, a
       retire of a thread that is not running, a writeback of a killed
       divide that was not on its port.
   * - No change alters a thread that it does not name
     - Each thread moves only on its own requests and on the mode when its
       index is at or above it. The kill of a stop names only its thread,
       and a fence or mode change never kills.
   * - Every change completes, and every thread settles
     - A rumur ``liveness`` property: from every reachable state a state
       with no change in progress and both threads settled can be reached.
   * - No deadlock, and a running thread renames again
     - A second ``liveness`` property: from every state an active thread
       can reach a state with an op in flight.

3 Scope
=======

3.1 Left Out
------------

The model leaves out the parts below to keep the run under five minutes.

* Mode 4, more threads, and sequence numbers beyond the two-op loop.
* Register identities, which are counted instead, and more than one
  architectural register per thread.
* The partition registers other than thread 0's register limit. Reserves
  stay at the floor, so the reserve refusals of an apply and of a ``MODE``
  write are not covered here.
* Timing: the registered request levels, the drain bound count, the
  1,500-cycle bound, the six-a-cycle release rate and the walker turn that
  gives a pending offline release at least one cycle in four. Every order
  of walks and releases is explored, so the turn only narrows what the
  model already checks. Flush policy is covered by the drain bound running
  out in any stopping cycle, including the first.
* ``offline_req`` of thread 0, ``irq_req`` of thread 1, exceptions on thread
  1 and on divides, and mispredictions, whose kills have the same shape as
  an exception kill.
* Refused ``FENCE`` values and every APB error path.

3.2 Decided
-----------

The rules below were not fixed by the specification and were decided while
the model was written. Section 5.12 of the interface specification states
them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Subject
     - Rule
   * - Interrupt of a stopped thread
     - An interrupt is taken only while the thread is ACTIVE. A request on a
       thread that is stopping, parked, releasing or offline waits, with
       ``irq_ack`` low, until the thread is active again.
   * - Park without a park report
     - A stop whose flush began for offline gives no park trap report. If
       ``offline_req`` falls during that flush while ``park_req`` is high,
       the thread parks, and its resume point is the ``kill_seq`` of the
       flush.
   * - Park report without a park
     - A park flush gives its trap report even if ``park_req`` falls during
       the stop. The thread then returns to ACTIVE and resumes from the
       named op.
   * - Rename against the free list
     - Rename waits for a free register even when its allowance grants
       one.
   * - Coming online over a lowered limit
     - A thread that a ``MODE`` write or a falling ``offline_req`` brings
       online stays OFFLINE, and a mode change stays in progress, until no
       thread holds more of a resource than its limit in force, as in the
       counterexample of section 4.
   * - Killed divide and a fence
     - A killed divide holds its divider and port busy until its latency
       runs out, and a fence of that port completes only after it.

4 Counterexamples
=================

The first runs of the model found the two cases below. Each is now a rule of
the specification and a top-level test in ``dv/tb/tests_reconfig.list``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Property broken
     - Counterexample
     - Test
   * - A parked thread resumes from its park report
     - Thread 1 is asked offline and flushed without a report. Its
       ``offline_req`` falls during the flush while ``park_req`` is high,
       and it parks with no park trap report.
     - ``reconf_offline_to_park``
   * - An allowance never exceeds the free list
     - In mode 1, thread 0 holds the whole speculative pool and a committed
       register. ``MODE`` becomes 2, and thread 1 comes online and commits
       one register. Its reserve is unmet, so its allowance grants a
       register, and the free list is empty.
     - ``reconf_mode_pool``

The model runs with the resolutions of both. In the second case thread 1
now waits OFFLINE until thread 0 is back within its limit, and the liveness
properties show that the wait always ends. Without that rule the invariant
on unmet reserves fails after about 75,000 states. At the main build's
sizes the same case arises when thread 0 holds 163 integer registers in
flight at a switch from mode 1 to mode 4, and the other three threads
commit 93 registers between them before thread 0 retires.

5 Top-Level Tests
=================

The testbench class ``sf_tb_reconfig`` drives the thread control ports and
the configuration registers under traffic of every thread. It is selected
with ``+reconfig=<scenario>``, and the tests are the lines of
``dv/tb/tests_reconfig.list``, run by ``make test-top-main`` and
``make test-top-edge``. The table below lists the scenarios.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Scenario
     - Stimulus
   * - ``mode``
     - Modes 4, 2, 1 and back (edge: 2, 1, 2). Thread 0's limits and
       integer reserve are raised in mode 1, a ``MODE`` write that the
       reserves and limits in force refuse follows, and the limits are
       lowered again before the mode is raised.
   * - ``mode_pool``
     - Thread 0 runs alone at the whole pool behind slow misses. Its limits
       are lowered and the mode is raised at once, the case of section 4.
   * - ``park``
     - Park and unpark of every thread but 0 in turn, in drain and flush
       policy, 300 cycles parked.
   * - ``offline_drain``, ``offline_flush``, ``offline_bound``
     - Offline and online of every thread but 0 in turn, drained, flushed,
       and with a drain bound of 8 cycles against misses of 60 to 120
       cycles. In ``reconf_off_walk`` and ``reconf_off_walk_drain`` the
       other threads mispredict every branch with a checkpoint limit of
       zero, so the walker is kept busy with their backward walks. Each
       offline request is raised in the cycle that a branch of another
       thread resolves mispredicted (``+walk_aim``), so that its kill falls
       two cycles into the stop, and the test fails if fewer than 15 of
       their mispredict kills fall within the stops or a stop meets none.
       The kills that come after the flush kill of the stopping thread and
       before its ``offline_ack`` meet the release of its committed
       registers. They are counted, and the test fails if there is none.
   * - ``offline_div``, ``offline_fdiv``
     - The offline request is raised in the cycle an integer or FP divide of
       the thread is on its port.
   * - ``offline_park``
     - Offline and park requested together, with ``offline_req`` dropped 1
       to 8 cycles later in both stop modes, the case of section 4. A stop
       whose flush kill gives no park report and that ends PARKED without
       passing OFFLINE had the drop land in its flush, and the test fails
       if no stop did. The testbench follows the state the engine reports
       (``THREAD_STATE`` and ``offline_ack``). A
       thread that reached OFFLINE before the request dropped comes back
       PARKED with its numbering restarted, and its program and model
       restart with it; a thread that parked with its registers resumes
       from its kill.
   * - ``fence``
     - Fence and unfence of every port with a sibling, 400 cycles fenced,
       then the refused values (a port with no sibling, both ports of a
       pair, a port whose sibling lacks its classes).
   * - ``apply``
     - A lowered ROB limit for thread 0 with its occupancy sampled, a raised
       limit and reserve, then every refusal of an apply.
   * - ``irq``
     - Six interrupt requests on thread 1 while the other threads run.
   * - ``mix``
     - Mode switches between 4 and 2 while mispredicts and exceptions are
       planted on every thread.
   * - ``busy``
     - ``FENCE``, ``APPLY`` and ``MODE`` writes during a mode change, then a
       reset in the middle of another mode change.
   * - ``pool``
     - Thread 3 (edge: 1) parked for 3,000 cycles while the others run with
       integer limits that sum to the pool.
   * - ``control``
     - No change at all, with the windows of the ``irq`` scenario.

The park and offline scenarios take ``+rounds=<n>`` for more rounds than
there are threads to stop, and the ``mix`` scenario for more mode switches
than its 16 (edge: 32).

Every scenario checks the items below in every cycle:

* the reference model explains every kill, every trap report and every
  retired op of every thread, so a thread that a change does not name
  takes no kill, loses no op and retires its program exactly;
* a stop ends with exactly one flush kill at the next op to retire, with
  a park trap report for a park, and that kill also covers a younger
  mispredict of the thread whose own kill is still due;
* ``park_ack`` and ``offline_ack`` are never high together with ``in_ready``
  of their thread, and no acknowledge is high without its request;
* every change completes within 1,500 cycles of its request;
* a thread that a change brings online is offered ops, and counted by the
  watchdog and the rename-wait monitor, only from its first cycle with
  ``in_ready`` high, because it stays offline while another thread holds
  more than its limit;
* the occupancy registers of a thread that went offline read zero, and the
  model counts the thread's committed registers that other threads take
  afterwards (``taken_by_others`` in the MEASURE lines).

6 Throughput of Unnamed Threads
===============================

Threads that a change does not name must keep at least 80% of their prior
throughput. The testbench counts the ops that such threads have accepted
over two equal windows, one before the request and one from it, and sums
them over the threads. A window is as long as the change and at least the
share window, 4,096 cycles in the share tests and 512 elsewhere. A thread is
left out of a window if a change named it within the window before, or if
it came back online within the two windows before, because it then runs the
set-up code of its program again. With ``+share_check`` a summed share under
80% fails the test, and so does a kind of change that had an unnamed running
thread but gave no window. The rule and the control figures that chose it
are given in the Safi-SMT Engine Test Plan, section 3.

The short test programs and the ``kern_`` programs change pace from phase
to phase, so on them the share varies by up to 15% to 28% with no change at
all (``reconf_control`` and ``reconf_share_control``). Four ``kern_``
programs together also ask for more than the engine renames, so a thread
that comes back from park or offline takes its slots from the others, and
they keep 76% to 78% (``reconf_share_park``, ``reconf_share_offline``). A
fence keeps 56% on them (``reconf_share_fence``). These figures, and the
table below, were measured with the former rule, single threads in
1,024-cycle windows. The figures under the current rule are given in the
Safi-SMT Engine Test Plan, section 3.3. The figures below come from
``reconf_steady_*``, in which every
thread runs ``kern_crc``, a nibble-table CRC in which each step waits on the
table load of the one before. The loop runs at about 0.8 ops a cycle per
thread, the same in every pass, and leaves most of the engine idle. These
tests space their changes by at least a window, so a window before a
request holds no earlier change.

The control test ``reconf_steady_control`` places 16 pairs of windows at
the times of the interrupt scenario with no change at all. Its spread is
the noise floor of the measure, well inside the 20% margin.

The table below lists the smallest and largest share over all windows and
unnamed threads of each test, from ``make test-top-main`` and
``make test-top-edge`` with ``TOP_FILTER='^reconf_steady_'``.

.. list-table::
   :header-rows: 1
   :widths: 26 22 13 13 26

   * - Test
     - Change
     - Main (%)
     - Edge (%)
     - Result
   * - ``reconf_steady_control``
     - none
     - 96.7 to 103.7
     - 95.8 to 103.0
     - noise floor
   * - ``reconf_steady_irq``
     - interrupt
     - 95.7 to 103.3
     - 96.2 to 101.4
     - pass
   * - ``reconf_steady_apply``
     - apply
     - 98.6 to 102.2
     - 96.2 to 105.9
     - pass
   * - ``reconf_steady_off_drain``
     - offline, drain
     - 95.2 to 105.2
     - 93.9 to 108.2
     - pass
   * - ``reconf_steady_off_flush``
     - offline, flush
     - 96.0 to 106.6
     - 94.4 to 110.1
     - pass
   * - ``reconf_steady_park``
     - park
     - 91.7 to 108.9
     - 89.3 to 112.0
     - pass
   * - ``reconf_steady_mode``
     - mode
     - 94.8 to 111.9
     - 100.0 to 110.1
     - pass
   * - ``reconf_steady_fence``
     - fence
     - 79.0 to 126.6
     - 96.4 to 104.3
     - fails on main

On the main build a fence of ALU port 2 or 3 sends the queued and new ops
of the pair to the sibling port. The four ALU ports each carry about 0.8
packets a cycle of this load, so the sibling cannot take both shares and
the threads keep 79% to 82%. The test stops at its first failing window,
so the fences of ports 5 and 8 are not measured on the main build. The
shares above 100% are those of changes
that take a thread away, and the lowest of the passing tests are those of
a thread coming back from park or offline.

7 Change Completion
===================

Every change must complete within 1,500 cycles of its request, and the
testbench fails a test on the first change that does not. A change is timed
from the cycle of its request to the cycle of its acknowledge, or for
``MODE``, ``FENCE`` and ``APPLY`` writes to the access phase of the
``STATUS`` read that finds it complete. The table below lists the longest
completion of each kind over every ``reconf_`` test, from
``make test-top-main`` and ``make test-top-edge`` with
``TOP_FILTER='^reconf_'``.

.. list-table::
   :header-rows: 1
   :widths: 20 14 26 14 26

   * - Change
     - Main (cycles)
     - Main test
     - Edge (cycles)
     - Edge test
   * - Offline
     - 376
     - ``reconf_off_div``
     - 73
     - ``reconf_off_fdiv``
   * - Mode
     - 251
     - ``reconf_mode_pool``
     - 95
     - ``reconf_mode_pool``
   * - Park
     - 41
     - ``reconf_steady_park``
     - 45
     - ``reconf_steady_park``
   * - Apply
     - 25
     - ``reconf_mode``
     - 23
     - ``reconf_mode``
   * - Fence
     - 11
     - ``reconf_fence``
     - 11
     - ``reconf_steady_fence``
   * - Interrupt
     - 3
     - ``reconf_irq``
     - 2
     - ``reconf_irq``
   * - Online, unpark, unfence
     - 7
     - ``reconf_fence``
     - 7
     - ``reconf_fence``

The longest offline stop drains a thread with an integer divide in flight.
The longest mode change is the one of section 4, in which threads 1 to 3
stay offline until thread 0 has retired the registers it holds above its
lowered limits.
