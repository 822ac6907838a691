=======================================
Safi-SMT Engine Interface Specification
=======================================

1 Design
========

The engine sits between the decoders and the execution units of an RV64GC
out-of-order core. It accepts decoded micro-ops on per-thread input lanes,
renames them onto shared integer and FP physical register files, holds them
in a shared reorder buffer and five issue queues, and sends issue packets on
its ports. Execution units, the physical register file and the load-store
queue are outside the engine. They report completions, load outcomes,
divider state and branch resolutions back, and the engine reports retired
ops and traps. A 32-bit APB4 port holds the configuration and status
registers, which are listed in the Safi-SMT Engine Configuration Registers.

The engine has one clock (``clk``) and one synchronous active-low reset
(``rst_n``). Every output is driven from a register except where a port
table says otherwise, and every input is sampled at the rising edge of
``clk``. The APB4 port follows the APB4 timing.

2 Build Parameters
==================

Both builds use the same top module, ``sf_engine``. The table below lists
the parameters that change the ports or the protocols. Port widths below use
these names.

========================  ==========  ==========
Parameter                 Main        Edge
========================  ==========  ==========
``NUM_THREADS`` (T)       4           2
``WIDTH`` (W)             6           4
``NUM_PORTS`` (P)         10          7
``NUM_LD_PORTS``          2           2
``NUM_BR_PORTS``          2           2
``INT_PREGS``             288         192
``FP_PREGS``              224         160
``PREG_W``                9           8
``ROB_SEGS``              40          24
``SEG_ENTRIES``           8           8
``CKPTS``                 32          16
``SEQ_W``                 10          9
``SHADOW_W``              8           8
``LD_CREDITS``            48          32
``ST_CREDITS``            32          24
Move elimination          yes         no
========================  ==========  ==========

Derived widths are ``TID_W = log2(T)``, ``ROB_ID_W = log2(ROB_SEGS) + 3``,
``CKPT_W = log2(CKPTS)``, ``LAT_W = 6``, ``CAUSE_W = 5`` and
``FFLAGS_W = 5``.

3 Data Types
============

3.1 Register Names
------------------

An architectural register name (``areg_t``) has the fields below, most
significant first.

=========  =====  =============================================
Field      Bits   Meaning
=========  =====  =============================================
``valid``  1      the operand or destination exists
``fp``     1      FP register file (clear for integer)
``idx``    5      register number
=========  =====  =============================================

A physical tag (``ptag_t``) is ``{fp, preg}``, with ``preg`` of ``PREG_W``
bits. A physical source (``psrc_t``) is ``{valid, ptag}``. Integer and FP
physical register 0 always read zero and are never written.

3.2 Micro-op
------------

Each input lane carries one micro-op (``uop_t``) with the fields below, most
significant first.

============  ======  ========================================================
Field         Bits    Meaning
============  ======  ========================================================
``cls``       4       op class, table in section 3.3
``func``      6       function code, section 3.4
``src1``      7       first source (``areg_t``), the address base of memory ops
``src2``      7       second source, the data of stores and atomics
``src3``      7       third source (FP fused multiply-add only)
``dst``       7       destination
``use_imm``   1       the immediate replaces the second operand, ``src2.valid`` is clear
``imm``       32      immediate, sign-extended by the execution unit
``br_tag``    8       front-end tag of the op, returned on retire and trap reports
============  ======  ========================================================

A destination of integer register 0 allocates nothing. The program counter
and the full decode are held by the front end, which the execution units
consult by thread and sequence number.

Each source must name a register file that its class reads, as the table
below gives. The engine wakes a source only from the completions of the
files allowed for it, so an op that breaks the rule may never issue. An FP
op reads an integer register only as its first source (conversions and
moves from an integer register), and store data may come from either file.

===============================  ==================  ==================  ========
Class                            ``src1``            ``src2``            ``src3``
===============================  ==================  ==================  ========
ALU, BRANCH, MUL, DIV, SYS       integer             integer             none
LOAD                             integer             none                none
AMO                              integer             integer             none
STORE                            integer             integer or FP       none
FPU, FDIV                        integer or FP       FP                  FP
===============================  ==================  ==================  ========

3.3 Op Classes
--------------

The table below lists the op classes. Classes ``OC_STA`` and ``OC_STD`` are
never presented on an input lane; they appear in issue packets of the main
build, which splits each store and atomic into an address half and a data
half.

===========  =====  ==========================================  ==============
Class        Code   Ops                                         Latency (L)
===========  =====  ==========================================  ==============
OC_ALU       0      integer ALU, LUI, AUIPC                     1
OC_BRANCH    1      conditional branches, JAL, JALR             1
OC_MUL       2      integer multiply                            3
OC_DIV       3      integer divide and remainder                reported
OC_LOAD      4      integer and FP loads                        4 (speculative)
OC_STA       5      store address half (packets only)           none
OC_STD       6      store data half (packets only)              none
OC_AMO       7      atomic memory operations                    4 (speculative)
OC_FPU       8      FP add, multiply, fused multiply-add,       4
                    conversions, moves, compares
