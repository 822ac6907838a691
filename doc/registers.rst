=======================================
Safi-SMT Engine Configuration Registers
=======================================

1 Register Interface
====================

The configuration registers sit on one 32-bit APB4 slave port clocked by
``clk`` and reset by ``rst_n``, the same clock and reset as the rest of the
engine. Each transfer is decoded in its setup phase and answered from
registers in its access phase, so ``pready`` is high in the first access
cycle and a transfer takes two cycles. Transfers can follow each other with
no idle cycle. A read returns the register as it stood in the setup phase,
and a write takes effect at the end of the access phase.

No transfer is accepted while ``rst_n`` is low. A transfer whose setup phase
falls in reset and whose access phase is the first cycle after reset is
decoded in that cycle and completes with one wait state. A transfer whose
setup phase is the first cycle after reset has no wait state.

A transfer completes with ``pslverr`` high, and has no other effect, in the
cases below. Each case also sets its bit in ``ERROR``, and one refused write
can set several bits.

* The address is not a register of this map, or is not word aligned. A read
  of such an address returns zero.
* A write is addressed to a read-only register.
* A write to ``MODE``, ``FENCE`` or ``APPLY`` is refused by the rules of
  sections 5 to 7.

Byte strobes are honoured. A byte whose strobe is low is not written, so it
keeps its value, and in a W1C register none of its bits is cleared. Where a
write is checked as a whole value (``MODE``, ``FENCE`` and ``APPLY``), such a
byte is taken as the value that a read would return. ``pprot`` is not
checked. Reserved bits read as zero and ignore writes.

2 Register Map
==============

The table below lists the global registers. Access is RW (read and write),
RO (read only), W1C (write one to clear) or WO (write only, reads zero).

======  ===============  ======  ==============  ===============================================
Offset  Name             Access  Reset           Content
======  ===============  ======  ==============  ===============================================
0x000   ID               RO      0x5346534D      Block identifier
0x004   VERSION          RO      see 3.1         Build of the engine
0x008   MODE             RW      1               SMT mode
0x00C   CTRL             RW      0               Stop policy
0x010   DRAIN_BOUND      RW      1024            Drain bound in cycles
0x014   STATUS           RO      0               Change in progress
0x018   ERROR            W1C     0               Sticky error bits
0x01C   IRQ_STATUS       W1C     0               Interrupt causes
0x020   IRQ_ENABLE       RW      0               Interrupt mask
0x024   THREAD_STATE     RO      0x00000001      State of each thread
0x028   APPLY            WO      0               Apply the shadow partition
0x02C   FENCE            RW      0               Fence request per port
0x030   FENCE_STATE      RO      0               Fence state and busy flag per port
0x034   REPLAY_THRESH    RW      64              Replay throttle threshold
0x038   WEIGHT           RW      see 3.9         Shadow thread weights
0x03C   STARVE_BOUND     RW      16              Shadow starvation bound
0x040   WEIGHT_LIVE      RO      see 3.9         Thread weights in force
0x044   STARVE_LIVE      RO      16              Starvation bound in force
0x048   THREAD_REQ       RO      0               Thread requests and acknowledges
0x04C   FREE_IREG        RO      see 3.11        Free integer registers
0x050   FREE_FREG        RO      see 3.11        Free FP registers
======  ===============  ======  ==============  ===============================================

The per-thread blocks below are 0x80 bytes apart, with ``t`` the thread and
``r`` the resource index of section 4. Word ``i`` of the counter block is a
counter index of section 8.

===============================  ======  ============================================
Offset                           Access  Content
===============================  ======  ============================================
0x200 + 0x80*t + 4*r             RW      Shadow limit of resource r
0x240 + 0x80*t + 4*r             RW      Shadow reserve of resource r
0x400 + 0x80*t + 4*r             RO      Limit of resource r in force
0x440 + 0x80*t + 4*r             RO      Reserve of resource r in force
0x600 + 0x80*t + 4*r             RO      Occupancy of resource r
0x800 + 0x80*t + 4*i             RO      Event counter i
===============================  ======  ============================================

Every other address is unmapped, including the blocks of threads that the
build does not have and resource indices at or above the build's count.

