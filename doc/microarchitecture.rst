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

``sf_dispatch`` computes the allowance of each thread and resource in two
parts from registered counts (``sf_regcnt_if`` for registers, ``sf_ckpt_if``
for checkpoints, ``sf_rob_ds_if`` for segments, ``sf_iq_ds_if`` for queue
entries, its own credit pools). The counts include every group that has left
RN2 and the group in RN1. The group in DS is counted from the copy that
``sf_dispatch`` keeps of it rather than from the queue lanes it writes, so
an eliminated move stays counted in its queue for its cycle in DS. The kill
of the current cycle is not applied to these counts. An op that it hits in
RN1, RN2 or DS is counted as held for that cycle and leaves the counts when
its stage register drops it, so the kill compare stays off the headroom
path. The allowances formed in a kill cycle are short by the takes of the
killed ops, which is on the safe side. In a
first cycle the occupancy and free sums are formed, and each thread's
headroom under its limit and its unmet reserve are registered in
``sf_partition``. The small counts of the groups in the rename pipeline
come off the limit last, because they arrive last. The pools count the
takes of every slot directly, without the thread, and the smaller of the
speculative and real register pools is chosen from registered counts before
those takes come off it. In a second cycle the partition forms each
thread's reach into the shared part, and both parts are registered into
``sf_allow_if``. The parts reach thread select covering the groups up to the
one picked three cycles before, and thread select takes the later takes off
them as the table below gives.

===============  ==============================================  ===============
Field            Content                                         Lagging takes
                                                                 subtracted
===============  ==============================================  ===============
``allow``        headroom under the limit, ROB in entries (tail  the thread's own
                 room plus whole segments)
``reach``        unmet reserve plus the shared part, ROB in      every thread's
                 segments
``pool``         free units, ROB in segments                     every thread's
===============  ==============================================  ===============

The counts that ``sf_rob`` gives lag only on the side that frees units, so
none of them offers a unit twice. Segments come back to the pool one cycle
after their free, and load and store credits leave the counts one cycle
after their retire or walk. The tail room trails the walker by one cycle and
reads zero in the cycle after a kill. Every take of a segment, an entry or a
credit is counted in its DS cycle. No allowance therefore has to make up for
a lagging take of ``sf_rob``.

The allowance is the smaller of the headroom and the reach, and thread
select forms it itself. The guard band of ``sf_partition`` covers the
largest take of one group, because the take of the other thread of the
group being picked does not come off a thread's reach. No pool is
over-committed, and no guard band is applied to a thread's own reserve.

The reach of a thread depends on how far the free units cover the unmet
reserves of the counting threads, as the table below gives. Here ``free``
is the registered free count of the pool, ``unmet`` the sum of every
thread's unmet reserve, ``others`` that sum without the thread itself, and
``need`` the sum over the threads of the larger of the headroom and the
unmet reserve.

=================================  ===========================================
Free units                         Reach of the thread
=================================  ===========================================
below ``unmet``                    its own unmet reserve, once the free units
                                   have covered it, otherwise zero
at least ``need``                  ``free - others``, the whole shared part
above ``unmet + GUARD``            ``free - others - GUARD``
otherwise                          its own unmet reserve
=================================  ===========================================

When the free units cover ``need``, no set of takes within the headroom can
reach another thread's reserve, so the shared part is offered without the
guard band. This case applies in most cycles of a lightly loaded pool.

2.4 Rename and Free Lists
-------------------------

``sf_freelist`` presents ``int_head`` and ``fp_head`` for the group in RN2,
after the pops of earlier cycles. In RN2, ``sf_rat`` raises ``alloc_valid``
for each slot that takes a new register, and slot ``i`` takes the head
numbered by the allocations of the same file in slots below ``i``. The count
of a register holds its references beyond the first, so a free register and
a register mapped once both hold zero and a pop leaves the count alone.
``inc_valid`` adds one to the count
of an eliminated move's source register. It is driven from a register in DS,
one cycle after the move's RN2, so that the kill and the allocation ranks of
RN2 stay off the path into the free list. It stays asserted for a move that
is killed in DS, because the walker releases that mapping like any other.
``rc_extra`` reads counts as they stand after all earlier cycles, which lack
the increments of the group in DS, so the elimination check adds the
increments of the same group and of the group in DS. A move is eliminated
while that sum stays below six, so that no register holds more than seven
references. The later increment costs no rename slot and no recovery cycle.
Releases from ``sf_release_if`` subtract one.

Every change to one register in one cycle is merged into one update. Each
increment and release lane is compared with the other lanes of its file and
carries the net change of all the lanes that name the same register, so
every lane on one register carries the same value. Each lane is decoded once
for the file, and the count banks (``sf_freelist_count``, 32 registers each)
take the change of a register by AND-OR over the lanes. A count is kept
modulo eight. Rename never lets a register hold more than seven references,
so a result of all ones can only be a count taken below zero, and the
register is then freed and pushed in the next cycle. A release lane reads
the count of its register and tests the sum itself, so the push does not
wait for the update. A released register is mapped and cannot be popped in
the same cycle, and the free-list checker asserts that the two never meet.
``rc_extra`` is read in the banks by AND-OR with a decode of ``rc_tag``, and
the file that the tag does not name gives zero. The banks take no number of
their own, so synthesis maps one bank for both files.

The elimination check of RN2 is one combinational path through both units,
the move-elimination count path. It starts at the registered move source in
``sf_rat`` (``rn2_src1_preg_q``), leaves it as ``rc_tag``, reads the count
banks of ``sf_freelist`` to ``rc_extra``, passes the room compare, the
elimination and the allocation of ``sf_rat`` to ``alloc_valid``, and ends in
``sf_freelist`` at the occupancy, free-count and head-pointer registers. It
crosses a unit boundary three times, so the unit I/O budget does not bound
it, and its legs must sum to no more than the 2,500 ps cycle. The table below
gives each leg, timed on the unit netlists after synthesis with the unit
constraints and without wires.

====  ===============  ===============  ===============  ========
Leg   Unit             From             To               Delay
====  ===============  ===============  ===============  ========
1     ``sf_rat``       move source      ``rc_tag``       153 ps
2     ``sf_freelist``  ``rc_tag``       ``rc_extra``     629 ps
3     ``sf_rat``       ``rc_extra``     ``alloc_valid``  401 ps
4     ``sf_freelist``  ``alloc_valid``  occupancy        742 ps
====  ===============  ===============  ===============  ========

Leg 4 includes the setup time of the capturing flop. The sum is 1,925 ps,
which leaves 575 ps. The ``sf_freelist`` legs were timed at revision 7c7615a
(``make synth-freelist``) and the ``sf_rat`` legs at revision d753011
(``make synth-rat``), whose ``sf_rat`` is the same RTL. No register can be
placed inside the path at no cost. The count read needs the move source,
which is known only at the end of RN1 after the bypass from the group in
RN2, so a registered read would add a rename stage. The allocations of RN2
must move the head pointers in the same cycle to give the next group its
heads, and registering them first would make the occupancy and free counts
that the allowances read lag one more cycle.

The list is a ring of slots interleaved over ``WIDTH`` banks
(``sf_freelist_bank``), with slot ``s`` in row ``s / WIDTH`` of bank
``s mod WIDTH``. The ``WIDTH`` slots at the head, and the slots written by
the pushes of one cycle, always lie in distinct banks, so every bank has one
read and at most one write per cycle. A head lane is read by a row select in
each bank and a rotation by the head bank, and each bank takes its write
from one push lane picked by the tail bank. The ring is rounded up to whole
rows, as the table below gives, and the free count never exceeds the
registers of the file less p0.

=============  ===========  ==========  ==========
File           Registers    Slots       Rows
=============  ===========  ==========  ==========
Main integer   288          288         48
Main FP        224          228         38
Edge integer   192          192         48
Edge FP        160          160         40
=============  ===========  ==========  ==========

The banks are kept in flops. A 1R1W register-file macro of the platform
reads one cycle after its address, so the address of the next heads would
be formed from the allocation lanes of the same cycle, which would lengthen
the move-elimination path into the free list. The banks hold at most 48 by
9 bits each.
The checkpoint store of ``sf_ckpt`` takes two snapshots and one restore
read per cycle, so it does not fit a one-write macro either, and it stays
in flops as well.

``sf_regcnt_if.int_occ`` counts the registers allocated by a thread's ops
that are past RN2 and neither retired nor walked. ``occ_valid`` on the
release lanes subtracts one, either when such an op retires or when the
walker releases it. A release lowers the occupancy in the next cycle and
raises ``int_free`` one cycle after that, because the push is registered.

The allowances offer registers from the speculative pool, which is the file
less register 0, less 31 integer or 32 FP registers for every thread that is
not OFFLINE, and less the occupancy of every thread. The real free count
differs from it by the entries of the committed tables that do not hold a
register of their own. These are the entries left at register 0 since
reset or since the thread came online, the destinations of zero idioms, and
in the main build the entries that share a register through an eliminated
move. Rename stops when the speculative pool is taken, so those registers
stay in the free list. The integer free list therefore runs empty only when
all of the conditions below hold, and the FP list likewise with 32
registers per thread.

===  ==========================================================================
No.  Condition
===  ==========================================================================
1    Every thread that is not OFFLINE, a PARKED one included, has committed
     ``x1`` to ``x31`` to 31 distinct registers.
2    The occupancy of the ACTIVE threads sums to the speculative pool, which
     is 163 registers in the main build with four threads online and 129 in
     the edge build with two. A PARKED thread has no occupancy.
3    The ACTIVE threads hold more than their limits in force, kept after an
     apply that lowered them, by at least the pool less the sum of their
     limits. The limits of the active threads sum to at most 163 (129 in
     the edge build), so with a PARKED thread the excess is at least its
     limit, and with fewer threads online at least 31 more per thread
     offline.