OC_FDIV      9      FP divide and square root                   reported
OC_SYS       10     serializing ops (fences, CSR accesses)      1
OC_STORE     11     integer and FP stores                       none
===========  =====  ==========================================  ==============

``OC_SYS`` and ``OC_AMO`` ops are serializing. They are renamed alone, and
only when their thread has no op in flight.

3.4 Function Codes
------------------

The engine interprets the function codes below and carries every other code
unchanged to the issue packet.

==============  =====  ========================================================
Code            Value  Use in the engine
==============  =====  ========================================================
``F_ADD``       0      class ``OC_ALU`` with ``use_imm`` and an immediate of
                       zero: a move (``src1`` not x0) or a zero idiom (``src1``
                       x0 or absent)
``F_SUB``       1      class ``OC_ALU`` with equal integer sources: a zero idiom
``F_XOR``       5      class ``OC_ALU`` with equal integer sources: a zero idiom
``F_FSGNJ_D``   20     class ``OC_FPU`` with equal FP sources: an FP move
``F_JAL``       40     class ``OC_BRANCH``: never mispredicts, takes no checkpoint
``F_JALR``      41     class ``OC_BRANCH``: indirect jump
==============  =====  ========================================================

The front end must give AUIPC and LUI their own function codes, so that
``F_ADD`` with no register source always means a load of the immediate.

A zero idiom maps its destination to register 0 and completes at dispatch.
In the main build a move maps its destination to the source's register and
completes at dispatch, unless the source register already has seven
mappings or is the destination of another move renamed in the same cycle,
in which case the move is issued as an ordinary op. The mappings of a
register are the op that allocated it and each eliminated move of it, each
counted until its mapping is released. The edge build issues every move.

3.5 Issue Packet
----------------

An issue packet (``pkt_t``) has the fields below, most significant first.

================  =============  ==============================================
Field             Bits           Meaning
================  =============  ==============================================
``tid``           TID_W          thread
``seq``           SEQ_W          thread sequence number
``rob``           ROB_ID_W       reorder buffer entry, returned on completion
``cls``           4              op class
``func``          6              function code from the micro-op
``src1``          1+1+PREG_W     first source tag
``src2``          1+1+PREG_W     second source tag
``src3``          1+1+PREG_W     third source tag
``dst``           1+1+PREG_W     destination tag (valid clear and register
                                 zero if the op has no destination or writes
                                 x0)
``shadow``        SHADOW_W       load shadow mask
``ckpt_valid``    1              branch holds a checkpoint
``ckpt``          CKPT_W         checkpoint number
================  =============  ==============================================

The ``shadow`` field of a load's packet holds the bits of the loads it
depends on, never the load's own bit. Each source keeps the field that it
had in the micro-op. A packet of a main
build store address half carries ``src1`` only, and a data half carries
``src2`` only. An edge build store carries both on its single port, with
class ``OC_STORE``. An atomic carries ``src1`` and its destination on load
port 0 and, in the main build, ``src2`` in a data half on the STD port. In
the edge build an atomic carries ``src1``, ``src2`` and its destination on
load port 0.

3.6 Retire Report Lane
----------------------

A retire lane (``retire_t``) has the fields below, most significant first.

============  ===========  ===================================================
Field         Bits         Meaning
============  ===========  ===================================================
``tid``       TID_W        thread
``seq``       SEQ_W        sequence number
``br_tag``    8            tag from the micro-op
``dst``       7            architectural destination (``areg_t``)
``pdst``      PREG_W       physical register now mapped to ``dst``
``store``     1            op is a store or atomic
``load``      1            op is a load or atomic
``fflags``    5            FP exception flags from its writeback
============  ===========  ===================================================

For an eliminated move ``pdst`` is the source's register, and for a zero
idiom it is register 0.

3.7 Sequence Numbers
--------------------

The engine numbers each thread's accepted micro-ops consecutively, modulo
``2^SEQ_W``, from zero after reset and after the thread comes online. After
a kill of the thread at sequence ``k``, the next op accepted for the thread
is numbered ``k``. The front end can therefore compute every op's number. Of
two ops of one thread, ``a`` is older than ``b`` when bit ``SEQ_W-1`` of
``a - b`` (modulo ``2^SEQ_W``) is set. Ops of different threads are never
ordered against each other.

4 Ports
=======

4.1 Clock, Reset and Input Lanes
--------------------------------

The table below lists the clock, reset and input lane ports.

=============  ===  ================  ===========================================
Port           Dir  Width             Description
=============  ===  ================  ===========================================
``clk``        in   1                 clock, 400 MHz
``rst_n``      in   1                 synchronous reset, active low
``in_valid``   in   T x W             lane holds a micro-op, per thread
``in_uop``     in   T x W x uop_t     micro-op per thread and lane
``in_ready``   out  T                 thread accepts its lanes this cycle
=============  ===  ================  ===========================================