3 Register Fields
=================

3.1 VERSION
-----------

The fields below describe the build. The register reads 0x000A2064 in the
main build and 0x01071042 in the edge build.

======  ========  ====================================
Bits    Field     Content
======  ========  ====================================
3:0     THREADS   Hardware threads
7:4     WIDTH     Rename and retire width
15:8    CKPTS     Checkpoints
23:16   PORTS     Issue ports
24      EDGE      Set in the edge build
======  ========  ====================================

3.2 MODE, CTRL and DRAIN_BOUND
------------------------------

The fields below set the thread count and the stop policy.

=============  =====  ======  ==========================================================
Register       Bits   Field   Content
=============  =====  ======  ==========================================================
MODE           2:0    MODE    Threads allowed online: 1, 2 or 4 (1 or 2 in the edge build)
CTRL           0      FLUSH   0 drains a stopping thread first, 1 flushes it at once
DRAIN_BOUND    15:0   BOUND   Cycles a stopping thread may drain before it is flushed
=============  =====  ======  ==========================================================

A ``DRAIN_BOUND`` of zero behaves as one. A ``MODE`` write is checked on
the whole 32-bit value, so a value with reserved bits set is refused. The
completion bound of 1,500 cycles for a change holds with ``DRAIN_BOUND`` at
or below its reset value, and a larger value extends a stop in drain mode by
the excess.

3.3 STATUS
----------

The bits below show the change in progress.

======  =============  ==============================================
Bit     Field          Content
======  =============  ==============================================
0       BUSY           A mode or fence change is in progress
1       MODE_CHANGE    A mode change is in progress
2       FENCE_CHANGE   A fence change is in progress
======  =============  ==============================================

3.4 ERROR
---------

Each bit below is set by a refused transfer and stays set until software
writes a one to it.

======  ==============  =================================================================
Bit     Field           Set by
======  ==============  =================================================================
0       ADDR            An access to an unmapped or unaligned address
1       READ_ONLY       A write to a read-only register
2       MODE            A ``MODE`` write whose value the build does not support
3       BUSY            A ``MODE``, ``FENCE`` or ``APPLY`` write while a change is in progress
4       FENCE           A ``FENCE`` value that section 7 refuses
5       RESERVE_LIMIT   An apply with a shadow reserve above its shadow limit
6       RESERVE_POOL    An apply or a mode change whose reserves exceed a pool
7       FLOOR           An apply with a shadow reserve below its floor
8       LIMIT_POOL      An apply or a mode change whose limits exceed a pool
9       RANGE           An apply with a zero weight or a starvation bound outside 1 to 32
======  ==============  =================================================================

3.5 IRQ_STATUS and IRQ_ENABLE
-----------------------------

``cfg_irq`` is a level output. It is high while an enabled cause is set, and
follows the causes with a delay of one cycle. The causes are listed below.

======  ======  ==========================================================================
Bit     Field   Content
======  ======  ==========================================================================
0       DONE    A change completed or an apply was accepted. W1C.
1       ERROR   Any bit of ``ERROR`` is set. Read only, cleared through ``ERROR``.
======  ======  ==========================================================================

``IRQ_ENABLE`` has the same layout, and a one lets the cause raise
``cfg_irq``.

3.6 THREAD_STATE
----------------

Bits ``4*t+2:4*t`` hold the state of thread ``t`` with the encoding below.

=====  ===========
Value  State
=====  ===========
0      OFFLINE
1      ACTIVE
2      STOPPING
3      PARKED
4      RELEASING
=====  ===========

3.7 APPLY
---------

Writing a one to bit 0 applies the shadow partition as section 4 describes.
A write with bit 0 clear has no effect.

3.8 FENCE and FENCE_STATE
-------------------------

Bit ``p`` of ``FENCE`` requests a fence of port ``p``. In ``FENCE_STATE``,
bit ``p`` is set when port ``p`` is fenced and has nothing in flight, and bit
``16+p`` is the port's busy flag as the issue queues report it, registered
once. Bits of ``FENCE`` above the build's ports are reserved and never cause
a refusal.

3.9 WEIGHT, STARVE_BOUND and REPLAY_THRESH
------------------------------------------