4    The last registers are offered in full. This happens when the free units
     cover the summed headroom of the active threads and that headroom is
     exactly the free units, or when the takers' unmet reserves are exactly
     the free units once the shared part stops at the guard band.
===  ==========================================================================

When the pool is empty, thread select gives a taker no op that writes an
integer register, and the taker counts stall reason 3. The committed tables
of the other threads, a PARKED one included, are not touched. Each retire of
a taker releases the register that its op replaced, and each retire of the
holding thread returns a register as well, so rename of every thread goes
on as the pool refills. A thread that unparks while the pool is empty waits
until the free units cover its unmet reserve.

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
readiness, shadow mask and producer entry as section 2.8 describes.
``sf_dispatch`` overrides these for a source produced by an older slot of the
same group. The match is by tag alone, because a register that an older slot
allocates is mapped only in its own thread's table, and the dispatch checker
asserts that every match is of one thread. The thread number of the DS group
therefore reaches the lane outputs only as data.

Lane ``i`` carries the entry of slot ``i``, which for a store or atomic of
the main build is the address half in the MEM queue. The data half goes to
the STD queue on store data lane ``i``, one of ``STD_LANES`` lanes that
only the STD queue reads. ``STD_LANES`` equals ``WIDTH`` on the main build
and is 0 on the others, so every store of a group has a data lane and a
store takes one rename slot and one lane. A data lane carries the second
source of its slot with its readiness, shadow mask and producer entry, and
takes the thread, sequence number, ROB entry and function of lane ``i``.
The STD queue therefore orders and kills its new entries by the slots they
came from, like every other queue.

The lanes are sent without the kill compare and the move elimination. An
eliminated move leaves its lane empty, as thread select counted it, and a
slot killed in DS is still sent, on both of its lanes. Each queue drops a
killed slot with its own kill compare, so the kill bus reaches neither the
lanes nor their data.

A queue finds its free entries and assigns its lanes in DS, and returns
``idx`` in that cycle. The lane choices are registered, each entry registers
whether it is written and from which lane, and ``sf_iq`` holds the group in
registers with the cancel and hit clear of DS already applied to the sources.
The STD queue holds its data lanes the same way, in registers of its own,
and fills the fields a data half does not carry with constants.
In the next cycle an entry taken by a lane reads the held lane in place of
its own registers, which take the lane at the end of that cycle. The
free-entry search of that cycle reads the valid and written flops of the
entries.
The entry is therefore seen exactly as if it had been written at the DS edge,
and it can be woken and picked in the first cycle after DS. No path from
rename, the ready tables or the kill bus reaches an entry register. The age
matrix applies the rows of a write in the same way, on its output in the
cycle after DS.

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

The ready tables of ``sf_busy`` take ``cancel_mask`` and ``clear_mask`` from
a register, one cycle after ``sf_replay`` drives them. A DS lookup in cycle
``T`` returns the table as registered, with the cancels and hit clears of
``T-1`` applied and the wakeup lanes of ``T`` bypassed, and it never sees the
cancel or hit clear of ``T``. The queue applies those to the group it holds
from ``T``. A source that is ready with a cancelled bit is held not ready,
and cleared bits are dropped. A consumer in DS in the cycle its load's hit or
miss acts (finding R5 of the Safi-SMT Engine Design Review) therefore keeps
no dead bit and does not escape the cancel, and no cancel crosses
``sf_busy`` into dispatch or a queue in its own cycle.

The wakeup lanes leave ``sf_busy`` without the kill, cancel and hit clear of
their own cycle. Every receiver applies them itself. A queued source ignores
a lane whose mask meets ``cancel_mask`` and drops the cleared bits, and the
ready tables apply both a cycle later. A lane never carries a bit cancelled
or confirmed in the cycle before. The lane of an op killed in its wakeup
cycle still goes out, which is harmless because only ops killed with it read
its destination. The confirmed wakeup of a load of a throttled thread goes
out in ``S+6``, one cycle after its hit clear, because the hit is registered
before it drives a lane. This costs throttled threads one wakeup cycle on
each load.

The table below gives the wakeup lanes of the main build, the register files
each lane can name and whether it carries a shadow mask. The edge build
numbers its lanes the same way over its own ports.

=====  ===============================================  =========  ====
Lane   Source                                           Files      Mask
=====  ===============================================  =========  ====
0-3    one-cycle ops of ALU0 to ALU3, ``S+1``           integer    yes
4      multiply on ALU0, ``S+2``                        integer    yes
5-6    speculative loads on LD0 and LD1, ``S+3``        both       yes
7-8    FMA pipe on FP0 and FP1, ``S+3``                 both       yes
9-10   confirmed loads of throttled threads, ``S+6``    both       no
11     integer divide, ``S+L-1``                        integer    no
12     FP divide, ``S+L-1``                             FP         no
13-14  refills on LD0 and LD1                           both       no
15     unused                                           none       no
=====  ===============================================  =========  ====

Each table compares and bypasses only the lanes of its own file. No integer
op has a third source, so the integer table serves two lookups a slot and
the FP table three. Only one-cycle integer ops record a producer entry, so
the FP table keeps none. A ready register holds its shadow mask and a busy one
its producer entry, in the same flops. Each table sits in banks of 32
registers (``sf_busy_bank``) and each lookup is a module of its own
(``sf_busy_read``). A bank takes its number as a constant input rather than a
parameter, so every bank of a file has the same body.

A queued source compares only the lanes of the files it may name, and takes a
mask only from a lane that carries one. An FP op reads an integer register
only as its first source, store data may come from either file, and every
other source is integer, so only those sources that may be integer keep a
producer entry. The checkers of ``sf_busy`` and ``sf_iq`` assert each of these
rules at the interfaces.

The ``sf_busy`` checker also asserts that two lanes never name the same
register in one cycle. Register 0 is exempt, because the refills of two
loads to ``x0`` may name it together and it is never written. The third
source of a DS lane is judged only while the lane is valid, because an
empty lane holds whatever payload reset left in the DS registers.

``sf_replay`` counts the replays of each thread in every cycle: each packet
that the shadow kill drops without a kill, and each load or atomic that a
bank conflict sends back. A cycle can hold one on every port and one more
on every load port, 12 on the main build and 9 on the edge build, so the
count is ``REPLAY_W`` bits wide (4 on both builds) and never saturates. The
registered count feeds event counter 2 of the Safi-SMT Engine Configuration
Registers and the throttle. The throttle sums it over windows of 256
cycles, saturating at 255, and throttles a thread for the next window when
its sum exceeds ``REPLAY_THRESH``.

The ``sf_replay`` checker requires a cancelled or bank-conflicted op to be
issued again exactly once, unless a kill removes it, and within 2,048 cycles
of becoming ready. A refill has no bound, so the checker follows every
register named on a wakeup lane together with the lane's mask. A cancel of
one of those bits leaves the register not ready until its next wakeup, and
the 2,048 cycles count only while every source of the op is ready.

2.9 Load and Store Credits
--------------------------

The first packet of a load that is not dropped in the cycle it leaves fills
its load-store queue slot, and replays reuse that slot. A store's address
packet fills its slot, and the load-store queue drops the data packet of a
store whose address packet never arrived. ``sf_iq`` reports on
``ld_credit_ret`` and ``st_credit_ret`` the loads and stores it frees by a
kill before such a packet left, and ``sf_dispatch`` returns those credits.
A credit leaves the pool of ``sf_dispatch`` as its op enters RN1 and comes
back in the cycle after a kill hits the op in RN1, RN2 or DS, because the
kill compare of each slot is registered before the pool sums it.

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

The op that an interrupt or a park names can still be ahead of dispatch,
where the ROB has no entry for it. ``sf_rob_tags`` keeps the ``br_tag`` of
every accepted lane in a table per thread, indexed by the low bits of the
sequence number that thread select gives it, and the trap report takes the
tag from there when the thread's oldest op is not in the ROB. The table has
``2**ceil(log2(6*WIDTH))`` entries per thread (64 main, 32 edge), because at
most ``5*WIDTH`` accepted ops of a thread are ahead of dispatch, and the
bound checker asserts that bound.

2.12 Walker
-----------

The walker serves one thread per cycle. Backward walks undo the alias table
of a thread that restored without a checkpoint, forward walks release the
registers of killed ops, and an offline release returns the committed
registers of a thread going offline. Backward walks go first and forward
walks next, with the threads in rotation within each kind. A pending
offline release goes first in one cycle of every four whatever else is
pending, so mispredictions on other threads cannot hold an offline change
past its bound.

Retire and the walker share the release lanes of ``sf_release_if``. An op
needs a release lane when it releases an old register or decrements an
occupancy count (``occ_valid``), and an entry records this at dispatch. RT2
packs the retiring ops that need a lane onto the low release lanes, in the
order of their retire lanes, and the walker takes the lanes above them. A
release lane therefore does not name the retire lane of its op, and the
registers released in a cycle form a set. Retire uses its full width in
every cycle but the offline turn. In that cycle at most two fewer picks than
the width may need a lane if an offline release is pending or the walker
was refused a lane since the previous turn, and picks that need no lane are
not limited. A thread that no walk or release names can therefore lose at
most two retire lanes in one cycle of every four, which is one twelfth of the
retire width on the main build and one eighth on the edge build, and only
while the walker is short of lanes and its ops need them. A walker refused a lane finds two lanes
free at most five cycles later, and a release of the 63 committed entries
that can hold a register takes at most 33 turns (132 cycles). The bound
checker asserts the free lanes of the offline turn, the five-cycle wait and
that a pending offline release never waits four cycles for the walker. The
ROB unit test keeps the walker busy with the walks of three threads while
the fourth releases, and requires a committed register to be released in
every turn and the release to end within the 33 turns.