The outputs that section 7 holds low in reset, ``in_ready`` among them, are
gated by ``rst_n``, so they are low from the first cycle of a reset. These
gates are the only combinational input-to-output paths of the engine.

4.2 Issue, Kill and Shadow Kill
-------------------------------

The table below lists the issue ports and the kill outputs.

==============  ===  ================  ==========================================
Port            Dir  Width             Description
==============  ===  ================  ==========================================
``is_valid``    out  P                 packet on the issue port
``is_pkt``      out  P x pkt_t         issue packet per port
``kill_valid``  out  T                 kill of the thread this cycle
``kill_seq``    out  T x SEQ_W         first killed sequence number
``skill_mask``  out  SHADOW_W          shadow bits cancelled this cycle
==============  ===  ================  ==========================================

The issue ports are numbered as below. A port executes the op classes of its
row.

====  ========  =====================================  ========================
Port  Main      Main classes                           Edge (classes)
====  ========  =====================================  ========================
0     ALU0      ALU, MUL, SYS                          ALU0 (ALU, MUL, DIV, SYS)
1     ALU1      ALU, DIV                               ALU1 (ALU, BRANCH)
2     ALU2      ALU, BRANCH                            ALU2 (ALU, BRANCH)
3     ALU3      ALU, BRANCH                            LD0 (LOAD, AMO)
4     LD0       LOAD, AMO                              LD1 (LOAD)
5     LD1       LOAD                                   ST (STORE)
6     STA       STA                                    FP0 (FPU, FDIV)
7     STD       STD                                    
8     FP0       FPU                                    
9     FP1       FPU, FDIV                              
====  ========  =====================================  ========================

4.3 Completion Inputs
---------------------

The table below lists the writeback, load, refill, divider and branch inputs.
All are sampled at the rising edge of ``clk``.

===================  ===  ==============  =========================================
Port                 Dir  Width           Description
===================  ===  ==============  =========================================
``wb_valid``         in   P               completion on the port's writeback lane
``wb_tid``           in   P x TID_W       thread
``wb_rob``           in   P x ROB_ID_W    reorder buffer entry
``wb_exc``           in   P               op raised an exception
``wb_cause``         in   P x 5           exception cause
``wb_fflags``        in   P x 5           FP exception flags
``ld_resp_valid``    in   2               load response, per load port
``ld_resp_kind``     in   2 x 2           hit (0), miss (1) or bank conflict (2)
``ld_resp_tid``      in   2 x TID_W       thread
``ld_resp_rob``      in   2 x ROB_ID_W    reorder buffer entry
``ld_resp_exc``      in   2               load raised an exception (hit only)
``ld_resp_cause``    in   2 x 5           exception cause
``refill_valid``     in   2               refill of a missed load, per lane
``refill_tid``       in   2 x TID_W       thread
``refill_rob``       in   2 x ROB_ID_W    reorder buffer entry
``refill_tag``       in   2 x ptag_t      destination written by the refill
``refill_exc``       in   2               refill raised an exception
``refill_cause``     in   2 x 5           exception cause
``div_acc``          in   1               integer divider accepted a divide
``div_acc_lat``      in   6               latency L of the accepted divide
``div_rej``          in   1               integer divider rejected a divide
``fdiv_acc``         in   1               FP divider accepted a divide
``fdiv_acc_lat``     in   6               latency L of the accepted divide
``fdiv_rej``         in   1               FP divider rejected a divide
``br_valid``         in   2               branch resolution, per branch port
``br_tid``           in   2 x TID_W       thread
``br_seq``           in   2 x SEQ_W       sequence number of the branch
``br_rob``           in   2 x ROB_ID_W    reorder buffer entry
``br_ckpt_valid``    in   2               copied from the packet
``br_ckpt``          in   2 x CKPT_W      copied from the packet
``br_mispredict``    in   2               the branch was mispredicted
``ld_grant``         in   2               each set bit grants one load slot
``st_grant``         in   2               each set bit grants one store slot
===================  ===  ==============  =========================================

4.4 Reports
-----------

The table below lists the retire and trap reports.

================  ===  ===================  ======================================
Port              Dir  Width                Description
================  ===  ===================  ======================================
``rt_valid``      out  W                    retire lane holds a retired op
``rt``            out  W x retire_t         retired op per lane
``trap_valid``    out  T                    trap report of the thread
``trap_kind``     out  T x 2                exception (0), interrupt (1), park (2)
``trap_cause``    out  T x 5                exception cause
``trap_seq``      out  T x SEQ_W            sequence number of the named op
``trap_brtag``    out  T x 8                ``br_tag`` of the named op
================  ===  ===================  ======================================