Bits ``4*t+3:4*t`` of ``WEIGHT`` hold the weight of thread ``t``, and every
weight resets to 1 (0x00001111 in the main build, 0x00000011 in the edge
build). ``STARVE_BOUND`` bits 5:0 hold the starvation bound in cycles.
Both are shadow registers, and ``WEIGHT_LIVE`` and ``STARVE_LIVE`` show the
values in force.

A larger weight gives a thread a larger share of the rename slots. Thread
select puts thread ``i`` ahead of thread ``j`` when the in-flight count of
``i`` times the weight of ``j`` is below the in-flight count of ``j`` times
the weight of ``i``. Ties go round robin, and a thread that has waited past
the starvation bound goes ahead of every other. ``REPLAY_THRESH`` bits 7:0 hold the replay count per window
above which the replay throttle acts on a thread. It takes effect at once.

A ready thread goes without a rename slot for at most ``STARVE_LIVE``
counted cycles in a row. The Safi-SMT Engine Interface Specification,
section 5.1, defines a ready thread and the cycles counted. The smallest
legal bound is the thread count of the build (4 on the main build, 2 on
the edge build), because every thread may fill a whole group in turn. A
write of a value from 1 up to one below the thread count stores the thread
count in ``STARVE_BOUND``, and a read returns the stored value. A write of 0
or of a value above 32 is stored as written, and the next apply is refused
with ``RANGE``.

3.10 THREAD_REQ
---------------

The bits below show the control-unit requests, as registered at the input,
and the acknowledges.

=========  ============  =============================================
Bits       Field         Content
=========  ============  =============================================
t          PARK          ``park_req`` of thread t
8+t        PARK_ACK      ``park_ack`` of thread t
16+t       OFFLINE       ``offline_req`` of thread t
24+t       OFFLINE_ACK   ``offline_ack`` of thread t
=========  ============  =============================================

3.11 FREE_IREG and FREE_FREG
----------------------------

Bits 9:0 of ``FREE_IREG`` and ``FREE_FREG`` hold the number of registers in
the integer and FP free lists, as ``sf_freelist`` registers it for the
allowances, and the other bits read zero. Register 0 of each file is never
free and never counted. After reset every alias table maps to register 0,
so the registers read 287 and 223 in the main build and 191 and 159 in the
edge build. A read while ops are in flight is a sample. The Safi-SMT Engine
Interface Specification, section 5.15, gives when a read is exact and what
it must equal once every thread is drained.

4 Partitions
============

Each thread has a limit and a reserve for every counted resource. Both are
10-bit values in bits 9:0 of their registers. The values in force drive the
allowances of thread select. Software writes the shadow registers, which
change nothing by themselves, and then writes ``APPLY``. An apply that passes
its checks copies every shadow limit, reserve, weight and the starvation
bound into force at the end of the access phase of the write, so a read
whose setup phase follows returns them, and sets ``IRQ_STATUS.DONE``.

The table below gives the resource indices, their pools and their reset
values. Limits reset to the pool and reserves to the floor, so mode 1 runs
thread 0 at full size and every thread has valid floors in every mode.

=====  =============  ==========  ==========  =====
Index  Resource       Main pool   Edge pool   Floor
=====  =============  ==========  ==========  =====
0      ROB segments   40          24          2
1      Integer regs   163         129         6
2      FP regs        95          95          6
3      Checkpoints    32          16          0
4      Load credits   48          32          1
5      Store credits  32          24          1
6      INT_A queue    32          24          1
7      INT_B queue    32          32          1
8      MEM queue      32          24          1
9      STD queue      16          none        1
9      FP queue       none        16          1
10     FP queue       32          none        1
=====  =============  ==========  ==========  =====

The register pools are the speculative pools with every thread online,
that is the registers of the file less register 0 and less the 31 integer
or 32 FP registers that the committed table of each thread can hold at its
largest. An apply is refused, and nothing changes, when any rule below fails. The active
threads are those below the current ``MODE``, whatever their state.

* A shadow reserve is above the shadow limit of the same thread and resource
  (RESERVE_LIMIT).