2.13 Issue Port Binding
-----------------------

An ALU op that either integer queue can hold goes to the queue that
``sf_dispatch`` names in ``int_b_first`` until the thread's room there is
used, and then to the other one. The named queue is the one with fewer
occupied entries per port, counted after every group up to RN1, and INT_A
on a tie. Counting per port matters in the edge build, where INT_A has one
port and INT_B two. A queue whose limits are halved by a fence, as described
next, counts one port.

While one port of a two-port integer queue is fenced and the other integer
queue keeps two open ports (a fence of ALU2 or ALU3 in the main build),
every thread's limit in the fenced queue is taken as half its programmed
value, and never below its reserve, so that the queue holds about as many
entries per open port as the other. Without it, a thread whose room in the
other queue runs out steers its ALU ops into the fenced queue, whose open
port then saturates on ready ops while the two ports of the other queue wait
for work. In the edge build a fence leaves both integer queues one open
port, and the limits stay as programmed. The halved limit acts like a
lowered limit, so a thread above it allocates no more entries in that queue
until its occupancy falls below it. It changes only the allowances, and the
limit registers keep the programmed value.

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

2.14 Outputs in Reset
---------------------

Reset is synchronous, so the output registers keep their old values during
the first cycle of a reset. ``sf_engine`` gates ``is_valid``, ``kill_valid``,
``skill_mask``, ``rt_valid``, ``trap_valid`` and ``irq_ack`` with ``rst_n``,
and ``sf_cfg`` gates ``pready``, ``pslverr``, ``cfg_irq``, ``park_ack`` and
``offline_ack`` the same way. A write whose access phase falls in reset is not
performed.

2.15 Reorder Buffer Banks
-------------------------

Each ROB segment keeps its eight entries in its own instance of
``sf_rob_bank``. A bank decodes every write, completion and clear that names
one of its entries. A dispatch lane writes an entry through a one-hot word
select, because no two lanes name the same entry. The segment number reaches
a bank as a constant input, not a parameter, so the 40 banks (24 on the edge
build) are instances of one module body.

The RT1 window of a thread and the walker window each hold up to six
consecutive entries of one thread, which sit at six distinct offsets of at
most two segments. Each of the eight offset columns is therefore read once
across the segments, from the first or the second segment of the window, and
every window slot takes its column. A column read is an instance of
``sf_rob_read`` of segment depth. The RT2 lanes can name entries of several
threads at the same offset, so each lane reads across all entries with an
``sf_rob_read`` of full depth. RT2 reads only the fields that it reports or
releases. The sequence number of a retired op is formed in RT1 from the next
sequence number of its thread and the op's place in the window, not read. The
committed alias table of each thread is an instance of ``sf_rob_cmt_table``.

The column word of each window slot carries the entry fields below.

==============  ==============================================================
Field           Use in RT1
==============  ==============================================================
``done``        the op has completed (a branch only through its resolution)
``exc``         a completion raised an exception
``serial``      the op serializes and retires only as the oldest of its thread
``load``        the pick frees a load credit (an atomic included)
``store``       the pick frees a store credit
lane            the op needs a release lane (section 2.12)
``cause``       read for the oldest op only, for the exception event
``br_tag``      read for the oldest op only, for the trap report
==============  ==============================================================

The ready run of a thread is the longest prefix of its window whose ops have
completed without an exception, lie before the kill point of the cycle and
serialize only in the first slot. The picks then take the runs of the
threads in rotation up to the retire width.

A mispredicted branch has no flag of its own. It completes in the cycle in
which its resolution raises its kill, so RT1 first sees it complete in the
kill cycle, when the kill point masks every op behind it. From the next
cycle on, the ops behind the branch belong to the new path, and the branch
retires in one report with those of them that have completed and fit. When
an older event of the thread wins in the resolution cycle, its kill point is
at or before the branch, which is removed with the ops behind it. The bound
checker asserts that no pick of a thread lies behind a mispredicted branch
whose resolution went out on ``res_*`` in that cycle or the one before.

Entries retired in RT1 are cleared in the banks from the RT2 lane registers,
one cycle after the pick. A retired entry therefore stays live for one more
cycle, which is safe because retire stops short of every op that a kill of
the next cycle can reach.

The banks write a dispatch group one cycle after its DS cycle. The group is
held in one copy per four banks (ten copies on the main build, six on the
edge build), and a copy loads only the lanes that write into its banks, so
no dispatch pin and no held flop drives every entry. A kill in the write
cycle reaches the held ops through a compare of their sequence numbers, and
they are written as killed. They keep the load or store credit that dispatch
counted, and the walker gives it back as it does for an entry killed live.
No entry is read in its write cycle. RT1 takes the tail of each thread as it
was one cycle earlier (a kill or an init moves it back at once), and the
walker serves no thread in its kill cycle or in the cycle after it, when the
ops dispatched in the kill cycle reach the banks. Completions reach the banks
from the pin registers, so a writeback, load response or branch resolution
can name an op from the cycle after its DS cycle.

The load and store counts of a thread move once per cycle by the number of
their increments less the number of their decrements, so no lane of the
update waits for the lane before it. Dispatch adds its loads and stores in
the DS cycle. The RT1 column reads carry the load and store bits of each
window slot, so the credits of retired ops are counted per thread over the
slots that it takes. Those credits and the credits of walked entries are
registered as one flag per slot and thread, then summed and subtracted one
cycle after the pick or the walker clear. A count is therefore one high for
each freed credit in that cycle, which errs on the safe side, and neither
the RT1 fill nor the walker's decode shares a cycle with the sum.

Each walker window, its reach, its column selects and its column reads are
formed for every thread from registers, beside the choice of the thread,
which then selects among the words read. A thread with a backward walk
pending is always walked backward when chosen, so its registers also give
the side that its columns are read for. The kill and the thread choice are
therefore not in front of the list reads that place the window or of the
column reads, at the cost of four walker reads of every offset column
instead of one.

The thread choice takes the kill from a register of the walker, one cycle
late, so no kill reaches the choice or the column reads behind it. A thread
chosen in its own kill cycle does no walk step in that cycle, because the
kill stops the step after the reads, and its walk restarts at the flush
point as before. The tail room given to dispatch takes the walker's place
from the walker's registers, which trail it by the step of the current
cycle, so the room errs low by at most that step. A killed thread offers no
room in the cycle after its kill, because the restarted walk reaches the
walker's registers only at the end of that cycle.

The changes that let ``sf_rob`` reach 400 MHz move some of its events by a
cycle. The table below gives the cost of each in cycles. None of them moves
a refill, a completion or a branch resolution relative to its kill or trap.

==============================  ===============================================
Change                          Cost
==============================  ===============================================
Registered credit frees         a freed load or store credit reaches the count
                                one cycle later
Held dispatch group             an op can retire from the second cycle after
                                DS instead of the first, and a walk starts two
                                cycles after its kill instead of one
Walker windows of every thread  none
Kill marking by compare         none (unchanged)
Packed release lanes            none, and picks that need no release lane are
                                no longer held back in the walker's turn
Walker reads of every thread    none
Kill registered ahead of the    none for the walk, which still starts two
walker's choice                 cycles after its kill, and the tail room of a
                                killed thread reads zero in the cycle after
                                the kill
Tail room from the walker's     the room grows one cycle after the walker
registers                       passes an entry
Free flags registered           none beyond the registered credit frees
==============================  ===============================================

The rename rates of the main build before and after the changes are given
below, from ``make test-top-main TOP_FILTER='^(int_rate|mt_rate|mt_rate_mix)$'``
(ops renamed per cycle, over the measured window of the four-thread tests
and over the whole run of ``int_rate``). The first column is
revision 127b2a2, before the changes, and the second holds the registered
frees, the held dispatch group and the packed release lanes together.

=================  =======  =======
Test               127b2a2  287fbb0
=================  =======  =======
``int_rate``       4.310    4.310
``mt_rate``        4.808    4.804
``mt_rate_mix``    4.778    4.781
=================  =======  =======

The walker takes the offline release request from a register, so a release
starts one cycle after ``release_req`` rises. This is safe because a
releasing thread holds its request until ``release_done`` answers it.

The synthesis front end elaborates every instance into a module of its own,
whose body differs from its siblings' only in the numbering of internal
names. Hierarchical synthesis therefore maps the identical banks and reads
once each only when the flow merges identical module bodies before mapping.
The four committed tables are not merged yet, because the indexed clear of a
table leaves internal names that the merge step does not renumber.

2.16 Queue Room and the Rename Rate
-----------------------------------

With more than one thread online the apply check keeps the limits of the
active threads within each pool, so with the even split of the limits every
thread renames against its own share of each issue queue (8 entries of a
32-entry queue in mode 4, 12 of INT_A and 16 of INT_B in mode 2 on the edge
build). On the rate kernels the stall-reason counters give issue-queue room
and slots as the reasons of nearly every stalled cycle, and queue room is
the first reason of at least one thread in each test. An entry counts
against its thread from the pick at TS until the allowances show it given
back, several cycles after the issue that frees it.

Two changes that shorten that time were measured together and not kept. In
the first (revision 5861e12) the headroom of every resource but the ROB was
formed in one cycle from the takes of the groups in RN2 and DS only, and
registered straight into ``sf_allow_if``, covering the same groups as
before. In the second (revision d35f76a) the pools took the same one-cycle
path, and the reach of a queue went out at its largest value whenever the
whole test of ``sf_partition`` held. For a queue the thread occupancies add
up to the occupied entries exactly, so that test says that the larger of
limit and occupancy of every ``ACTIVE`` thread, with the occupancy of every
other thread, fits the queue, and the headroom alone can then bind.
``sf_dispatch`` met 400 MHz with both, with a worst setup slack of +71.1 ps
and 50,798 cells (``make synth-dispatch`` at d35f76a).

