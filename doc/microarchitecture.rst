=====================================
Safi-SMT Engine Microarchitecture
=====================================

1 Pipeline
==========

The engine is one clock domain with one synchronous active-low reset. A group
picked by thread select in cycle ``c`` is in RN1 in ``c+1``, in RN2 in
``c+2`` and in DS in ``c+3``. An op selected for issue in cycle ``S`` leaves
on its port in ``S+1``. Retire takes RT1 and RT2.

The table below gives the stage register that holds each group and the unit
that drives it.

===========  ====================  =============================================
Stage        Held in               Interface
===========  ====================  =============================================
IN           ``sf_thread_sel``     staging buffers, ``in_ready`` per thread
TS to RN1    ``sf_thread_sel``     ``sf_ts_if`` (valid during RN1)
RN1 to RN2   ``sf_rat``            internal, ``sf_ckpt_if.rn2_*`` from sf_ckpt
RN2 to DS    ``sf_rat``            ``sf_rn_if`` (valid during DS)
DS           ``sf_dispatch``       ``sf_rob_ds_if``, ``sf_iq_ds_if``,
                                   ``sf_busy_ds_if``
SEL to IS    ``sf_iq``             ``sf_sched_if.iss_*`` (the issue ports)
RT1, RT2     ``sf_rob``            ``sf_release_if``, retire report
===========  ====================  =============================================

2 Unit Contracts
================

2.1 Kill Bus
------------

``sf_rob`` drives ``sf_kill_if`` from a register. In a cycle where
``valid[t]`` is set, every op of thread ``t`` whose sequence number is at or
after ``seq[t]`` is killed, and the helper ``hits(tid, seq)`` tells a unit
whether one of its ops is hit. Each stage register drops a killed op as it
would advance it:

* a killed op in staging, TS, RN1 or RN2 is dropped before it pops a
  register, writes an alias table or takes a checkpoint, and its takes are
  given back through the lagging-take accounting of section 2.3;
* a killed op in DS is written into the reorder buffer, which records it as
  killed, and is not written into an issue queue or the busy table;
* a killed issue-queue entry is freed in the kill cycle.

A kill and any other event for the same op in one cycle resolve in favour of
the kill.

2.2 Staging and Sequence Numbers
--------------------------------

Each thread has a staging buffer of ``2*WIDTH`` entries. ``in_ready[t]`` is
set from registered state only: staging has room for ``WIDTH`` ops, the
thread is ``ACTIVE`` and its kill bit is clear. Sequence numbers are given at
the staging write, consecutively per thread. After a kill of thread ``t`` at
sequence ``k``, the next op accepted for ``t`` gets ``k``. A thread that
comes online (``sf_ctl_if.init``) restarts at zero.

2.3 Allowances
--------------

``sf_dispatch`` computes, per thread and resource, the allowance from
registered counts (``sf_regcnt_if`` for registers, ``sf_ckpt_if`` for
checkpoints, ``sf_rob_ds_if`` for segments, ``sf_iq_ds_if`` for queue
entries, its own credit pools) and registers it into ``sf_allow_if``. The
counts include every group that has left RN2. Thread select subtracts the
exact takes of each thread in the groups that the registered counts do not
include yet (those in RN1, RN2 and DS), so that no pool is over-committed and
no guard band is applied to a thread's own reserve.

2.4 Rename and Free Lists
-------------------------

``sf_freelist`` presents ``int_head`` and ``fp_head`` for the group in RN2,
after the pops of earlier cycles. In RN2, ``sf_rat`` raises ``alloc_valid``
for each slot that takes a new register, and slot ``i`` takes the head
numbered by the allocations of the same file in slots below ``i``. The count
of each allocated register is set to one. ``inc_valid`` adds one to the count
of an eliminated move's source register. It is driven from a register in DS,
one cycle after the move's RN2, so that the kill and the allocation ranks of
RN2 stay off the path into the free list. It stays asserted for a move that
is killed in DS, because the walker releases that mapping like any other.
``rc_count`` reads counts as they stand after all earlier cycles, which lack
the increments of the group in DS, so the elimination check adds the
increments of the same group and of the group in DS. The later increment
costs no rename slot and no recovery cycle. Releases from ``sf_release_if``
subtract one.
Every change to one register in one cycle is merged into one update, and a
register whose count reaches zero is pushed in the next cycle.

``sf_regcnt_if.int_occ`` counts the registers allocated by a thread's ops
that are past RN2 and neither retired nor walked. ``occ_valid`` on the
release lanes subtracts one, either when such an op retires or when the
walker releases it.

2.5 Checkpoints
---------------