4.5 Thread Control and APB4
---------------------------

The table below lists the thread control ports and the APB4 port.

================  ===  =====  ===================================================
Port              Dir  Width  Description
================  ===  =====  ===================================================
``park_req``      in   T      park the thread (level)
``park_ack``      out  T      thread is parked (level, from the state register)
``offline_req``   in   T      take the thread offline (level)
``offline_ack``   out  T      thread is offline (level)
``irq_req``       in   T      interrupt request (level)
``irq_ack``       out  T      interrupt taken (level)
``psel``          in   1      APB4 select
``penable``       in   1      APB4 enable
``pwrite``        in   1      APB4 write
``paddr``         in   12     APB4 byte address
``pwdata``        in   32     APB4 write data
``pstrb``         in   4      APB4 write strobes
``pprot``         in   3      APB4 protection, ignored
``prdata``        out  32     APB4 read data
``pready``        out  1      APB4 ready
``pslverr``       out  1      APB4 error
``cfg_irq``       out  1      configuration interrupt (level)
================  ===  =====  ===================================================

5 Protocols
===========

5.1 Input Lanes
---------------

The lanes of one thread are filled from lane 0 up, so ``in_valid[t]`` is a
prefix. A lane transfers in a cycle where both its ``in_valid`` and the
thread's ``in_ready`` are high, and the lanes of a thread hold its ops in
program order. ``in_ready[t]`` is driven from registered state only. It is
high when the thread's staging buffer has room for ``W`` ops, the thread is
active, and the thread's kill bit is clear in that cycle. The front end may
withdraw or change lanes while ``in_ready`` is low.

In a cycle where ``kill_valid[t]`` is high, no lane of thread ``t`` is
accepted. From the next cycle the front end presents only the new path,
starting with the op numbered ``kill_seq[t]``.

Thread select gives the rename slots of each cycle to the threads in the
order of the Safi-SMT Engine Configuration Registers, section 3.9. A thread
is ready in a cycle when it is active, neither held nor killed, and its
oldest staged op is not held by serialization and fits the room that the
thread's limits and the shared pools leave. A ready thread goes without a
rename slot for at most ``STARVE_BOUND`` counted cycles in a row, where
``STARVE_BOUND`` is the bound in force (``STARVE_LIVE``). A cycle in which
the thread is not ready starts the count again. The three cycles after the
thread's own kill or hold, and after a change of thread state, limit,
reserve or fence, are not counted and do not start the count again.

The table below gives the legal bounds of each build. A write of 1 up to
one below the smallest legal bound stores the smallest legal bound, and a
read then returns it. A write of 0 or above 32 is stored as written, and
the next apply is refused with ``RANGE``.

==========  =====================  ====================
Build       Smallest legal bound   Largest legal bound
==========  =====================  ====================
Main        4                      32
Edge        2                      32
==========  =====================  ====================

5.2 Issue Packets and Latency
-----------------------------

An op selected in cycle ``S`` is on its port in ``S+1``. An op of fixed
latency ``L`` (section 3.3) has its result written into the register file at
the end of cycle ``S+L``, and a dependent op can be on a port from ``S+L+1``.
The engine guarantees that no two results of one port are written in the same
cycle, including divider results at their reported latency.

The execution units drop a packet in the two cases below:

* in any cycle from the one it is on the port until its op completes,
  ``kill_valid[tid]`` is high and ``seq`` is at or after ``kill_seq[tid]``;
* in the cycle it is on the port, ``shadow`` and ``skill_mask`` share a set
  bit.

The shadow kill applies only to packets on the ports. A packet that was
already on its port when the bit was set cannot depend on the cancelled
load, and the engine reuses shadow bits while such packets still carry old
copies of them. A dropped packet produces no writeback, load response or
divider report. A resolution of a branch that a kill removed in the same or
an earlier cycle may still arrive and is ignored (section 5.8).

5.3 Kill Bus
------------

A kill of thread ``t`` drives ``kill_valid[t]`` for one cycle with the first
killed sequence number on ``kill_seq[t]``. Every op of the thread at or after
that number is removed from the engine, and the execution units and the
load-store queue drop theirs. Kills of different threads can go out in the
same cycle and are independent. A thread can be killed again in the next
cycle, at an older point. The kill events and their timing are given below.

==========================  =======================================  ==========================
Event                       Kill sequence number                     Kill cycle
==========================  =======================================  ==========================
Mispredicted branch         ``br_seq + 1``                           two cycles after ``br_valid``
Exception                   the excepting op                         when it is the oldest op
Refetch (cause 31)          the excepting op                         when it is the oldest op
Interrupt                   the oldest unretired op                  at the next retire boundary
Park or offline flush       the next unretired op                    when the stop completes
==========================  =======================================  ==========================

When events of one thread meet in one cycle, the oldest kill point wins.

5.4 Shadow Kill
---------------