The table below gives the ops renamed per cycle over the window of each
test and the ceiling that the ALU ports set on its kernel mix, from
``make test-top-main`` and ``make test-top-edge``, and for the unit test
``rename_rate`` from ``make test-thread_sel``.

==========================  ======  =======  ========  ========
Test                        Build   Ceiling  ffcd817   d35f76a
==========================  ======  =======  ========  ========
``int_rate``                main    none     4.310     4.314
``mt_rate``                 main    5.17     4.808     4.854
``mt_rate_mix``             main    5.43     4.778     4.877
``int_rate``                edge    none     3.273     3.276
``mt_rate_edge``            edge    3.61     3.206     3.257
``mt_rate_mix_edge``        edge    3.98     3.112     3.184
``mt_rate_mix_edge_b``      edge    3.96     2.985     3.075
``rename_rate``, unit test  main    none     5.34      5.36
``rename_rate``, unit test  edge    none     3.90      3.93
==========================  ======  =======  ========  ========

The rates rose by up to 3%. The stall cycles for queue room fell (from
33,966 to 30,874 in ``mt_rate``, summed over the threads) and the ALU ports
grew busier, so the throughput of a thread came to depend more on the ports
that the others use. The table below gives the lowest window of an unnamed
thread, in percent of its window before the change, in two tests that pass
at ffcd817. Both fell below the 80% that the specification requires, and the
allowances therefore stay in two cycles.

==========================  =========  ========  ========
Test                        Change     ffcd817   d35f76a
==========================  =========  ========  ========
``reconf_share_control``    interrupt  85.4      79.7
``reconf_share_offline``    online     82.3      78.9
==========================  =========  ========  ========

``reconf_share_offline_weight`` failed as well at d35f76a, with 76.2% in
the window of an apply.

The rates stay below the targets of 5.4 and 3.6 either way. In ``mt_rate``
the four ALU ports issue 3.77 ops per cycle at d35f76a (94% busy), and in
``mt_rate_edge`` the three issue 2.71 (90%), so both kernels run close to
their ALU ceilings, and the ceiling of ``mt_rate`` is itself below 5.4. On
the main build a thread that gets no rank in a group reports slots, and with
four threads and two ranks slots is the first reason of three of the four
threads in ``mt_rate``.

2.17 Rename Slots Lost by the Engine
------------------------------------

The rate tests read the stall-reason counters of every thread
(``+read_stalls``) and report the packets of each port. The table below gives
the ops renamed per cycle in the window, the packets per cycle of the ALU
ports summed, and the stall cycles for issue-queue room and for slots summed
over the threads since reset, at revision 127b2a2 (``make test-top-main``,
``make test-top-edge``). Queue room and slots account for nearly every
stalled cycle, and no register pool, credit pool or ROB segment binds.

==========================  ======  ======  ===========  ==========  ======
Test                        Build   Rate    ALU packets  Queue room  Slots
==========================  ======  ======  ===========  ==========  ======
``mt_rate``                 main    4.808   3.742        33,966      48,086
``mt_rate_mix``             main    4.778   3.514        44,363      38,343
``mt_rate_edge``            edge    3.206   2.661        26,837      11,702
``mt_rate_mix_edge``        edge    3.112   2.357        25,108      13,198
``mt_rate_mix_edge_b``      edge    2.985   2.252        24,475      13,348
==========================  ======  ======  ===========  ==========  ======

The four ALU ports of ``mt_rate`` are 94% busy, and its ceiling of 5.17 is
below 5.4, so that test cannot reach the target by the engine's own losses
alone. The other tests leave 7% to 25% of their ALU ceiling.

An op already leaves its queue entry at its pick unless a source carries a
shadow bit, or the op is a load, a divide or a store whose data has not been
sent (section 2.8). What holds an issued one-cycle op against its thread is
the count path. An entry freed at its pick in cycle ``S`` leaves ``occ`` at
the end of ``S+1``, and the allowance of section 2.3 shows it two cycles
after that. The first attempt formed the counts of ``sf_iq_queue`` from the
valid flags of the next cycle, so that the entry left ``occ`` at the end of
``S``. Each queue still counted the DS slots sent to it before the kill
compare. The table below gives the figures of the same tests at 127b2a2 and
with that count on both builds. The wait is ``rename_wait_max``, the worst
rename wait of any thread, and ``mt_miss10`` gives the replay fraction.

==========================  ======  ========  ===========  ========  ===========
Test                        Build   127b2a2   Wait, cyc.   Counted   Wait, cyc.
                                                           at once
==========================  ======  ========  ===========  ========  ===========
``int_rate``                main    4.310     none         4.325     none
``mt_rate``                 main    4.808     7            4.861     6
``mt_rate_mix``             main    4.778     6            4.883     8
``mt_miss10``, replays      main    0.50%     5            0.45%     9
``int_rate``                edge    3.273     none         3.251     none
``mt_rate_edge``            edge    3.206     2            3.262     5
``mt_rate_mix_edge``        edge    3.112     5            3.182     6
``mt_rate_mix_edge_b``      edge    2.985     6            3.075     6
==========================  ======  ========  ===========  ========  ===========

The rates rose by 1% to 3% on every test with more than one thread, the ALU
ports grew busier (3.777 packets per cycle in ``mt_rate``) and the stall
cycles for queue room fell by 4% to 9%. ``int_rate`` with one thread lost
0.7% on the edge build. The change was not kept, for three reasons. On
the main build it failed three share tests that pass at 127b2a2. On the edge
build it failed ``mt_div_reject`` (two FP divider rejects of the five the
test needs), ``mt_reserve_edge`` (thread 0 reached 85 of its 117 integer
registers, against all 117 at 127b2a2), ``mt_stall_park`` (staging of
thread 1 ready in the last ``ACTIVE`` cycle) and ``reconf_rand_off_drain``
(78.4% after an online, against 80.6%), which pass at 127b2a2. The path
from the grants and port blocks into ``occ`` also missed 400 MHz, with a
worst setup slack of -310.4 ps in-to-reg (``sched_block`` to ``occ``) and
-99.0 ps reg-to-reg at 238,209 cells (``make synth-iq SYN_BUILD=edge``).
The table below gives the lowest window of an unnamed thread, in percent of
its window before the change, from ``make test-top-main``.

==================================  =========  ========  ========
Test                                Change     127b2a2   Counted
                                                         at once
==================================  =========  ========  ========
``reconf_share_control``            interrupt  84.1      80.1
``reconf_share_offline``            online     81.7      79.9
``reconf_share_offline_weight``     apply      86.4      75.3
``reconf_rand_mode``                mode       81.7      78.4
``reconf_share_offline_steps``      online     77.4      83.5
``reconf_share_park_steps``         unpark     78.0      86.4
==================================  =========  ========  ========

``reconf_share_control`` still passed, and the last two are listed as known
failures and passed with the change. As
with the attempt of section 2.16, a faster return of queue room raises the
window before a change more than the window after it, because the threads
then share ALU ports that are already close to busy.

The second attempt enlarged the integer queues of the edge build from 16 and
24 entries to 24 and 32, so that the even limits of mode 2 give each thread
12 entries of INT_A and 16 of INT_B. The MEM and FP queues were kept. The
table below gives the figures of ``make test-top-edge`` and the unit alone
from ``make synth-iq SYN_BUILD=edge``, both at 127b2a2 and with the larger
queues. Slack is the worst setup slack of the unit in picoseconds.

==============================  ==========  ==========
Measure                         127b2a2     24 and 32
==============================  ==========  ==========
``int_rate``                    3.273       3.134
``mt_rate_edge``                3.206       3.259
``mt_rate_mix_edge``            3.112       3.212
``mt_rate_mix_edge_b``          2.985       3.266
Queue-room stall cycles         76,420      63,752
``mt_miss10`` replays           0.74%       0.91%
``rename_wait_max``             6           9
Cells of ``sf_iq``              236,589     282,584
Worst setup slack               +472.1      +397.0
Wakeup-select loop slack        +1,239.9    +1,157.8
==============================  ==========  ==========

The queue-room stall cycles and the worst rename wait are taken over the
three rate tests. The rates of the rate tests rose by 2% to 9%, the most in
``mt_rate_mix_edge_b``, whose two threads stalled on queue room in more than
half of their cycles at 127b2a2. ``int_rate`` with one thread lost 4%, and
its ALU ports issued 2.03 packets per cycle against 2.12. Three edge tests
that pass at 127b2a2 failed, so the sizes were not kept. ``mt_reserve_edge``
reached 89 of 117 integer registers, ``reconf_rand_off_drain`` kept 76.8%
after an online, and in ``regs_live`` the starvation bound of the thread
select checker fired for thread 0 at time 9,815. The causes of these
failures, traced at a later revision, are given below.

Both attempts were built again at revision 0b021d6, which adds the memory
kernel set, the share window of the Safi-SMT Test Plan and the slot
accounting of section 2.18. The count taken at once was built for the main
build only, and the larger queues for the edge build only. The rate tests
ran with ``TOP_ARGS=+slots``, which also charges the slots of
``mt_rate_mem`` and ``mt_rate_mem_edge``. The table below gives the ops
renamed per cycle in the rate window and the slots of that window by cause,
in percent, from ``make test-top-main`` and ``make test-top-edge``. Other
holds checkpoints, queue inserts, serialization and credits, each under
0.3%. No row charges a slot to a register pool or to the ROB.

