=============================
Safi-SMT Engine Design Review
=============================

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete
failing case and changed the plan. A second reading of the plan later added
the cases of section 2. Every row names the test or run that covers it, and
a row without one says so.

1.1 First Review
----------------

The table below lists the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A divide with no speculative source is freed at pick. The divider
       rejects it as busy two cycles later and nothing is left to re-arm.
     - High
     - Divides stay in their queue until the divider accepts them.
     - ``test-iq`` (divide kept until accepted, rejected divide re-armed), ``test-sched`` (``test_divider_reject``, ``test_cex_div_confirmed_at_pick``), top-level ``div_stress``
   * - R2
     - Three moves of one register in one group, or moves in two groups in
       flight, each see a count below seven and wrap the 3-bit count.
     - High
     - Elimination checks the count plus the increments still pending, and
       every change to one count in a cycle is merged.
     - ``test-rat`` (moves of one register in one group and in two groups, set and increment in one cycle), ``test-freelist`` (merged count updates)
   * - R3
     - A mispredicted branch completes at the head with completed wrong-path
       ops behind it, and all of them retire before the kill.
     - High
     - A mispredicted branch completes in the cycle in which its resolution
       raises its kill, so the kill point masks every op behind it from the
       first cycle in which retire can pick the branch, and retire stops
       short of every kill raised in its pick cycle.
     - ``test-rob`` directed tests ``r3`` and ``mispredict_burst``, assertions ``a_pick_before_branch_kill`` and ``a_rt2_not_killed``
   * - R4
     - An older branch mispredicts during the forward walk of a younger one
       while new ops reuse entries behind the walker, so entries are walked
       twice or never.
     - High
     - The walker keeps per thread the entries it has not walked, and a new
       kill adds only those.
     - ``test-rob`` directed test ``r4``
   * - R5
     - A consumer in DS reads a busy entry in the cycle its load's hit or
       miss is acted on, and keeps a dead shadow bit or escapes the cancel.
     - High
     - The DS lookup takes the wakeups of its own cycle and the clears and
       cancels of the cycle before, and the queue applies the clears and
       cancels of the write cycle to the entry it writes.
     - ``test-iq`` (cancel, clear and grant in the write cycle), ``test-sched`` (``test_cex_ds_clear``, ``test_cex_ds_cancel``: lookup in and after the outcome cycle, ``test_cex_ds_wake_bypass``)
   * - R6
     - Ops of a killed thread in TS to RN2 are dropped without giving back
       their registers, reservations or checkpoints.
     - High
     - Killed ops are dropped before they pop, write or take a checkpoint,
       and their takes are given back at once.
     - ``test-rat`` (kill in RN1 and RN2 pops nothing), ``test-thread_sel`` scenario ``r6_kill_giveback``, top-level ``branch_storm``
   * - R7
     - A load or store killed before it issues holds a credit that the
       load-store queue never sees.
     - High
     - The engine returns the credit of an op killed before a slot-filling
       packet left.
     - ``test-iq`` (credit returns on kill), ``test-thread_sel`` scenario ``r7_credit_return``, top-level ``mem_credit``
   * - R8
     - A move whose source count is seven must execute, but it was charged
       nothing at TS and nothing after TS may stall.
     - High
     - Every move is charged as an ordinary op, and an eliminated move gives
       the charge back in DS.
     - ``test-rat`` (a move whose source count is seven executes)
   * - R9
     - A backward walk of 300 ops keeps its thread from renaming for up to
       150 cycles.
     - Medium
     - Backward walks go first. The cap of 32 ops past an unresolved branch
       without a checkpoint was removed, because the thread behind it waited
       on the branch's operands past the 32-cycle bound, so a walk can again
       reach back as far as the thread's ROB limit. The walk holds only the
       mispredicted thread. The interface fixes no walk rate, so the tests
       bound the recovery at the rate of this finding.
     - ``test-thread_sel`` scenario ``branch_cap`` (branches renamed past an
       open branch without a checkpoint), top-level ``branch_walk``,
       ``moves_walk``, ``calls_walk``, ``mt_walk``, ``mt_walk_traps`` and
       ``mt_branch_cap*`` (rename wait of every thread measured),
       ``mt_walk_long``, ``mt_walk_deep`` and ``mt_walk_long_edge`` (walks
       from the ROB limit past two open branches holding the checkpoints,
       up to 298 ops on the main build with the thread renaming again
       within 63 cycles against a bound of 152, and up to 122 ops within 49
       cycles against 64 on the edge build)
   * - R10
     - An older checkpointed branch resolves during a younger backward walk,
       and the following forward walk releases walked entries again.
     - High
     - Same walk bookkeeping as R4, and table writes still owed by an
       interrupted backward walk are dropped.
     - ``test-rob`` directed test ``r10``
   * - R11
     - A tag-broadcast wakeup-select loop takes about 3.6 ns at the slow
       corner against a 2.5 ns cycle.
     - High
     - One-cycle producers wake their consumers through a producer-entry
       record, and every other wakeup is a registered tag broadcast.
     - ``make synth-iq``: the loop closes with +1,256 ps at the slow corner with the spare pick of section 2.13 of the microarchitecture
   * - R12
     - Thread select that reads counts including the previous group forms a
       loop of about 7 ns through the allowance arithmetic.
     - High
     - Allowances come from registered counts, and thread select subtracts
       the exact takes of the groups not yet counted.
     - ``make synth-thread_sel``: -1,195 ps after two attempts, a missed target (see the known issues)
   * - R13
     - A divider result announced two cycles ahead collides on its port's
       writeback with an op picked earlier.
     - High
     - The divider reports its completion cycle when it starts, and the
       result slot is reserved.
     - ``test-sched`` (``test_slot_reservation``, ``test_mul_slot``)
   * - R14
     - Reserves counted committed registers, so a reserve was met with no
       usable register and the thread starved.
     - High
     - Occupancy counts only registers of unretired ops, and reserves are
       checked against the speculative pools with floors.
     - ``test-thread_sel`` scenarios ``random_shared`` and ``case4_guard_band``, top-level ``mt_reserve_fill`` and ``mt_reserve_edge_fill`` (one thread takes its whole limit while the others rename from their reserves)