A load selected in ``S`` has its response on the ``ld_resp`` lane of its port
in ``S+4``. On a miss or a bank conflict, the engine sets the load's shadow
bit on ``skill_mask`` in ``S+5``. Packets that depend on the load carry the
bit and are dropped under section 5.2, so every dependent is cancelled within
two cycles of the miss. The engine also sets on ``skill_mask`` the bit of a
load whose own packet was dropped, and may set a bit that no packet carries.
On a bank conflict the engine issues the load again later, with the same
``tid``, ``seq`` and ``rob``.

5.5 Writeback and Exceptions
----------------------------

Each completion input marks its op complete. The completing input of each
class is given below.

====================  ===========================================  ================
Op                    Completion                                   Cycle
====================  ===========================================  ================
ALU, MUL, FPU, SYS    ``wb`` lane of its port                      ``S+L+1``
DIV, FDIV             ``wb`` lane of its port                      ``S+L+1``
Branch                ``br`` lane (port ALU2 or edge ALU1 is lane  ``S+2``
                      0, the other branch port lane 1)
Load, atomic address  ``ld_resp`` hit, or ``refill`` after a miss  ``S+4`` or later
Store halves          ``wb`` lane of the STA, STD or ST port       ``S+2``
====================  ===========================================  ================

A main build store or atomic completes when both halves have completed. An
exception of either half marks a store or atomic, and the kill does not wait
for the other half. The
writeback lanes of the load ports are not used and must be held low.
``wb_exc`` or ``ld_resp_exc`` or ``refill_exc`` marks the op with its cause.
An excepting op does not retire. When it becomes the oldest op of its thread,
the thread is killed from it and a trap report names it, except for cause 31
(refetch), which kills with no trap report. A completion that names an op
that has been killed is ignored.

5.6 Loads and Refills
---------------------

Every load packet that is not dropped has exactly one response, in ``S+4``.
A hit writes the destination in ``S+4`` and completes the load. A miss hands
the load to the load-store queue, which later writes the destination and
drives ``refill_valid`` with the load's thread, entry and destination tag in
the same cycle. A load without a destination register is refilled with
register zero. The engine wakes the destination's consumers from the refill.
The load-store queue sends no refill for a load that a kill has removed. A
bank conflict completes nothing.

5.7 Dividers
------------

A divide packet reaches its divider in ``S+1``. In ``S+2`` the divider drives
exactly one of ``div_acc`` (with ``div_acc_lat``) or ``div_rej``. The latency
``L`` lies between 6 and 36 for the integer divider and between 8 and 36 for
the FP divider, and the result is written at the end of ``S+L``. A divider
that holds a divide accepted in ``S`` is busy, and rejects a packet that
arrives before ``S+L``. A divider may reject a divide in any cycle, also
while idle. The engine then issues the rejected divide again.
A killed divide frees its divider, and sends no writeback. The FP divider
uses ``fdiv_acc``, ``fdiv_acc_lat`` and ``fdiv_rej`` in the same way.

5.8 Branch Resolution
---------------------

A branch packet that is not dropped is resolved on its branch lane in
``S+2``. The resolution copies ``tid``, ``seq``, ``rob``, ``ckpt_valid`` and
``ckpt`` from the packet and completes the branch. With ``br_mispredict`` set,
every younger op of the thread is killed from ``br_seq + 1`` (section 5.3) and
the branch itself retires normally. A resolution can arrive for a branch that
a kill removed in the same or an earlier cycle; the engine ignores it.

5.9 Load and Store Credits
--------------------------

The load-store queue has ``LD_CREDITS`` load slots and ``ST_CREDITS`` store
slots. After reset the engine holds no credits. The load-store queue grants
its free slots through ``ld_grant`` and ``st_grant``, one slot per set bit,
and grants a slot again each time it frees one that it filled. The engine
never sends more slot-filling packets than it holds credits. While the
credits it holds are fewer than the active threads can still take under
their limits, the engine may leave up to ``W`` of them unused.

A packet fills a slot when it is on its port in a cycle where it is not
dropped. The first such packet of a load or atomic fills a load slot, and the
first such packet of a store address half (main) or store (edge) fills a
store slot. The slot then belongs to the load-store queue, even if a kill
drops the op in flight afterwards. Later packets of the same op, after a bank
conflict, use the same slot. A main build data half fills nothing, and the load-store queue
drops a data half whose address half it never received. That happens only
for a store that is being killed, so the data half needs no completion. The load-store queue
frees a load slot when the load retires or is killed, and a store slot when
the store has been committed after its retire report or is killed. The
engine returns to itself the credit of an op killed before a slot-filling
packet left, so every credit is returned by exactly one side.

5.10 Retire Report
------------------