======================  =========  =====  ======  =======  =====  =====  =====  ======  =======  =====
Test                    RTL        Rate   Filled  Packing  Guard  Own    Lanes  Fit     No op    Other
                                                           band   limit         timing  staged
======================  =========  =====  ======  =======  =====  =====  =====  ======  =======  =====
``mt_rate``             0b021d6    4.808  80.1    12.2     0.0    0.4    6.2    0.9     0.0      0.1
``mt_rate``             at once    4.861  81.0    11.5     0.0    0.4    6.3    0.7     0.0      0.1
``mt_rate_mix``         0b021d6    4.778  79.6    13.7     0.0    0.9    3.8    1.7     0.0      0.2
``mt_rate_mix``         at once    4.883  81.4    12.8     0.0    0.6    4.0    1.1     0.0      0.1
``mt_rate_mem``         0b021d6    4.324  72.1    8.0      1.3    4.0    10.6   3.9     0.0      0.1
``mt_rate_mem``         at once    4.397  73.3    8.1      2.0    2.5    11.1   3.0     0.0      0.1
``int_rate``, main      0b021d6    4.310  71.8    0.0      0.5    0.0    12.3   2.3     12.8     0.1
``int_rate``, main      at once    4.325  72.1    0.0      0.9    0.0    12.4   1.5     13.0     0.1
``mt_rate_edge``        0b021d6    3.206  80.2    3.7      0.0    3.7    0.0    12.4    0.0      0.1
``mt_rate_edge``        24 and 32  3.259  81.5    4.7      0.0    3.7    0.0    10.0    0.0      0.2
``mt_rate_mix_edge``    0b021d6    3.112  77.8    5.5      0.1    4.9    0.0    11.6    0.0      0.1
``mt_rate_mix_edge``    24 and 32  3.212  80.3    6.6      0.2    4.0    0.0    8.8     0.0      0.0
``mt_rate_mix_edge_b``  0b021d6    2.985  74.6    3.9      0.0    7.3    0.0    14.1    0.0      0.0
``mt_rate_mix_edge_b``  24 and 32  3.266  81.6    5.0      0.0    3.7    0.0    9.5     0.0      0.1
``mt_rate_mem_edge``    0b021d6    2.848  71.2    2.9      4.9    11.2   0.0    9.8     0.0      0.0
``mt_rate_mem_edge``    24 and 32  2.861  71.5    3.0      6.5    11.6   0.0    7.4     0.0      0.0
``int_rate``, edge      0b021d6    3.273  81.8    0.0      1.6    5.7    0.0    7.4     3.5      0.1
``int_rate``, edge      24 and 32  3.134  78.3    0.0      2.7    5.6    0.0    9.8     3.5      0.1
======================  =========  =====  ======  =======  =====  =====  =====  ======  =======  =====

On the main build the count taken at once raised ``mt_rate`` by 1.1%,
``mt_rate_mix`` by 2.2% and ``mt_rate_mem`` by 1.7%. The slots it recovered
came from packing, fit timing and own limit, by at most 1.5 points each.
Packing (8% to 14%) and lanes (4% to 11%)
remain the largest losses, and neither depends on the queue count. The four
ALU ports of ``mt_rate`` issued 3.79 packets per cycle with the change,
against 3.76 at 0b021d6. The worst rename wait over the three sets went
from 9 to 10 cycles (``mt_rate_mem``).

On the edge build the larger queues raised ``mt_rate_edge`` by 1.7%,
``mt_rate_mix_edge`` by 3.2%, ``mt_rate_mix_edge_b`` by 9.4% and
``mt_rate_mem_edge`` by 0.5%. The own-limit slots of the two integer queues
fell from 3,759 to 1,256 in ``mt_rate_mix_edge_b``, and the fit timing
fell by 2.4 to 4.6 points in every test with two threads. On the memory set the MEM queue,
which kept its 24 entries, took the own-limit slots that the integer
queues gave up (6,727 of them before, 9,287 after), so that set gained
nothing. The single thread of ``int_rate`` behaves the same way. Its
own-limit slots moved from INT_B (3,859) and MEM (1,938) to MEM alone
(6,018), the guard band rose from 1.6% to 2.7% and the fit timing from 7.4%
to 9.8%, and its ALU ports issued 2.03 packets per cycle against 2.12. The
loss of 4.2% in ``int_rate`` therefore comes from the MEM queue and the fit
timing, and not from the integer queues. The worst rename wait over the
edge sets went from 7 to 9 cycles.

The steering, the packing of thread select and the guard band of
``sf_partition`` were not changed by the queue sizes. With the even limits
summing to each queue, the whole test of ``sf_partition`` (section 2.16)
holds while every thread is within its limit, so the guard band does not cut
the reach in the rate tests. This follows from the test and was not counted.
The share tests at the current revision are given in the Safi-SMT Known
Issues, sections 1 and 2.

2.18 Rename Slot Accounting
---------------------------

A rate test run with ``+slots`` charges each of the ``WIDTH`` rename slots
of every cycle of its rate window to one cause. The window is the one that
gives the test's rate figure, the rate window with several threads and the
whole run from reset with one. The monitor is bound to ``sf_engine``. It
reads the group in RN1 (``sf_ts_if``), the stall reason of every thread
(``sf_stat_if.stall``), and from the pick cycle the window of each staging
buffer and the allowances (``sf_allow_if``). A slot that holds an op is
filled. The table below gives the causes of an empty slot.

==================  =========================================================
Cause               The slot is empty because
==================  =========================================================
no op staged        no thread kept an op of its window back
packing             a thread's next op passed every check below but got no
                    slot
guard band          the free pool held the op but the thread's reach did not
own limit           the thread's headroom under its own limit was used up
queue room          the free entries of that issue queue were used up, one
                    row each for INT_A, INT_B, MEM, STD and FP
ROB                 the segment pool or the thread's segment reach was used up
integer registers   the free integer registers were used up
FP registers        the free FP registers were used up
load credits        the free load credits were used up
store credits       the free store credits were used up
checkpoints         the group held two checkpoints, or a branch of the thread
                    without a checkpoint
recovery or walk    the thread was held or killed
lanes               the lanes of the group were used up
queue inserts       the group held four inserts to the op's queue
serialization       a serializing op waited
thread state        the thread was not ACTIVE
fit timing          the stall reason named a resource that the allowances less
                    the takes of the lagging groups still held
==================  =========================================================

The cause of a thread follows from its stall reason. For slots and the
resource reasons its first op left out is checked again in the order of
section 4.3: lanes, checkpoints, then ROB, integer registers, FP
registers, issue queue, load credits and store credits. Each resource is
compared with the thread's headroom first, then with the free pool, then
with the reach, each less the takes of the groups picked since the
allowance was formed, as in the thread select checker. The reach withholds
the guard band and the unmet reserves of the other threads, and both are
charged to the guard band. An ALU op is short of queue room only when both
integer queues are, and is charged to the preferred one. A thread can
report a reason for an op that entered its staging buffer in the pick
cycle. That op was not in the window, so the thread counts as having
nothing staged, and these cases are counted apart.

Packing also covers a thread of a later rank (section 4.1) whose next op
was cut because the whole fits of the threads ahead of it would have used
the room that their actual picks left, because the monitor compares the op
with the takes of the group as assembled.

The empty slots of a cycle all go to one cause. They go to packing when
any thread's cause is packing, otherwise to the cause of the thread that
filled the last slot when it kept an op back, otherwise to the first cause
in the table among the threads that kept ops back, and to no op staged when
none did. For the packing slots the cause they would have had otherwise is
also given, and the own-limit slots are given by resource. For every stall
reason the monitor counts the thread cycles by the cause it found for the
thread. That count covers full groups too, where lanes means that the
group had no slot left.

The testbench fails the test when the causes do not sum to ``WIDTH`` times
the window cycles, when the monitor counted a different number of cycles,
or when an op of the group was not at the head of its thread's window in
the pick cycle, which would mean that the monitor reads the window in the
wrong cycle.

The same window gives the packets of each issue port per cycle and, for
each issue queue, the mean cycles from the write of an entry to its first
issue and from that issue to the free of the entry. An entry freed without
an issue (by a kill) is counted apart.

The table below gives the share of the window's slots in percent for the
causes that reach 1% in some test, from ``make test-top-main`` and
``make test-top-edge`` at revision b81ca3e. Other holds the remaining
causes (guard band, checkpoints, queue inserts and serialization, none of
them above 1.6%). No slot of these tests went to queue room, registers,
credits, ROB, recovery or thread state.

========================  ======  ======  ======  =======  =====  =====  ======  =====
Test                      Build   Filled  No op   Packing  Own    Lanes  Fit     Other
                                          staged           limit         timing
========================  ======  ======  ======  =======  =====  =====  ======  =====
``int_rate``              main    71.8    12.9    0.0      0.0    12.3   2.3     0.7
``mt_rate``               main    80.1    0.0     12.2     0.4    6.2    0.9     0.1
``mt_rate_mix``           main    79.6    0.0     13.7     0.9    3.8    1.7     0.2
``int_rate``              edge    81.8    3.5     0.0      5.7    0.0    7.4     1.6
``mt_rate_edge``          edge    80.2    0.0     3.7      3.7    0.0    12.4    0.1
``mt_rate_mix_edge``      edge    77.8    0.0     5.5      4.9    0.0    11.6    0.1
``mt_rate_mix_edge_b``    edge    74.6    0.0     3.9      7.3    0.0    14.1    0.1
========================  ======  ======  ======  =======  =====  =====  ======  =====