``sf_ts_if.ckpt`` marks a branch that thread select gave a checkpoint, at
most two a group. ``sf_ckpt`` assigns the identifiers in RN1 and presents
them as ``rn2_valid`` and ``rn2_id`` in RN2. ``sf_rat`` forms the snapshot in
RN2, with the table as it stands just after the branch, and presents it on
``snap_*`` from a register in DS. ``sf_ckpt`` writes it at the end of DS.
Each branch holding an identifier takes one snapshot port in slot order, and
a branch killed in RN2 leaves its port empty in DS, so port 1 can be valid
while port 0 is not. The drop compares the branch against the kill of the
RN2 cycle held in a register, and the same kill returns the identifier to
the free set. ``sf_dispatch`` carries the identifier into DS. A restore
request on ``sf_recov_if`` is answered on ``rs_*`` one cycle later, and
``sf_rat`` writes the table at the end of that cycle.

The snapshot register costs no recovery cycle. A branch is selected no
earlier than the cycle after DS, and its restore request comes later still,
so the checkpoint is always written before it can be read.

``occ`` and ``free_cnt`` include an identifier from the cycle after RN1, as
the allowances expect. They drop a freed identifier one cycle after it
leaves the used set, which keeps the kill compare and the count in separate
cycles. The identifier itself can be taken again in the cycle after the
free, so only the allowances see the extra cycle, in which they still count
the freed checkpoint as in use.

2.6 Recovery and Hold
---------------------

``sf_rob`` raises ``hold[t]`` from a register in every cycle in which a pick
of thread ``t`` would read an alias table that is not yet whole: from the
kill cycle until the restore or the last undo write is written. Undo writes
of one cycle are applied in lane order, so the highest lane wins.
Resolutions of live branches are repeated on ``res_*`` one cycle after the
pins.

2.7 Dispatch
------------

In DS, ``sf_rob`` returns ``rob_id`` for each valid slot and ``sf_iq``
returns ``idx`` for each slot written to a queue, both combinationally from
registered pointers and free vectors. ``sf_busy`` returns each source's
readiness, shadow mask and producer entry with the wakeups, hit clears and
cancels of the same cycle applied. ``sf_dispatch`` overrides these for a
source produced by an older slot of the same group.

Each queue registers ``occ`` and ``free_cnt`` at the end of the cycle from
its valid entries and the slots of the DS group sent to it. A slot counts
whether or not it is killed in DS, and an entry freed in a cycle is dropped
from the counts only one cycle later. Both differences leave the counts at or
above the true occupancy for one cycle, which keeps the allowances on the safe
side. The counts do not depend on the kill compare, the slot's thread or the
free-entry search, so the dispatch thread number stays off the path into
``free_cnt``.

2.8 Wakeup and Replay
---------------------

An op of latency ``L`` selected in ``S`` has its destination broadcast on a
wakeup lane of ``sf_sched_if`` in ``S+L-1``, so a consumer can be selected
in ``S+L``. A one-cycle producer in INT_A or INT_B instead wakes its queued
consumers through their producer-entry record in ``S``, and its tag is also
broadcast in ``S+1`` for consumers written in the cycle of its grant. A load
selected in ``S`` on load port ``p`` takes shadow slot ``slot_now`` of
``S``, so its shadow bit is ``p*SHADOW_SLOTS + slot_now``. Its speculative
wakeup in ``S+3`` carries that bit with the load's own mask. The response
on the pins in ``S+4`` acts in ``S+5`` through ``cancel_mask``,
``clear_mask``, ``ld_done`` and ``ld_replay``, and ``skill_mask`` leaves the
engine in ``S+5``. A load whose own packet was dropped has its bit cancelled
in the same way, because no response will come. The address half of an
atomic on load port 0 is handled as a load throughout: it takes a shadow
slot, wakes its destination speculatively in ``S+3``, holds the result slot
of a load and is answered on ``ld_resp``.

A divide is picked only while ``block`` leaves its class free. The divider's
accept or reject on the pins in ``S+2`` reaches ``sf_iq`` in ``S+3`` as
``div_acc`` or ``div_rej``.

2.9 Load and Store Credits
--------------------------

The first packet of a load that is not dropped in the cycle it leaves fills
its load-store queue slot, and replays reuse that slot. A store's address
packet fills its slot, and the load-store queue drops the data packet of a
store whose address packet never arrived. ``sf_iq`` reports on
``ld_credit_ret`` and ``st_credit_ret`` the loads and stores it frees by a
kill before such a packet left, and ``sf_dispatch`` returns those credits and
the credits of ops killed in DS.

2.10 Packet Fields and Top-Level Rules
--------------------------------------

The interface specification fixes the following, and every unit follows it:

* each packet source keeps the field it had in the micro-op, so a main build
  store address half carries ``src1`` only and its data half ``src2`` only,
  an edge store carries both, and an atomic carries ``src1`` and its
  destination on load port 0 with ``src2`` on its data half;
* branch lane 0 belongs to ALU2 (edge ALU1) and lane 1 to the other branch
  port;
* a trap report goes out in the same cycle as the kill it explains, with
  ``trap_seq`` equal to ``kill_seq``;