* A shadow reserve is below its floor (FLOOR).
* The shadow reserves of the active threads sum past a pool (RESERVE_POOL).
* The shadow limits of the active threads sum past a pool, or any one shadow
  limit is above its pool (LIMIT_POOL).
* A shadow weight is zero, or the shadow starvation bound is zero or above 32
  (RANGE).

The limit rule means that in modes 2 and 4 an apply passes only with limits
that share the pools, and it sets the order of a mode raise (section 6). The
occupancy registers show the per-thread counts that the allocating units
report, registered once in ``sf_dispatch``. The integer and FP occupancy
leave out the committed registers of the thread, and the Safi-SMT Engine
Interface Specification, section 5.15, gives what they count and when a
read is exact. A thread with no op in flight holds none of any
resource, except that it can keep the ROB segment in which its last retired
op lay, because a segment returns to the pool only when retire leaves it.

5 Thread Control
================

Only this unit moves a thread between states, and every thread runs its own
sequence, so a change never alters a thread that it does not name. A thread
wants to be online when its index is below ``MODE`` and its ``offline_req``
is low. ``park_req`` and ``offline_req`` are registered at the input, so a
thread changes state in the second cycle after the one in which a new
request level is first sampled. A ``MODE`` write acts in the same way, in
the second cycle after its access phase.

The sequence is as follows.

* An OFFLINE thread that wants to be online waits for room, which is there
  in the cycle after one in which the occupancy of every thread is at or
  below its limit in force for every resource. It then spends one cycle in
  OFFLINE with ``ctl.init`` high and becomes PARKED if ``park_req`` is high,
  ACTIVE otherwise. A thread brought online under a park request therefore
  never has an ACTIVE cycle before it parks. At reset thread 0 is ACTIVE
  with no init pulse and the other threads are OFFLINE.
* An ACTIVE thread that no longer wants to be online, or whose ``park_req``
  is high, enters STOPPING and takes no new ops.
* In drain mode (``CTRL.FLUSH`` clear) a stopping thread raises
  ``thr.flush_req`` in the cycle after a cycle in which ``thr.idle`` is high,
  and at the latest ``DRAIN_BOUND`` cycles after its first STOPPING cycle.
  In flush mode the first STOPPING cycle already raises it. The stop always
  ends with this flush.
* ``thr.flush_req`` stays high up to and including the cycle in which
  ``thr.flush_ack`` is high. ``thr.flush_report`` is high with it when the
  thread wanted to stay online as the flush began, so that the trap report
  of a park names the resume point.
* After the flush the thread waits for ``thr.idle``. In the cycle after, it
  becomes RELEASING if it no longer wants to be online, PARKED if
  ``park_req`` is high, and ACTIVE otherwise.
* A PARKED thread becomes ACTIVE in the cycle after ``park_req`` drops, and
  RELEASING if it no longer wants to be online.
* A RELEASING thread holds ``thr.release_req`` high up to and including the
  cycle in which ``thr.release_done`` is high, then becomes OFFLINE.

``park_ack`` is high in every PARKED cycle. ``offline_ack`` is high in the
cycle after each cycle in which the thread is OFFLINE, outside its init
pulse, with its registered ``offline_req`` high. A thread that is offline
because of the mode alone therefore has no ``offline_ack``.

The limits of the threads that a mode allows fit the pools (section 6), so
a thread that comes online finds at least its limit, and so its reserve, of
every resource free. A thread that holds more than a limit that an apply has
lowered keeps the other threads offline until it has retired the excess.

6 Mode Changes
==============

One change started through APB is in progress at a time. A change is a
``MODE`` write, a ``FENCE`` write or an apply. A ``MODE``, ``FENCE`` or
``APPLY`` write while ``STATUS.BUSY`` is set is refused with the BUSY error.
An ``APPLY`` write with bit 0 clear is never refused.
An apply completes at once and never sets ``STATUS.BUSY``.

A ``MODE`` write is refused with the MODE error when the value is not a
supported mode. It is refused with the RESERVE_POOL error when the reserves
in force of the threads that the new mode allows sum past a pool, and with
the LIMIT_POOL error when their limits in force do. One write can set both
bits.