1.2 Second Reading
------------------

The table below lists the cases of the second reading of the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A thread that becomes active gets a reserve that other threads
       already occupy, so it either pops an empty free list or waits behind
       another thread's misses.
     - High
     - A new or raised reserve is charged against the other threads at once, and the thread renames from it only while the free entries cover every unmet reserve.
     - ``test-thread_sel`` scenario ``case1_new_reserve``, top-level ``reconf_mode`` and ``reconf_park`` (threads come online and unpark under traffic)
   * - S2
     - The walker returns register charges of killed ops while eliminated
       moves still hold the registers, so thread select sees free registers
       that the free list does not have.
     - High
     - The register take is also capped by the real free-list count less the
       registers promised to groups not yet popped.
     - ``test-thread_sel`` scenario ``case2_move_pin``
   * - S3
     - A drained thread keeps accepted ops in staging, which run again after
       unpark or run for the next tenant.
     - High
     - Every stop ends with a kill at the next unretired op, which empties
       staging, and that op is the resume point.
     - ``test-rob`` (configuration flush of an empty thread), ``test-cfg`` (park and offline end with a flush), top-level ``reconf_park``, ``reconf_off_drain`` and ``reconf_off_flush`` (no op lost or run twice across the stop)
   * - S4
     - The guard band is larger than the smallest legal limit and reserve,
       so a thread at its floor can never rename.
     - High
     - Each thread's exact lagging takes are subtracted from its own
       headroom and reserve, and only the shared part takes the worst case.
     - ``test-thread_sel`` scenario ``case4_guard_band``, top-level ``mt_reserve_fill`` (MEM queue limit and reserve at the floor of one)
   * - S5
     - A load replayed after a bank conflict fills a second load-store queue
       slot with one credit, and both halves of a store may return one
       credit.
     - High
     - The first undropped packet fills the slot, replays reuse it, and a
       store's address half alone fills a store slot.
     - Interface specification, section 5.9; top-level load-store queue model checks every slot fill against the credits (``mem_stress``, ``mem_credit``)
   * - S6
     - A thread within its queue limit waits behind another thread's miss
       for about 100 cycles, past the 32-cycle bound.
     - High
     - The limits of the active threads may not sum past a pool, checked at
       apply and at activation.
     - ``test-cfg`` (apply refused when limits sum past a pool), ``test-thread_sel`` scenario ``case6_limit_sum``, top-level ``reconf_apply`` and ``reconf_mode_pool`` (refused applies and mode writes), rename wait measured in every multithreaded test

1.3 Top-Level Findings
----------------------