Up to ``W`` ops retire per cycle, across threads. ``rt_valid`` is a prefix of
the lanes, and the lanes of one thread hold its ops in program order. Each
thread retires in program order. A retired op's destination mapping is
committed, and a retired store may be committed by the load-store queue. A
retire report never holds an op at or after a kill point of the same cycle,
and never holds an op that the kill of a mispredicted branch of its thread
will remove.
Retire fills all ``W`` lanes when that many ops are ready, except that in
one cycle of every four, while the walker needs release lanes, at most
``W-2`` of the ops it retires may release a register or decrement an
occupancy count (Safi-SMT Engine Microarchitecture, section 2.12).

5.11 Trap Report
----------------

A trap report drives ``trap_valid[t]`` for one cycle, in the same cycle as
the kill of thread ``t`` that it explains, with ``trap_seq[t]`` equal to
``kill_seq[t]``. The kinds are given below.

==========  ====  ==================================================  ================
Kind        Code  Named op                                            Cause
==========  ====  ==================================================  ================
Exception   0     the excepting op                                    its cause
Interrupt   1     the oldest unretired op, the resume point           zero
Park        2     the next unretired op, the resume point             zero
==========  ====  ==================================================  ================

An op is in flight from the cycle in which its lane is accepted, so the
named op of an interrupt or a park can still be ahead of dispatch. Its
``trap_brtag`` is then the ``br_tag`` that it was accepted with. When the
thread has no op in flight, the named op is the next sequence number the
thread would use, and ``trap_brtag`` is zero.

5.12 Thread Control
-------------------

``irq_req[t]`` is a level. The engine takes it at the next retire boundary of
thread ``t``, which kills the thread from its oldest unretired op with an
interrupt trap report, and then holds ``irq_ack[t]`` high until
``irq_req[t]`` falls. If the completion that marks the oldest op with an
exception arrives before the first cycle in which ``irq_req[t]`` is high,
the exception is reported first and the interrupt is taken after it.
Otherwise the interrupt may be taken first, and the op runs again after it.
An interrupt is taken only while the thread is ACTIVE. A request on a thread
that is stopping, parked, releasing or offline waits, with ``irq_ack[t]``
low, until the thread is active again. A request that falls before it is
taken is not taken.

``park_req[t]`` and ``offline_req[t]`` are levels. The state of each thread
and the stop mode are described in the Safi-SMT Engine Configuration Registers. A thread that
is asked to stop takes no new ops and ``in_ready[t]`` falls. In drain mode its
ops retire until none is left or the drain bound expires. Every stop then
ends with a kill at the next unretired op, and a park also gives a park trap
report naming it as the resume point. ``park_ack[t]`` rises after that kill
and is high in exactly the cycles in which the thread is PARKED, so it is
never high together with ``in_ready[t]``. When ``park_req[t]`` falls, the
thread becomes active again, and the first cycle in which ``park_ack[t]`` is
low is the first in which ``in_ready[t]`` can be high. The front end resumes
from the named op.

After its kill, a thread going offline returns its committed registers to
the free lists, and then ``offline_ack[t]`` rises. ``offline_ack[t]`` is high
exactly while ``offline_req[t]`` is high and the thread is offline, so a
thread that the SMT mode alone keeps offline does not raise it. When ``offline_req[t]``
falls and the SMT mode allows the thread, it comes online with every
register zero, its numbering restarts at zero, and ``offline_ack[t]`` falls.
If ``park_req[t]`` is high at that point, the thread goes to PARKED without
an ACTIVE cycle, ``in_ready[t]`` stays low, and it resumes from sequence
number zero when ``park_req[t]`` falls.
A stop or restart of one thread never stalls, kills or changes another
thread.

The request levels can change at any time, also before the acknowledge.
Whether a stop gives a park trap report is decided as its flush begins, and
where the thread goes is decided after the flush, so the two can differ:

* a park flush gives its trap report even if ``park_req[t]`` falls during
  the stop, and the thread then returns to ACTIVE and resumes from the
  named op;
* a flush that began for offline gives no park trap report. If
  ``offline_req[t]`` falls during it while ``park_req[t]`` is high, the
  thread parks with its registers, and its resume point is ``kill_seq[t]``
  of the flush.

The front end therefore resumes a stopped thread from the ``kill_seq[t]`` of
its last kill, which the park trap report repeats when there is one.

A thread that a mode change or a falling ``offline_req[t]`` brings online
stays offline, with ``in_ready[t]`` low, until every thread holds no more of
any resource than its limit in force. The rule and its timing are given in
the Safi-SMT Engine Configuration Registers, section 5. After a lowered
limit, the change therefore lasts until the threads above their new limits
have retired the excess, and the thread finds its reserves free when it
comes online. Rename still waits for a free register when an allowance
grants one that the free list does not yet hold, and no register is ever
allocated twice.

A killed divide keeps its divider, and its port's busy flag, until its
reported latency runs out, so a fence of that port can complete up to 36
cycles after the kill.

5.13 APB4
---------