On the main build the packing slots come mostly from threads that got no
rank while both ranked threads stopped on their own queue headroom or on
fit timing, so the limit of two threads per group costs about an eighth
of the slots. On the edge build most empty slots are fit timing, where a
thread reported issue-queue room although the allowances less the lagging
takes still held its op. The fit is formed a cycle ahead from allowances
one cycle older (section 4.2), which this category is expected to hold,
but the monitor does not separate that from any error in its own room.

2.19 Store Data Lanes and the Edge Queues
------------------------------------------

Up to revision 557c476 the data half of a main build store took a second
dispatch lane, the lane of a slot that needed none, so a store cost two of
the six lanes and a group with stores ended early. The STD queue now takes
its writes on store data lanes of its own (section 2.7), and thread select
counts one lane per store (section 4.1). The wakeup-select loop and the
held writes of ``sf_iq`` are unchanged. ``sf_iq`` alone meets 400 MHz with a
worst setup slack of +147.6 ps and +875.4 ps on the wakeup-select loop, at
456,041 cells (``make synth-iq`` at f244f9b).

The table below gives the ops renamed per cycle in the rate window and the
slots of that window by cause, in percent, before the change (557c476) and
after it (f244f9b), from ``make test-top-main`` with ``TOP_ARGS=+slots``.
Other holds checkpoints, queue inserts and serialization.

======================  =======  =====  ======  ======  =======  =====  =====  =====  ======  =====
Test                    RTL      Rate   Filled  No op   Packing  Guard  Own    Lanes  Fit     Other
                                                staged           band   limit         timing
======================  =======  =====  ======  ======  =======  =====  =====  =====  ======  =====
``int_rate``            557c476  4.310  71.8    12.9    0.0      0.5    0.0    12.3   2.3     0.1
``int_rate``            f244f9b  4.513  75.2    6.5     0.0      4.7    0.4    0.0    13.0    0.1
``mt_rate``             557c476  4.804  80.1    0.0     12.3     0.0    0.5    6.2    0.9     0.2
``mt_rate``             f244f9b  4.903  81.7    0.0     15.5     0.0    0.9    0.0    1.7     0.2
``mt_rate_mix``         557c476  4.781  79.7    0.0     13.8     0.0    0.9    3.8    1.6     0.1
``mt_rate_mix``         f244f9b  4.831  80.5    0.0     15.4     0.0    1.4    0.0    2.5     0.2
``mt_rate_mem``         557c476  4.321  72.0    0.0     8.0      1.3    4.3    10.5   3.8     0.1
``mt_rate_mem``         f244f9b  4.419  73.7    0.0     8.7      2.7    7.9    0.0    6.9     0.2
======================  =======  =====  ======  ======  =======  =====  =====  =====  ======  =====

No slot goes to lanes after the change. The rates rose by 1.0% to 4.7%,
less than the lanes share, because most of the freed slots moved to
packing, own limit and fit timing. With one thread, ``int_rate`` now stops
more often on its queue room, seen as fit timing and guard band. In
``mt_miss10`` 0.45% of the issues were replays with 10.3% of loads missed.

The edge build has no STD queue, and its integer queues were enlarged from
16 and 24 entries to the 24 and 32 of section 2.17, so that mode 2 gives
each thread 12 entries of INT_A and 16 of INT_B. The pools of the
Safi-SMT Engine Configuration Registers changed with them. The table below
gives the figures of ``make test-top-edge`` with ``TOP_ARGS=+slots`` on the
RTL of revision b2f0be9, with the rates before measured at revision 260f840.

======================  =====  =====  ======  ======  =======  =====  =====  ======  =====
Test                    Rate   Rate   Filled  No op   Packing  Guard  Own    Fit     Other
                        16/24  24/32          staged           band   limit  timing
======================  =====  =====  ======  ======  =======  =====  =====  ======  =====
``int_rate``            3.273  3.134  78.4    3.5     0.0      2.7    5.6    9.8     0.1
``mt_rate_edge``        3.206  3.259  81.5    0.0     4.7      0.0    3.7    10.0    0.2
``mt_rate_mix_edge``    3.115  3.194  79.8    0.0     6.7      0.2    4.1    9.0     0.1
``mt_rate_mix_edge_b``  2.985  3.261  81.5    0.0     4.9      0.0    3.9    9.6     0.2
``mt_rate_mem_edge``    2.847  2.855  71.4    0.0     2.8      6.4    12.1   7.3     0.0
======================  =====  =====  ======  ======  =======  =====  =====  ======  =====

The figures repeat those of the earlier attempt in section 2.17. With the
larger queues ``reconf_rand_off_drain`` keeps 72.9% after an online (5,229
ops against 7,169), ``mt_reserve_edge`` still fails, its thread 0 never
coming within a group of its integer register limit, and ``regs_live``
passes, with no starvation report of the thread select checker.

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

In the cycle after DS, step 1 of an entry taken by a lane reads the held
lane of the dispatch group in place of the ready flop (section 2.7). The
select adds one multiplexer ahead of step 1, driven by the entry's own
written flop, so its fanout stays inside the entry. When the select was
formed from the registered lane write enables, which fan out to every entry
of the queue, the loop missed 400 MHz by 39.6 ps in the unit's own timing
(part ``sf_iq`` of ``make synth``, on a revision that was not kept).

The same grant also clears the request of the granted entry through its
issued flop and selects the issue packet, both in parallel with step 5. The sources of a queue sit in banks of eight entries, each an
instance of ``sf_iq_src``, so the grant fanout of step 4 reaches every bank.

The table below gives the loop slack measured at 2,500 ps at the slow corner
after synthesis, with ideal clocks and no wire load.

====================================  ===========  ===========================
View                                  Loop slack   Make target
====================================  ===========  ===========================
Whole unit, worst of the five queues  +912 ps      ``make synth-iq``
One integer queue, its own grants     +1,511 ps    ``make synth-iq_loop``
closed through the producer records
====================================  ===========  ===========================

The one-queue figure was measured before the spare pick was added, and the
whole-unit figure includes it. The whole-unit figure was +957 ps before the
dispatch group was held for a cycle, and +1,256 ps before the
sources were split into banks of eight entries and the packet selects moved
into modules of their own, each mapped on its own. The spare pick adds the OR
of the port's requests and a two-way select behind the picker, about 160 ps
of the loop. The one-queue view reaches 64 sources from each grant bit, against 272 in
the whole unit, so the whole unit adds about one buffer level to step 4.

4 Thread Select
===============

4.1 Slot Assignment
-------------------

Each thread offers its window, the ``WIDTH`` oldest ops of its staging
buffer. A thread's fit is the longest prefix of its window whose ops all
pass their checks as if the thread were alone in the group, and it is formed
one cycle ahead of the pick (section 4.2). A thread is eligible when the
first op of its fit also passes the shared room of the pick cycle. The
eligible thread first in the thread order of section 4.4 takes rank 0 and
fills slots from slot 0 with its fit. The other eligible threads take the
later ranks in the same order, up to ``RANKS`` ranks a group (four on the
main build, two on the edge build), and each follows the threads ranked
ahead of it.

A thread of a later rank takes its fit as far as the slots, lanes,
checkpoints, queue inserts, pools, reach and ROB segments that the whole
fits of the threads ranked ahead of it leave. The use of every prefix of
every fit is registered with the fit. For every set of up to ``RANKS - 1``
threads, the sum of their whole-fit uses and what it leaves of every limit
are formed from registers at the start of the cycle, the reach of each
thread behind the set included, as a thermometer whose bit ``j`` is set
while ``j`` more fit. Each ranked thread selects the set of the threads
ahead of it, and each prefix of its fit reads one bit of each thermometer
by its own registered use. A serializing op goes alone, so a thread whose
first op serializes takes no later rank, and a group whose rank 0 thread
starts with one holds no other thread. The pick cycle therefore holds the
shared-room check, the ranks, the set select and the slot assignment, and
no count of the window is formed in it. The cut is conservative, because a
thread ranked ahead may itself be cut short of its whole fit.

A second thread could instead be let into a group only by pools with room
for two whole groups, with no sum over the pair. Revision 2d94069 did so and
cut the rank 1 thread at its first op taking from a shorter pool. The heavy
thread of ``mt_reserve`` then reached only 110 of its 127 integer
registers, and the test failed, most likely because the integer pool is
short exactly when that thread nears its limit. The limits of the pair
were therefore kept. The table below gives the largest take of one
group, whose double is the room such a rule needs.

==================================  ==========  ==========
Pool                                Main        Edge
==================================  ==========  ==========
Integer and FP registers            6           4
Load and store credits              4           4
Entries of each issue queue         4           4
Checkpoints                         2           2
==================================  ==========  ==========

Every check of an op in a fit compares a count of the ops ahead of it in
the window with a room. The counts (ops, registers, credits, checkpoints,
queue entries and lanes ahead of each op) depend on the window alone and
are formed in parallel. Each room reaches the checks as a thermometer,
whose bit ``v`` is set while the room exceeds ``v``, so a check is one bit
picked by its count, and the smaller of two rooms is an AND of their
thermometers. These forms give the same fits as a serial count of the
window against the same room.

An ALU op goes to the preferred integer queue while the ops ahead of it that
can go there stay below that queue's room, and to the other queue after.
The preferred queue is the less occupied one unless the thread has no room
in it. The queue of every op is fixed in its fit, so a thread of a later rank
whose ALU ops meet a queue that a thread ahead of it filled stops there.

A group holds at most one branch of each thread without a checkpoint, so
that the fallback counter of the thread sees each one. A thread renames
past any number of open branches without a checkpoint. A misprediction of
one of them restores by the walk of section 2.12, and the walk of an older
branch covers the younger ones.