The multithreaded and reconfiguration tests at the top level found the
faults below in the plan. Each fix was reviewed against the cases of the
earlier tables before it landed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - Every atomic takes a store credit at thread select, but the load-store
       queue grants back only the load slot it fills, so after the build's
       store credits have leaked the thread stops.
     - High
     - An atomic takes a load credit only, at thread select and in the ROB's
       store-credit count.
     - Top-level ``atomics_base`` and ``atomics_stress``, credit-flow
       assertions in the dispatch checker
   * - T2
     - A park or interrupt names as its resume point an op still ahead of
       dispatch, whose branch tag the ROB does not hold.
     - Medium
     - A per-thread table keeps the branch tag of every accepted op until
       dispatch.
     - Top-level ``reconf_park``, ``reconf_irq``, ``reconf_steady_park``;
       ``test-rob`` (tag table against a queue model)
   * - T3
     - A thread brought online by a mode change finds the free lists held by
       a thread still above its lowered limit, and waits 141 cycles to
       rename.
     - High
     - A thread stays offline, with the change in progress, until every
       thread is within its limits in force, and a ``MODE`` write whose
       limits pass a pool is refused with ``LIMIT_POOL``.
     - Top-level ``reconf_mode_pool``, ``reconf_mode``, ``regs_errors``;
       Murphi invariant that the free list covers every unmet reserve
   * - T4
     - Under continuous mispredictions on other threads an offline release
       never reaches the walker, so the change has no bound.
     - Medium
     - A pending offline release takes the walker at least one cycle in
       four.
     - Walker assertion in the ROB checker; top-level ``reconf_off_walk``
       and ``reconf_off_walk_drain``
   * - T5
     - ``park_ack`` rises a cycle after the thread leaves PARKED, so it is
       high together with ``in_ready``.
     - Low
     - ``park_ack`` follows the PARKED state directly.
     - Top-level ``reconf_offline_to_park``
   * - T6
     - A port idles while its sibling has several ready ops bound to it,
       which holds the rename rate below the ALU ports' capacity.
     - Medium
     - A port with no request of its own takes the youngest ready op of its
       sibling while the sibling takes an older one.
     - ``test-iq`` spare-pick scenario, assertion that two ports never grant
       one entry, top-level ``mt_rate`` (rate still missed, see the known
       issues)
   * - T7
     - A fence of ALU port 2 or 3 leaves INT_B one port, but a thread whose
       INT_A room runs out still fills INT_B, so the open port saturates while
       the INT_A ports wait and the unnamed threads fall to 56% to 76%.
     - Medium
     - While an INT_B port is fenced and INT_A keeps two open ports, every
       thread's INT_B limit is taken at half, and ALU ops prefer the queue
       with fewer entries per open port.
     - Top-level ``reconf_steady_fence`` (87% or more),
       ``reconf_share_fence`` (75.1%, listed)
   * - T8
     - Retire is capped at four lanes for every thread while any walk or
       release is pending, so a thread that no change names loses a third of
       its retire width.
     - Medium
     - Retire leaves two lanes to the walker only in its offline-turn cycle,
       and only while an offline release waits or the walker was refused a
       lane.
     - ROB checker ``a_lane_reserve`` and ``a_lane_wait``, ``test-rob``,
       top-level ``mt_retire_walk`` (still listed for the turn cycle)
   * - T9
     - The allowance of ``sf_dispatch`` sums the occupancy of every stage and
       runs the partition arithmetic in one cycle, 108 cells and 5.7 ns at
       the slow corner.
     - High
     - The allowance is formed in two registered stages, headroom and reach
       are sent apart, and thread select subtracts the takes of the lagging
       groups exactly, so the guard band stays one group.
     - ``make synth-dispatch`` (-3,201 ps to -467 ps, still missed),
       ``test-thread_sel``, dispatch checker ``a_within_limit``
   * - T10
     - The move-elimination count check crosses ``sf_rat`` and
       ``sf_freelist`` twice in one cycle, 3,446 ps by the sum of its unit
       legs.
     - Medium
     - ``sf_rat`` sends the count tag from a flop and compares the count
       against a precomputed room, and the free list tests a count for zero
       without the set of a same-cycle pop.
     - ``test-rat``, ``test-freelist``, ``make synth-freelist``; the path as
       a whole is not timed
   * - T11
     - The free list, the busy table and the ROB entry store each map as one
       ``abc`` call of 0.2 to 1.2 million AND nodes, which does not finish.
     - Medium
     - Each is split into banks of one module type with separate read
       modules.
     - ``make synth-freelist`` finishes and meets, ``make synth-busy``
       finishes and misses by 992 ps, the split ``sf_rob`` run still stopped
       at its limit