The APB4 port has no wait states. ``pready`` is high in every access phase
after reset, and ``prdata`` and ``pslverr`` are valid with it. ``pslverr`` is
set for an unmapped address, a write to a read-only register and a refused
write, and such a write changes nothing except the error register. Writes
honour ``pstrb`` per byte. The registers are listed in the Safi-SMT Engine
Configuration Registers.

5.14 Latencies
--------------

The latencies below are the only ones that the engine fixes, and the only
ones that a testbench may check by exact cycle count. ``S`` is the cycle in
which an op is selected for issue. Rows marked as input are obligations of
the execution units and the load-store queue, which the engine relies on.

=======================  ============================  ============================  ==============
Event                    From                          To                            Latency
=======================  ============================  ============================  ==============
Issue packet             selection (``S``)             packet on its port            ``S+1``
Fixed-latency result     selection (``S``)             ``wb`` lane (input)           ``S+L+1``
Store halves             selection (``S``)             ``wb`` lane (input)           ``S+2``
Load response            selection (``S``)             ``ld_resp`` lane (input)      ``S+4``
Shadow kill              miss or bank conflict         ``skill_mask`` bit            ``S+5``
                         answer in ``S+4``
Branch resolution        selection (``S``)             ``br`` lane (input)           ``S+2``
Divider report           selection (``S``)             ``div_acc`` or ``div_rej``    ``S+2``
                                                       (input)
Mispredict kill          ``br_valid`` with             ``kill_valid``                two cycles
                         ``br_mispredict``
Trap report              the kill it explains          ``trap_valid``                same cycle
Kill cycle input         ``kill_valid[t]``             ``in_ready[t]`` low           same cycle
Thread state             request level first           new state, ``in_ready[t]``    second cycle
                         sampled, ``MODE`` access      low when it stops             after
=======================  ============================  ============================  ==============

Every other latency is free or only bounded, as given below. A test that
aims at a coincidence with one of them must find the cycle in each run by
watching for it, or sweep its offset, and count the coincidences it
reached. The change bound is the 1,500 cycles of the Safi-SMT Engine
Configuration Registers, section 3.2. The progress bound is the 3,000
cycles within which the testbench requires every running thread that is
not stopped to retire again.

=======================  ============================  ============================  ==================
Event                    From                          To                            Bound
=======================  ============================  ============================  ==================
Exception or refetch     excepting op oldest and       ``kill_valid``                progress bound
kill                     complete
Trap after a refill      ``refill_valid`` of an        ``trap_valid``                progress bound
                         excepting oldest load
Retire                   op complete                   retire report                 progress bound
Restart after a kill     ``kill_valid[t]``             ``in_ready[t]`` high          progress bound
Interrupt                ``irq_req`` high, thread      kill and trap report at       change bound
                         active                        the next retire boundary
Park                     ``park_req`` rises            park kill, ``park_ack``       change bound
Offline                  ``offline_req`` rises         flush kill, ``offline_ack``   change bound
Unpark and online        request falls                 acknowledge falls             change bound
Acknowledge release      request falls                 ``park_ack``,                 four cycles
                                                       ``offline_ack`` or
                                                       ``irq_ack`` low
Register release         retire or walk of the op      register free again           free, all back
                                                                                     once idle
Credit return            kill before a slot-filling    credit usable again           free, all back
                         packet                                                      once idle
Walk after a kill        ``kill_valid[t]``             first walker clear of an      at least two
                                                       entry of the thread           cycles
Tail room after a kill   ``kill_valid[t]``             ``tail_room[t]`` of           zero in the next
                                                       ``sf_rob_ds_if`` formed       cycle, formed
                                                       after the kill                after the kill
                                                                                     within two cycles
=======================  ============================  ============================  ==================

The two rows on the walker and the tail room describe ``sf_rob`` inside the
engine. A zero room errs on the safe side, and thread select picks nothing
for a killed thread in the three cycles after its kill.

5.15 Register Counts
--------------------

Every physical register other than register 0 of its file is in exactly one
of three states. It is free in its free list, mapped, or awaiting release. A
mapped register is the destination of an op in flight or is named by an
alias table entry of a thread that is not OFFLINE. A register whose last
mapping is released awaits release for one cycle and is then free.

The engine keeps two counts per register file. The occupancy of thread
``t`` is read through APB at ``0x600 + 0x80*t + 4*r``, with ``r`` 1 for the
integer file and 2 for the FP file (Safi-SMT Engine Configuration
Registers, section 2). The free count is the number of registers in the
free list, which ``sf_freelist`` reports to the allowances on
``sf_regcnt_if`` and which is read at ``FREE_IREG`` (0x04C) and
``FREE_FREG`` (0x050). The table below gives what each count holds.

==========  ===================================================================
Count       Content
==========  ===================================================================
Occupancy   every op of the thread in RN1 or RN2 that writes the file and is
            not a zero idiom, and every op past RN2 that allocated a register
            of the file and has neither retired nor been released by the walker
