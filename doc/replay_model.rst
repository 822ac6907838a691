=====================================
Safi-SMT Replay-Cancel Model
=====================================

1 Design
========

The replay-cancel pipeline is checked in Murphi before and alongside the RTL
of ``sf_busy`` and ``sf_replay``. The model (``model/replay.m``) steps the
pipeline one clock cycle at a time with the tables the RTL keeps: the issue
queue entries with their ready bits and shadow masks, the busy table, the
issue registers of the load port and the integer port, the shadow slots of
the load port, the divider state and the result-slot reservations of the
integer port. It applies only the stalls and bypasses that the
microarchitecture states. ``make model`` translates it with rumur, compiles
the verifier with ``-O2 -mcx16`` into ``build/model`` and fails on any error
or on a run longer than five minutes.

Two threads run three ops each. Thread 0 runs a load, a second load whose
address comes from the first, and an ALU op on the second load's result.
Thread 1 runs a load, an ALU op on its result, and a divide on the ALU
result. The three loads share one load port and its four shadow slots, and
the two ALU ops and the divide share one integer port. This is the smallest
size at which loads of two threads collide on a port, a load depends on a
load inside its shadow, a one-cycle op wakes a divide through its producer
record, and a divide result meets an ALU result on one writeback.

Each cycle is taken in three steps, so that the verifier does not evaluate
every combination of inputs in one rule:

1. the load-store queue response for the load in S+4 (hit, miss or bank
   conflict), the divider report for the divide in S+2 (accept in 6 or 7
   cycles, or reject) and whether a pending refill arrives;
2. the kill bus and the dispatch of each thread's next op;
3. the pick of each port among the eligible entries, followed by the clock
   edge.

Every choice is free, and a pick may take any eligible entry, which covers
every age order the real pickers can produce. Fields of idle records are
left undefined. The run explores 621,068 states and takes about two minutes
with two verifier threads.

2 Properties
============

The model checks the properties below, as assertions inside the cycle or as
invariants at every cycle boundary.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - How it is checked
   * - Every cancelled op reissues exactly once per cancel
     - Each entry holds one issue token. A pick consumes it, a re-arm by a
       cancel, a bank conflict or a divider reject returns it, and a second
       re-arm of one issue is an error.
   * - No op issues twice without a cancel
     - A pick of an entry without its token is an error.
   * - No op is picked carrying a cancelled bit
     - A pick whose mask meets the cancel of its own cycle is an error.
   * - No mask keeps a dead bit
     - Every bit in a live entry, a busy-table entry, an issue register or a
       shadow slot belongs to a load whose shadow is open.
   * - No op is confirmed with a stale source
     - A ghost flag per register records when its value is valid. An op
       picked without a shadow must find its source valid, and an op freed
       from its queue must have read a valid source.
   * - Kill beats cancel
     - After a kill every younger op of the thread is dead, no wakeup of a
       dead op goes out, and a killed load gets no refill.
   * - One result per writeback cycle
     - A ghost count of the results landing on the integer port.
   * - Responses reach the issue they answer
     - A load response or divider report must find its op issued, in the
       slot it took.
   * - No entry is lost or left stuck
     - A rumur ``liveness`` property: from every reachable state a state in
       which every op is done or killed can be reached.

3 Scope
=======

3.1 Left Out
------------

The model leaves out the parts below, either because they do not change the
protocol or to keep the run under five minutes.

* The second load port. With one port the slots still wrap every four
  cycles, but a stale bit of one port cannot meet a live bit of the other.
* Multiply and FMA-pipe ops, the FP divider and the store ports. Their
  wakeups use the same stage checks as the divide and the ALU op.
* More than one kill a run, and kills that meet only waiting or undispatched
  ops, which only free entries.
* Sequence-number wrap, the replay window and counters. Thread 1 runs
  throttled or not for the whole run, chosen at reset. Thread 0 is never
  throttled.
* Groups of more than one op of a thread in DS, and the overrides that
  ``sf_dispatch`` applies within a group.
* Divide latencies other than 6 and 7, and any limit on how long a refill
  takes.
* A load-store queue that answers a load dropped in S+4, which the RTL
  ignores.

3.2 Decided
-----------