* ``rt_valid`` is a prefix of the lanes;
* while ``rst_n`` is low no port accepts a transfer, so ``in_ready`` and
  ``pready`` are gated by ``rst_n``, and in the first cycle with ``rst_n``
  high ``in_ready[0]`` and ``pready`` already respond;
* ``park_ack[t]`` is high exactly while the thread is parked, and
  ``offline_ack[t]`` exactly while ``offline_req[t]`` is high and the thread
  is offline.

2.11 Recovery Events
--------------------

``sf_rob`` takes at most one recovery event per thread in a cycle, and the
events of different threads are independent. The event of a thread is chosen
in the order below, and a mispredicted branch is taken only when none of the
others is.

=====  ============================  ==============================================
Order  Event                         Kill point
=====  ============================  ==============================================
1      Flush requested by sf_cfg     the next unretired op
2      Exception at the oldest op    the excepting op
3      Interrupt due                 the oldest unretired op
4      Mispredicted branches         the oldest ``br_seq + 1`` of the cycle
=====  ============================  ==============================================

No event is taken in the cycle of a kill of the same thread. An interrupt is
due while ``irq_req`` is registered high, the thread is ``ACTIVE`` and no
earlier interrupt is still acknowledged. A stopping or parked thread therefore
holds its interrupt until it is active again. Retire of a thread is blocked in
every cycle in which a flush is taken or an interrupt is due, so no op retires
past the kill point. An exception at the oldest op retires nothing, so the
exception goes first without a retire in between, and the interrupt is taken
at the next boundary.

2.12 Issue Port Binding
-----------------------

An ALU op that either integer queue can hold goes to the queue that
``sf_dispatch`` names in ``int_b_first`` until the thread's room there is
used, and then to the other one. The named queue is the one with fewer
occupied entries per port, counted after every group up to RN1, and INT_A on
a tie. Counting per port matters in the edge build, where INT_A has one port
and INT_B two.

Thread select binds each op to one port of its queue, alternating between the
two ports of INT_A, INT_B, the load ports and the FP ports, and the binding
travels with the entry. A port picks the oldest ready op bound to it, or to
its sibling while the sibling is fenced. A port with no such request takes a
spare pick instead: the youngest ready op bound to its sibling that it can
run, provided an older op that the sibling requests is also ready. The
sibling grants its oldest request, so the two grants of a queue never name
the same entry, and a lone ready op always stays with the port it is bound
to. An op of a class that only one port runs (multiply, divide, system, store
address) is never taken by the other port. The port that issues an op holds
it while it waits for a response, whatever its binding.

2.13 Outputs in Reset
---------------------

Reset is synchronous, so the output registers keep their old values during
the first cycle of a reset. ``sf_engine`` gates ``is_valid``, ``kill_valid``,
``skill_mask``, ``rt_valid``, ``trap_valid`` and ``irq_ack`` with ``rst_n``,
and ``sf_cfg`` gates ``pready``, ``pslverr``, ``cfg_irq``, ``park_ack`` and
``offline_ack`` the same way. A write whose access phase falls in reset is not
performed.

3 Wakeup-Select Loop
====================

The loop that must close in one cycle starts at the ready flop of a queued
source (``u_src.ready_q``) and ends at the ready flop of every source that
names the granted entry as its producer, in any of the five queues. Tag
wakeups, hit clears and cancels come from registers and join the loop only
at its last gate, so they are not part of it. The stages are listed below in
path order.

=====  ==========================================  =========================
Step   Logic                                       Module
=====  ==========================================  =========================
1      source ready, less a taken-back wakeup      ``sf_iq_src``
2      request: every source ready, entry          ``sf_iq_queue``
       waiting, port and class free
3      oldest request: AND-OR of the request       ``sf_iq_pick``
       vector with the entry's age-matrix row,
       or the spare pick when the port has none
4      grant fanout to every queued source         ``sf_iq``
5      one-of-32 select of the grant by the        ``sf_iq_src``
       recorded producer entry, OR over the
       producer queue's ports
6      next ready state                            ``sf_iq_src``
=====  ==========================================  =========================

The same grant also clears the request of the granted entry through its
issued flop (``issued_q``) and selects the issue packet, both in parallel
with step 5.

The table below gives the loop slack measured at 2,500 ps at the slow corner
after synthesis, with ideal clocks and no wire load.

====================================  ===========  ===========================
View                                  Loop slack   Make target
====================================  ===========  ===========================
Whole unit, worst of the five queues  +1,256 ps    ``make synth-iq``
One integer queue, its own grants     +1,511 ps    ``make synth-iq_loop``
closed through the producer records
====================================  ===========  ===========================

The one-queue figure was measured before the spare pick was added, and the
whole-unit figure includes it. The spare pick adds the OR of the port's
requests and a two-way select behind the picker, about 160 ps of the loop.
The one-queue view reaches 64 sources from each grant bit, against 272 in
the whole unit, so the whole unit adds about one buffer level to step 4.