The staging buffer holds ``2*WIDTH`` entries as ``WIDTH`` banks of two
rows. Any run of ``WIDTH`` entries holds one entry of each bank, so the input
lanes are rotated once by the bank of the tail and written by row, and the
window is read by picking a row in each bank and rotating the banks by the
bank of the head. The staging buffer forms its next head, count and
sequence number for every length of the pick, and the end of the pick
selects one. The valid bits and decode of each window are registered, and
the next window is formed in the same way from the staged ops and the ops
arriving in the cycle, so the fits start from flops.

The picks of each thread are registered with its window, its first sequence
number and the set of threads ranked ahead of it. The group is assembled
from these registers in RN1. The run of each thread starts at the sum of
the picks of the threads ahead of it, so the rank 0 thread fills slots from
slot 0 and every later run follows the runs ahead of it. The queue and
port of each slot are formed there. The port
alternation state advances with the valid slots of the group in RN1, and
the fences are those of the pick cycle.

4.2 Fits and Room
-----------------

Each thread has its own fit stage (``sf_thread_sel_fit``). In every cycle it
forms two fits for the next pick, each with its own run of the window
checks (``sf_thread_sel_run``). The first is for the window the thread holds
if it takes nothing in this cycle. The second is for the window behind its
whole fit, against room less the use of that fit. The end of the pick
selects the one that applies. A thread that takes part of its fit at a later rank
keeps the rest of it, moved to the head of the window with its counts taken
from the end of the pick, because every count ahead of those ops only
shrinks. In the next cycle such a thread takes rank 0 only when no eligible
thread holds a whole fit, so rank 0 starts from a whole window when one is
there.

The allowances of ``sf_allow_if`` (section 2.3) cover the groups up to the
one picked three cycles before they arrive. The room that they leave after
the two groups picked since is registered as thermometers. Each allowance
less its two lagging takes is formed once as a signed difference, and every
thermometer bit compares that difference with its position. In the next
cycle the fit stage shifts them down by the takes of the group picked
meanwhile and by the thread's own takes of the cycle being picked, so the
fit of a pick starts from allowances one cycle older than the pick before
it. The take of the other thread of the cycle's group is not yet known, so
the fit may pass the reach and the pools by that take. At the pick the
registered reach and pools are shifted down by the takes of the group
picked in between, which gives them exactly. The pick checks every fit against them and
cuts it where it passes. The takes of each group are registered per thread
and as group sums at the pick, so every shift starts from registers.

The thread select checker bounds each thread's take in a group by the
allowance that its fit was formed from, which arrived two cycles before the
pick, less the thread's own takes in the four groups picked before. The rest
of a fit taken in part must fit what the first part left of that allowance.
The allowance of the cycle before the pick is not used, because the ROB
allowance of a thread at its segment limit reads zero in the third cycle
after its kill (section 2.3), and the first pick after the kill can follow
that cycle.

A new ROB segment needs one from the segment pool and from the thread's
reach, both in segments, and the room of each thread's tail segment is
carried with the takes in entries. A thread of a later rank that opens a
segment needs one more free segment, in the pool and in its reach, than the
threads ahead of it open.

Kill, hold and thread state arrive late. They gate a thread's pick only
after the ranks are set, and they gate the fits one cycle earlier. A fit is
kept for the next pick when its thread is active and neither held nor
killed now, was neither held nor killed in the two cycles before, and no
state, limit, reserve or fence changed in this cycle or the two cycles
before. A fence counts because ``sf_dispatch`` halves the INT_B limits
while an INT_B port is fenced. The table below
lists what the pipelined allowance, the fits and the late gates cost
against an allowance formed from the counts of the cycle before the pick.

==========================================  ====================================
Event                                       Cost
==========================================  ====================================
Resource given back by retire or a kill     seen by thread select three
                                            cycles later
Kill or hold of a thread                    the thread picks nothing in the
                                            three following cycles
Change of state, limit, reserve or fence    no thread picks in the three
                                            following cycles
Other thread's take in the group before     a fit that passed the shared room
the pick                                    is cut at the pick, and the thread
                                            holds the rest of it
Later-rank thread's queue steering          fixed in its fit, where a second
                                            pass could move ALU ops to the
                                            other integer queue
Part of a fit taken                         the next fit holds only the rest,
                                            and that thread yields rank 0 for
                                            one cycle
==========================================  ====================================

The table below gives the ops renamed per cycle before and after the fits,
from ``make test-top-main``, ``make test-top-edge`` and
``make test-thread_sel`` at revisions 92fbb6a, 6f3b222 and 2d94069, the
last with the two-group rule of section 4.1. At 92fbb6a ``mt_rate_edge``
stopped at cycle 965 on the allowance assertion of the thread select
checker and gave no figure.

==========================  ==========  ==========  ==========
Test                        92fbb6a     6f3b222     2d94069
==========================  ==========  ==========  ==========
``int_rate``, main          4.415       4.310       4.310
``mt_rate``, main           4.897       4.796       4.780
``mt_rate_mix``, main       not run     not run     4.751
``int_rate``, edge          3.051       3.273       not run
``mt_rate_edge``            none        3.204       not run
``rename_rate``, main unit  5.43        5.34        5.34
``rename_rate``, edge unit  not kept    3.90        3.80
==========================  ==========  ==========  ==========

The two-group rule cost the edge unit test 0.10 ops per cycle. It differs
from the pool sums of the pair only where a pool holds less than two whole
groups, which the smaller pools of the edge build often do. On the main
build ``mt_rate`` and ``mt_rate_mix`` lost about 0.03 each against revision
d95966f (4.81 and 4.78), and ``int_rate`` with one thread was unchanged.

The fits cost about 2% of the rename rate on the main build, and in the
unit test the guard band and the packing take about half each. A fit
sees its own room one cycle older than the pick, less the takes of the
groups in flight, and under the limits of ``rename_rate`` (a quarter of
every pool for each thread) the room that binds is the thread's own
issue-queue headroom. The option ``+open_iq`` of ``rename_rate`` lets each
thread fill every issue queue and separates the two costs. The table below
gives both runs of the main build at revision ddb876b with
``+group_stats``. The fits are counted over the 4,000 cycles of the window
and the groups over the whole run.

==============================================  ==========  ===========
Measure                                         Default     Open queues
==============================================  ==========  ===========
Ops renamed per cycle                           5.34        5.38
Ranked fits ending on an issue queue            1,604       253
Groups short of six ops                         2,098       2,032
Short groups with every lane used               1,518       1,589
==============================================  ==========  ===========

A fit ends on an issue queue at its own room there or at the four inserts
a group. The guard band therefore costs about 0.04 ops per cycle in this
test, and the other 0.05 of the loss against the 5.43 of the second pass
is packing. Most short groups ended at the lane limit, because a store then
took two lanes. No pool runs short in this test, and the two-group rule of
section 4.1 gave the same 5.34. A fit formed from the allowances of its own
cycle measured 5.37 in the unit test but puts the allowance inputs ahead
of the window checks in one cycle, and was not kept.

Every op with a queue entry takes one lane, a store or atomic of the main
build included, because its data half has a store data lane of its own
(section 2.7). The STD queue counts its inserts apart from the lanes, and a
group holds no more of them than ``STD_LANES`` and the four inserts of any
queue. Each store also inserts into the MEM queue, so on the main build the
MEM count binds first. With one lane per store the unit test renames 5.72
ops per cycle on the main build (``make test-thread_sel``, test
``rename_rate``).

4.3 Stall Reasons
-----------------

For each thread and cycle, thread select reports the first reason for which
the thread received fewer slots than it had ops staged. A thread that is not
active reports thread state when it has ops staged. A thread held or killed
reports recovery, and one with nothing staged reports no ops staged. A thread
that took every staged op reports none. Otherwise the reason is that of the
first op not taken. It is the reason of the op that ended the fit, the
resource of the shared room that cut it at the pick, or slots where the
threads ranked ahead of it left too little room, and a thread that was
eligible but got no rank reports slots. A thread whose fit was not kept
reports slots, and recovery in the two cycles after its kill or hold. The
reason is formed in RN1 from registers and is valid in the same cycle as the
group. The checks
of an op are ordered as in the table below, and the first that fails gives
the reason.

=====  ==================  ====================================================
Order  Reason              The op fails when
=====  ==================  ====================================================
1      serialization       it is serializing and not alone with nothing in
                           flight, or it follows a serializing op
2      slots               the group has no slot, lane or checkpoint left, or
                           it is a second branch of the thread without a
                           checkpoint in the group
3      ROB                 the thread's ROB room is used up
4      integer registers   it writes an integer register beyond the room
5      FP registers        it writes an FP register beyond the room
6      issue queue         one of its queue entries is beyond the room
7      load credits        it needs a load credit beyond the room
8      store credits       it needs a store credit beyond the room
=====  ==================  ====================================================

A thread that leaves ACTIVE renames nothing more, and its staging buffer
releases the staged ops in the next cycle. Those ops are still in flight
until the kill that ends the stop, which names the first of them as the
resume point. Thread select therefore keeps a flag per thread, set when the
buffer is released with ops in it and cleared by a kill or an init pulse,
and counts the thread as having ops staged while the flag is set. A stopped
thread thus reports thread state in every cycle from its first STOPPING
cycle up to and including its flush kill, then recovery while it is held
after the kill, and no ops staged after that. The flag is a register beside the
stall reason and does not enter the pick.

The branch cap reason (10) is no longer reported. The unit test
``stall_reasons`` of ``make test-thread_sel`` closes resources of each
thread by zero limits while one thread runs free, and compares every
thread's reason with this order. Every unit test checks in each cycle the
reason of every thread that is not ACTIVE, and ``stall_stop`` stops one
thread three times: drained with staging full, drained with staging empty,
and flushed with ops in the ROB and in staging.

4.4 Thread Order and Starvation
-------------------------------