Limits reset to the whole pool, so after reset a ``MODE`` write that raises
the mode is refused with the LIMIT_POOL error. Before a raise, software must
bring the limits in force of every thread that the new mode allows within
the pools, in the order below.

1. Write shadow limits whose sum over the threads of the new mode fits each
   pool.
2. Write ``APPLY`` in the current mode and check that it passes.
3. Write ``MODE``.

A ``MODE`` write that passes its checks changes ``MODE`` at the end of the
access phase and sets ``STATUS.MODE_CHANGE``. The change completes when every
thread is settled: ACTIVE and wanting to be online with ``park_req`` low,
PARKED and wanting to be online with ``park_req`` high, or OFFLINE and not
wanting to be online. In the cycle after, ``STATUS.MODE_CHANGE`` clears and
``IRQ_STATUS.DONE`` is set.
Requests from the control unit that keep a thread unsettled keep the change
in progress.

7 Port Fencing
==============

A ``FENCE`` value is refused with the FENCE error when it fences a port that
has no sibling, a port whose sibling lacks one of its op classes, or both
ports of a sibling pair. The ports that can be fenced are listed below.

======  ==================  ===============
Build   Ports               FENCE bits
======  ==================  ===============
Main    ALU2, ALU3, LD1,    0x12C
        FP0
Edge    ALU1, ALU2, LD1     0x016
======  ==================  ===============

An accepted write changes ``ctl.fence`` at the end of its access phase and
sets ``STATUS.FENCE_CHANGE``. A fenced port sends no packet from the second
cycle after the access phase of the write. From the fourth cycle after the
write, the
change completes in the first cycle in which no fenced port shows its busy
flag in ``FENCE_STATE``. In the cycle after, ``STATUS.FENCE_CHANGE`` clears
and ``IRQ_STATUS.DONE`` is set. A write that only clears fences completes in
the same way.

8 Event Counters
================

Each thread has the 32-bit counters below, which wrap and are cleared only
by reset. An event in cycle ``c`` is included in a read whose setup phase is
in cycle ``c+2`` or later.

==========  =======================================================
Index       Counts
==========  =======================================================
0           Ops renamed
1           Ops retired
2           Ops replayed
3           Branches that found no checkpoint
16+s        Cycles with stall reason s, for s from 1 to 12
==========  =======================================================

The stall reasons are numbered as follows: 1 no ops staged, 2 ROB, 3
integer registers, 4 FP registers, 5 issue queue, 6 load credits, 7 store
credits, 8 serialization, 9 recovery, 11 slots, 12 thread state. Index 10
is reserved and reads zero. Other indices are unmapped.

A thread counts at most one stall reason per cycle, by the first rule below
that applies:

* a thread that is not ACTIVE and has ops staged counts reason 12;
* a thread that is held for recovery or killed counts reason 9;
* a thread with nothing staged counts reason 1, whatever its state;
* a thread that took every op it had staged counts nothing;
* otherwise the reason is that of the first staged op not taken: the check
  that ended the thread's fit, the resource of the shared room that cut it
  at the pick, or reason 11 where the threads ranked ahead of it left too
  little room; a thread that could take slots but was given no rank, or
  whose fit was not kept, counts reason 11, and reason 9 in the two cycles
  after its kill or hold.

The checks of one op are made in the order below, and the first that fails
gives the reason. A group takes at most four inserts into each issue queue,
and the STD queue counts its inserts apart from MEM. An op whose queue entry
would be the fifth insert of its thread's fit into that queue fails the
issue queue check, whatever room the queue has.

=====  ======  ===================  ==============================================
Order  Reason  Name                 The op fails when
=====  ======  ===================  ==============================================
1      8       serialization        it is serializing and not alone with nothing
                                    in flight, or it follows a serializing op
2      11      slots                the group has no slot, lane or checkpoint
                                    left, or it is a second branch of the
                                    thread without a checkpoint in the group
3      2       ROB                  the thread's ROB room is used up
4      3       integer registers    it writes an integer register beyond the room
5      4       FP registers         it writes an FP register beyond the room
6      5       issue queue          one of its queue entries is beyond the room
7      6       load credits         it needs a load credit beyond the room
8      7       store credits        it needs a store credit beyond the room
=====  ======  ===================  ==============================================