1.4 Registered Kill, Rename Ranks and Store Lanes
-------------------------------------------------

The changes that register the kill in ``sf_rob``, rank up to four threads a
group in thread select and give every store one dispatch lane were reviewed
against the plan and the earlier tables before they landed. Every test of
``test-rob`` now also checks, in every cycle, that an offered tail room and
every dispatch write miss the entries that the walker still owes, that the
walker clears and frees no op in flight, and that an idle thread owes no
clear, release, count decrement or credit. The table below lists the cases
found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - With the kill registered, the walker can choose a thread in the cycle
       of its kill and step it once over entries that the kill has already
       cut off.
     - High
     - A thread chosen in its kill cycle takes no step, and the walk starts
       from the registered kill at least two cycles after it.
     - ``test-rob`` (no clear of a killed thread in its kill cycle or the
       next), Interface Specification section 5.14
   * - U2
     - A second kill of the same thread in the cycle after a first, or a
       kill in the cycle the thread comes online, could meet a tail room
       that is held at zero for one cycle only and then formed from
       registers that do not yet show the second kill.
     - High
     - Not reachable. The room is forced to zero in the cycle after each
       kill, and a kill that leaves entries to walk raises ``hold`` in the
       next cycle, through the walk or the pending restore, until the walker
       has left the tail segment, so thread select never reads the room of
       the kill cycle. A second kill in the next cycle can only come from an
       older mispredicted branch and is handled the same way. A thread is
       OFFLINE in its init cycle and the cycle before, so its earliest kill
       comes two cycles after init.
     - ``test-rob`` scenarios ``kill_twice`` (kills in consecutive cycles in
       21 trials on each build) and ``kill_online``
   * - U3
     - The idle flag of a thread can rise for one cycle between a flush
       kill and the start of its walk, so a handshake that waits for idle
       could close a cycle early.
     - Medium
     - Not reachable. The flag is registered from the walker's next state,
       which holds the restarted walk in the kill cycle, and the event that
       causes the kill clears it in the cycle before.
     - ``test-rob`` scenario ``stop_idle`` (flushes during a walk, two
       cycles after a mispredict kill, every thread stopped at once)
   * - U4
     - A stopping thread's flush walk waits behind backward walks of other
       threads, and continuous mispredicts of those threads can hold it
       without a bound.
     - Medium
     - None. Another thread starts a new backward walk only after a forward
       step of its own, and forward steps rotate with the stopping thread,
       but no worst-case bound is derived. The longest wait measured for a
       step is 12 cycles.
     - ``test-rob`` scenario ``stop_walks`` (park within the change bound),
       top-level ``reconf_park_walks``, ``reconf_off_walks`` and their edge
       lines (every flush stop beside a backward walk of another thread,
       worst park 41 cycles and offline 74 on the main build, 77 and 110
       on the edge build); listed in the Safi-SMT Known Issues, section 4
   * - U5
     - The pair order of thread select was formed from wait counts that did
       not include the services of the pick cycle, so a thread just served
       could lead again and another wait past a ``STARVE_BOUND`` below 6.
     - Medium
     - The order is formed for every combination of cleared waits and
       chosen by the registered clears of the pick.
     - ``test-thread_sel`` scenario ``starve_low``, top-level
       ``mt_starve_low`` and ``mt_starve_b*``
   * - U6
     - A ``STARVE_BOUND`` below the thread count cannot hold when every
       thread waits, because a group serves at most one new thread at
       rank 0.
     - Low
     - The smallest legal bound is the thread count. A lower nonzero write
       is stored as that count, and 0 or a value above 32 is refused at
       the next APPLY.
     - ``regs_starve_low``, ``test-cfg``
   * - U7
     - A stream of APPLY writes, or park closes of other threads, can hold
       thread select's picks without a bound.
     - Medium
     - None. The case predates the change.
     - ``reconf_apply_stream``, ``reconf_apply_stream_edge``,
       ``reconf_apply_stream_weight``, ``reconf_park_stream`` and
       ``reconf_park_stream_edge``. The limit, reserve and park streams
       fail the share window, and the waits stay within the bound only
       through the cycles excused after each change; listed in the Safi-SMT
       Known Issues, sections 1 and 4
   * - U8
     - Six stores in one group would need six store-data lanes and six
       store-address inserts.
     - none
     - No fault. The store-address half is a MEM insert, so the
       four-inserts rule of thread select holds a group to four stores,
       and the store-data queue gets one write lane per slot.
     - ``test-dispatch``, ``test-iq``, ``mt_store_runs``