The rules below were not fixed by the microarchitecture and were decided
while the model was written. The RTL implements each of them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Subject
     - Rule
   * - Shadow slot reuse
     - A load picked in S takes slot ``slot_now`` of S, and the slot is
       taken again by a pick in S+4. Its packet arrives in S+5, the cycle in
       which the previous owner's outcome acts, so a slot record's stage
       follows from its distance to ``slot_now`` and needs no counter.
   * - Dropped load
     - A load is dropped when the kill bus hits it or a cancel meets its
       packet mask in S+1 to S+4. Its own bit is cancelled in the next cycle,
       its speculative wakeup does not go out, and ``ld_done`` and
       ``ld_replay`` stay low for it, because the cancel that dropped it has
       already re-armed its entry. The load-store queue must not answer a
       load dropped before S+4 and may answer one killed in S+4.
   * - Kill in the outcome cycle
     - A load killed in S+5 has its bit cancelled, even on a hit, and gets
       neither ``ld_done`` nor ``ld_replay``.
   * - Packet masks
     - The mask recorded for a packet drops the hit clears of its pick cycle
       and of S+1, so a later wakeup never carries a bit whose shadow has
       closed.
   * - Lookup in DS
     - The lookup reads the busy table as registered and applies the same
       cycle's wakeups, hit clears and cancels. A destination write in DS
       wins over a wakeup of the same register in that cycle.
   * - Divider busy
     - The divide class is held from the divide's packet until S+L on an
       accept. A reject holds it for one shortest divide from S+3, because
       the engine cannot see what keeps the divider busy. A divide dropped
       in S+1 never reaches the divider and gets no report.
   * - Killed divide
     - The report of a divide killed before S+3 is not passed to the queue,
       and its wakeup never goes out. Its writeback slot and the divider
       stay held until S+L, because the divider may still be finishing it.
   * - Divide result slot
     - The slot S+L is reserved in S+3 from the report. A pick before S+3
       cannot reach it, because the shortest divide on each port is at least
       two cycles longer than the longest fixed latency on that port.
   * - Missing response
     - A live load without a response in S+4 is treated as a bank
       conflict and replayed. The checker flags it.

4 Counterexamples
=================

4.1 Model Errors
----------------

The first versions of the model failed for faults of the model itself,
which were fixed there. A wakeup check did not allow the load's own bit in
the cycle of its speculative wakeup. An ALU op confirmed at pick did not
mark its result valid for the ghost check. The dispatch step read the busy
table after that cycle's updates, which applied every same-cycle clear and
cancel by itself, so the model could not show the hazard of finding R5 of
the design review until it read the table as registered.

4.2 Rules Removed
-----------------

With the model passing, each rule of the RTL was removed from a copy of the
model in turn. The table below gives the failure found and the directed test
of ``dv/unit/sched`` that now covers the case.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Rule removed
     - Counterexample
     - Test
   * - Lookup applies the hit clear
     - A consumer in DS in S+5 of a hit keeps the load's bit in its mask.
     - ``test_cex_ds_clear``
   * - Lookup applies the cancel
     - A consumer in DS in S+5 of a miss reads ready and escapes the cancel.
     - ``test_cex_ds_cancel``
   * - Kill wins over the re-arm
     - A dependent load issued in S+4 is both cancelled and killed in S+5,
       is re-armed, and outlives the kill of its thread.
     - ``test_cex_kill_first``
   * - Dropped load does not wake
     - A load killed in S+2 still broadcasts its destination in S+3.
     - ``test_cex_drop_wake``
   * - Divide kept until accepted
     - A divide whose shadow clears in its pick cycle is freed at once, and
       the accept finds no issued entry.
     - ``test_cex_div_confirmed_at_pick``
   * - Divider report gated by the kill
     - A divide killed in S+2 still has its accept passed to the queue.
     - ``test_cex_div_report_gate``
   * - Divide result slot reserved
     - An ALU op picked in S+L-1 writes back in the cycle of the divide.
     - ``test_slot_reservation``
   * - Packet mask drops clears
     - A load picked in the hit cycle of its source records the confirmed
       bit in its shadow slot.
     - ``test_cex_packet_strip``
   * - One-cycle tag broadcast in S+1
     - A consumer written in its producer's grant cycle is never woken.
     - ``test_cex_rebroadcast``
   * - Confirmed wakeup of a throttled load
     - The consumers of a throttled thread's load are never woken.
     - ``test_cex_throttle_wake``
   * - Lookup applies the wakeup
     - A consumer in DS in the cycle of the only wakeup of its source stays
       busy for ever.
     - ``test_cex_ds_wake_bypass``

Removing the cancel of a dropped load's own bit produced no failure. Within
the model no live op can hold that bit, because a dropped load does not
wake and a killed load's consumers are killed with it. The cancel is kept
because the specification asks for it, and it clears the bit from the busy
entry of the killed register before the slot is reused.

5 Unit Tests
============

The testbench of ``sf_busy`` and ``sf_replay`` (``make test-sched``) drives
both units as the issue queue, the load-store queue, the dividers and the
kill bus would, and compares every output in every cycle with a
transaction-level reference model (``sched_ref_pkg``) written from the
rules above. Its directed tests cover the wakeup cycle of each latency
class, hit, miss and bank conflict with dependents in the shadow, kills in
the cycle of a cancel, the divider accept and reject (design review R1),
the result-slot reservation of a divide announced in S+2 against a multiply
or FMA pick (R13), and lookups in DS in the cycles of a wakeup, a hit clear
and a cancel (R5). Two runs of 4,000 cycles of random traffic with fixed seeds
follow, and each must reach misses, bank conflicts, kills, divider rejects
and throttling. The bound checkers of both units run throughout.
