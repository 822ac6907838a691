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
architectural register. Thread 0 can hold both ops in flight, so it can
take the whole speculative pool of two, and thread 1 holds one. Op 1 of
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
* software writes ``MODE`` (1 or 2) and ``FENCE`` (port open or fenced), and
  a write while a change is in progress is refused, which changes nothing;
* the walker frees the registers of killed ops and releases the committed
  register of a thread going offline, one at a time, for either thread.

Registers are counted by owner and state (free, speculative, being walked,
committed), so a release of a register that is not held, or a leak, breaks
the count. The run explores 2,174,832 states in about 160 seconds with two
verifier threads.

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
* ``APPLY`` and the partition registers. Limits stay at the pool and
  reserves at the floor, so the refusals of an apply and the RESERVE_POOL
  refusal of a ``MODE`` write are not covered here.
* Timing: the registered request levels, the drain bound count, the
  1,500-cycle bound and the six-a-cycle release rate. Flush policy is
  covered by the drain bound running out in any stopping cycle, including
  the first.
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
       one, as in the counterexample of section 4.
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

The model runs with the resolutions of both: the second case becomes a
stall of rename until thread 0 retires, and the liveness properties show
that it always ends. At the main build's sizes the same case arises when
thread 0 holds 163 integer registers in flight at a switch from mode 1 to
mode 4, and the other three threads commit 93 registers between them before
thread 0 retires.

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
     - Park and unpark of every thread but 0, in drain and flush policy,
       300 cycles parked.
   * - ``offline_drain``, ``offline_flush``, ``offline_bound``
     - Offline and online of every thread but 0, drained, flushed, and with
       a drain bound of 8 cycles against misses of 60 to 120 cycles.
   * - ``offline_div``, ``offline_fdiv``
     - The offline request is raised in the cycle an integer or FP divide of
       the thread is on its port.
   * - ``offline_park``
     - Offline and park requested together, with ``offline_req`` dropped 3
       to 6 cycles later, the case of section 4.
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

Every scenario checks the items below in every cycle:

* the reference model explains every kill, every trap report and every
  retired op of every thread, so a thread that a change does not name
  takes no kill, loses no op and retires its program exactly;
* a stop ends with exactly one flush kill at the next op to retire, with
  a park trap report for a park;
* ``park_ack`` and ``offline_ack`` are never high together with ``in_ready``
  of their thread, and no acknowledge is high without its request;
* every change completes within 1,500 cycles of its request;
* the occupancy registers of a thread that went offline read zero, and the
  model counts the thread's committed registers that other threads take
  afterwards (``taken_by_others`` in the MEASURE lines).

The throughput of the threads that a change leaves alone is measured over
equal windows before and after the request, each at least as long as the
change. The short test programs change pace from one window to the next,
and the ``control`` scenario (test ``reconf_control``, ``make test-top-main``)
shows shares down to 65% with no change at all,
so on them the share is reported only. The ``reconf_share_*`` tests run
steady kernels with windows of 1,024 cycles and fail below 80%.