A starving thread goes ahead of every other, the longest wait first. Then
threads go by in-flight count times weight, then round robin. A thread
counts a cycle of waiting when it is active, has ops staged, is not held,
its oldest op is not held by serialization, and it gets no slot. Any other
cycle clears the count. A thread is starving when its wait has reached the
bound in force less the thread count.

The order of a group must use the waits of its own pick cycle, which
include the services of the cycle before. Those services are known only
at the end of that cycle, too late to compare counts after them. For every
pair of threads the order is therefore formed in the cycle before for each
of the four ways that cycle can clear their two counts, and registered as
four bits. The clears of the cycle are registered beside them, and at the
start of the pick cycle each pair selects its bit by the two clears. The
in-flight counts and the round robin turn are one cycle old.

With the waits of the pick cycle, a thread whose wait reaches the bound
less the thread count is passed over at most once by each thread that was
starving with a wait as long as its own at that point. The eligible thread
first in the order takes rank 0 and always takes at least its first op, or
is stopped by a kill or hold, and either clears its count. A thread that
starts starving later always has a shorter wait. The wait is therefore at
most the bound less one. A thread yields rank 0 after taking part of its
fit only in the cycle after a service, with a wait of zero. The order
formed one cycle earlier let a thread served in the cycle before lead
again, so that under a bound of 4 with four busy threads a thread waited
six groups.

The smallest legal bound is the thread count, because every thread may
fill a group in turn. ``sf_cfg`` stores the thread count for a write of 1
up to one below it, and refuses a bound of 0 or above 32 at the apply.

The thread select checker asserts the bound in every test that binds it. It
counts a thread as ready when, in addition, its oldest op fits the room of
its fit and the shared room of the pick, because a pool held empty outside
the engine (load and store credits not yet granted) is no wait of thread
select. A cycle in which the thread is ready but may not pick because its
fit was not kept (section 4.2) neither counts nor clears the wait, because
no order serves a thread in it. The closed cycles after the thread's own
hold can be followed at once by those of an apply, and in ``regs_live``
thread 0 alone waited six cycles in this way under a bound of 5.

4.5 Timing
----------

The table below gives the worst setup slack of ``sf_thread_sel`` alone at the
slow corner after synthesis, before placement, with the unit constraints of
400 MHz and a 750 ps input and output budget, from ``make synth-thread_sel``.
The first column names the design state measured.

==================================  ============  ============  ========  ==========
State                               In to reg     Reg to reg    Cells     Worst
==================================  ============  ============  ========  ==========
Serial counts of the window         -1,978 ps     not recorded  over 40k  -1,978 ps
Thermometers, shift after rank      -1,246 ps     -1,110 ps     120,073   -1,246 ps
Room formed for every pick length   -1,195 ps     -1,068 ps     140,303   -1,195 ps
Registered room, group in RN1       +890 ps       -716 ps       153,630   -716 ps
Headroom and reach, window flops    +890 ps       -961 ps       173,249   -961 ps
Fits one cycle ahead                +60.7 ps      +509.7 ps     231,930   +60.7 ps
Two-group pools, banked staging     +84.9 ps      +657.6 ps     150,704   +84.9 ps
Pair pool sums, banked staging      +89.8 ps      +605.4 ps     189,282   +89.8 ps
Rank 0 limits as thermometers       +97.5 ps      +478.7 ps     153,226   +97.5 ps
Order from the pick cycle's waits   +64.5 ps      +430.7 ps     154,459   +64.5 ps
==================================  ============  ============  ========  ==========

The worst path with the pool shift after the rank starts at an allowance
input and passes the first-pass run of thread 0, the rank logic, a chain of
ten buffers that drives the shift of every pool thermometer by the use of
the rank 0 thread, the second-pass run of thread 3 and the count of the
pick, and ends at the registered stall reason. The buffer chain alone takes
about 500 ps. The flow buffers a net of high fanout as a chain rather than a
tree, so a late select of many room bits costs about 50 ps for every ten
loads. Forming the second-pass room for every length of the first thread's
pick (section 4.1) removes the shift from the path but not the fanout of the
rank select. With it the worst path runs from a pool allowance input through
6 cells of the first-pass run of thread 2, 18 cells of rank select that
include a chain of 11 buffers, and 15 cells of the second-pass run, to the
registered stall reason, 65 cells in all. The thermometers and the counts
formed for every room of the preferred integer queue also triple the cell
count, which layout must allow for.

The registered room of section 4.2 was measured at revision 2b6f543, with
one cycle of allowance lag. No input then reaches the picks, and the
reg-to-out and in-to-out groups meet 400 MHz with +821 ps and +735 ps. The
worst path, 71 cells with 17 buffers, starts at the staging head pointer of
thread 2 and runs through the window select (718 ps), the first-pass run
(to 1,467 ps), the rank select (to 1,975 ps) and the second-pass run (to
2,710 ps) into the next sequence number of the staging buffer (3,208 ps).

Revision 98368f8 adds the reach thermometers and the three groups of lag of
section 4.2 and registers the windows. The window select leaves the path,
but the reach and pool thermometers are shifted by the sum of every
thread's take in the group ahead, formed from four registered counts at the
start of the cycle, and that sum and shift take 928 ps. The worst path, 72
cells with 14 buffers, starts at a registered take count and runs through
them, the first-pass run of thread 0 (to 1,757 ps), the rank select (to
2,206 ps) and the second-pass run (to 2,978 ps) into the next sequence
number of a staging buffer (3,452 ps). Registering the sum of the group's
takes at the pick, as the sum of the rank 0 thread's use and the rank 1
thread's use, removes the sum from the start of the cycle. It has not been
measured yet.

Revision 7cb5474 forms the fits one cycle ahead (sections 4.1 and 4.2), so
the pick cycle holds only the shared-room check, the rank select and the
slot assignment. Revision d95966f measured the row of the fits with every
group positive (reg-to-out +572.9 ps, in-to-out +673.6 ps).

Revision 2d94069 forms each thermometer from one difference per count,
checks the rank 1 thread against the two-group pool bits of section 4.1
and banks the staging buffer. Its reg-to-out and in-to-out groups meet
400 MHz with +495.8 ps and +702.7 ps, and synthesis took 2,296 s with two
cores on a loaded machine. The worst path (35 cells) runs from an
``in_uop`` input through the decode and the window behind the fit into the
fit registers of thread 2. The table below gives the cells per submodule.
At d95966f the staging buffer and the fit stage were synthesized alone
(``make synth-unit``), and the top module is the rest of the unit total.
The last two columns are revisions ddb876b and 7724e97, described below.

====================================  ==========  ==========  ==========  ==========  ==========
Submodule                             Instances   d95966f     2d94069     ddb876b     7724e97
====================================  ==========  ==========  ==========  ==========  ==========
``sf_thread_sel`` alone               1           about 91k   39,486      77,284      42,136
``sf_thread_sel_stage``               4           90,092      56,569      57,349      56,441
``sf_thread_sel_fit`` with two runs   4           50,380      51,204      51,204      51,204
``sf_thread_sel_prio``                1           not apart   3,445       3,445       3,445
Total                                             231,930     150,704     189,282     153,226
====================================  ==========  ==========  ==========  ==========  ==========

Each fit stage holds 8,099 cells of its own and 2,351 cells in each of its
two runs. The four staging buffers are mapped one by one and range from
13,830 to 14,592 cells.

Revision ddb876b puts the pool sums of the pair back into the rank 1 limits
(section 4.1) and keeps the thermometers and the banked staging buffer, so
its function is that of d95966f. Its synthesis took 1,506 s and gives
189,282 cells, above the 173,249 of the last state before the fits, with
every group positive (in-to-reg +89.8 ps, reg-to-reg +605.4 ps, reg-to-out
+578.0 ps, in-to-out +690.5 ps). The pool sums of every pair of threads
and every prefix of the rank 1 fit are the main part of the 37,798 cells
between the top modules of 2d94069 and ddb876b.

Revision 7724e97 forms the limits that each thread's fit would leave as
thermometers and selects one set by rank 0 (section 4.1), so the picks are
those of ddb876b and the unit tests give the same logs. The rates of the
top-level tests equal the ffcd817 column of the table in section 2.16. It
gives 153,226
cells and 11,636 flops with every group positive (in-to-reg +97.5 ps,
reg-to-reg +478.7 ps, reg-to-out +623.8 ps, in-to-out +724.4 ps), and
synthesis took 1,874 s at a load average of about 20. The worst reg-to-reg
path (40 cells with 15 buffers) runs from the registered group takes
through 30 cells of the top module, which holds the shared-room check, the
ranks and the picks, into the fit registers of thread 3. Its slack is
126.7 ps less than at ddb876b.

The thread order of section 4.4, with four registered order bits for every
pair of threads and the select by the registered clears, was measured at
revision 3d597fe. It gives 154,459 cells and 11,684 flops, and every group
meets 400 MHz (in-to-reg +64.5 ps, reg-to-reg +430.7 ps, reg-to-out
+487.4 ps, in-to-out +659.5 ps). Synthesis took 2,174 s with two cores at a
load average of about 25. The worst path (36 cells with 7 buffers) runs
from an ``in_uop`` input through the decode and the window behind the fit
into the fit registers of thread 1, as at revision 2d94069, so the order
select is not on it. The worst reg-to-reg path (41 cells with 10 buffers)
runs from the registered group takes into the next sequence number of a
staging buffer.

The ranks of section 4.1, up to four a group, have not been measured. Their
first synthesis run was stopped after about 1,700 s in the SAT-based
resource sharing pass of yosys, which took 212 s for the whole unit at
revision 3d597fe. The likely cause is the variable shift of each pool
thermometer for every thread and set of threads ahead of it.