Free count  the registers of the file less register 0, less the mapped
            registers and those awaiting release
==========  ===================================================================

A zero idiom and an op whose destination is ``x0`` are never counted. An
eliminated move is counted in RN1 and RN2 only, because it is found in
RN2. A killed op that had allocated stays counted until the walker releases it.
A retired op leaves the occupancy, and its register stays mapped by the
committed table, so the committed registers of a thread never count in its
occupancy. A parked thread therefore reads zero while it keeps up to 63
registers.

A thread is drained when every op it accepted has retired or been killed,
and the walker has released the registers of its killed ops. The walker's
releases are not visible at the ports. A PARKED or OFFLINE thread is always
drained. A thread that has never been killed since it came online, or whose
killed ops the walker has passed, is drained from the cycle of the retire
report of its last accepted op. A count is exact only for a drained thread,
and with the lag of the table below.

=====================================  =====================================
Drained from cycle ``d``               Exact in a read whose setup phase is
=====================================  =====================================
Occupancy of the thread                ``d+2`` or later
Free count, every thread drained       ``d+2`` or later
PARKED or OFFLINE, ``d`` the first     ``d+1`` or later
cycle in the state
=====================================  =====================================

Before that, a read may still include the last registers released. While a
thread has ops in flight its occupancy is bounded by its limit in force,
and a read is only a sample. An end-of-test check must therefore wait until
each thread is drained by this definition. A quiet interval without
retires is not enough, because an op that waits on a refill held by the
load-store queue keeps every younger op of its thread counted.

Once every thread is drained, the free count of each file follows from the
committed tables alone. Here ``N(t)`` is the number of distinct registers
other than register 0 that the committed table of thread ``t`` names in
that file, over ``x1`` to ``x31`` for the integer file and ``f0`` to
``f31`` for the FP file.

    free count = registers of the file - 1 - sum of ``N(t)`` over the
    threads that are ACTIVE or PARKED

An OFFLINE thread adds nothing, because its committed registers were
returned before ``offline_ack[t]`` rose. A thread maps every register to
register 0 after reset and when it comes online, so ``N(t)`` starts at
zero. A retire report with ``dst`` set makes ``pdst`` the committed mapping
of ``dst``, so ``N(t)`` can be followed from the retire reports of the
thread since it last came online. The table below gives the terms of each
build.

============  ============  ============  ===========================================
Build         Integer       FP            ``N(t)``
============  ============  ============  ===========================================
Main          287 - sum     223 - sum     at most 31 and 32. Zero idioms map to
                                          register 0, and eliminated moves share
                                          the register of their source.
Edge          191 - sum     159 - sum     the entries that do not name register 0,
                                          at most 31 and 32. Zero idioms map to
                                          register 0. There is no move elimination.
============  ============  ============  ===========================================

With every thread that is not OFFLINE holding 31 and 32 distinct registers,
the free counts are those of the speculative pools of the Safi-SMT Engine
Configuration Registers, section 4, plus 31 and 32 for each thread that is
OFFLINE.

6 Simultaneous Events
=====================

Where two requests meet on one resource in one cycle, the outcome is given
below.

==========================================  =================================================
Requests in one cycle                       Outcome
==========================================  =================================================
Kill and shadow kill of one packet          the packet is dropped
Kill and any completion of one op           the completion is ignored
Kill and load response of one load          the response is ignored, no replay
Kill and divider accept of one divide       the accept is ignored, the divider drops it
Two mispredictions of one thread            one kill, at the older point
Events of different threads                 independent kills and reports in that cycle
Exception and interrupt at one boundary     the exception first, the interrupt after it
Retire and kill of one thread               retire holds only ops older than the kill point
Grants and any other event                  every grant bit is counted
Two refills, or a refill and a response     independent
Interrupt and a stop of one thread          the interrupt waits until the thread is active
Park flush and ``park_req`` falling         report given, the thread returns to ACTIVE
Offline flush and ``offline_req`` falling   no report, the thread settles by its requests
Mode change and a request of one thread     the change completes once the thread settles
Second change while one is in progress      refused with the BUSY error, nothing changes
Allowance and an empty free list            rename waits for a free register
==========================================  =================================================

7 Reset
=======

While ``rst_n`` is low the engine accepts no transfer on any port:
``in_ready``, ``is_valid``, ``kill_valid``, ``skill_mask``, ``rt_valid``,
``trap_valid``, the acknowledges, ``pready``, ``pslverr`` and ``cfg_irq`` are
low, and the inputs are ignored. The first cycle after reset is the first
cycle in which ``rst_n`` is high. In it, the engine is in SMT mode 1 with
thread 0 active and every other thread offline, every register of every
thread maps to register 0, the free lists hold every other register, the
engine holds no load or store credit, and every port accepts a transfer:
``in_ready[0]`` is high, an APB4 access completes, and grant bits are
counted.
