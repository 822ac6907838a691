# Safi-SMT

Safi-SMT is the rename, schedule and replay engine of an RV64GC out-of-order
core with simultaneous multithreading. It takes decoded micro-ops from up to
four hardware threads, renames them onto shared integer and FP physical
register files, allocates the shared reorder buffer, checkpoints, issue
queues and load-store credits under per-thread limits, issues out of order on
ten ports with speculative load wakeup and selective replay, and retires six
ops a cycle in per-thread program order. A two-thread, four-wide edge build
comes from the same RTL.

## Block Diagram

```
              in_valid/in_uop (per thread)                    APB4   park/offline/irq
                     |                                          |          |
              +------v-------+    allowances   +-------------+  |    +-----v-----+
              | sf_thread_sel|<----------------| sf_dispatch |<-+----|  sf_cfg   |
              |  IN, TS      |                 |  TS, DS     |       | registers |
              +------+-------+                 +--+---+---+--+       | threads   |
                     | group                      |   |   |          +-----------+
        +------------v-----------+                |   |   |
        | sf_rat        RN1, RN2 |--renamed group-+   |   |
        | sf_freelist  sf_ckpt   |                    |   |
        +------------^-----------+                    |   |
                     | restore, undo, release         |   |
              +------+-------+   ROB writes           |   |
              |   sf_rob     |<-----------------------+   |  queue writes
              | retire, walk |                            v
              | kill bus     |                  +------------------+
              +--+--------+--+                  | sf_iq  sf_busy   |---> is_valid/is_pkt
                 |        ^                     | sf_replay        |---> skill_mask
     rt, trap <--+        | wb, ld_resp,        +------------------+
     kill bus             | refill, br, div             ^
                          +-----------------------------+
```

## Features

The table below lists what works and how it was checked. Anything not listed
here, or listed in the Safi-SMT Known Issues, is not claimed.

| Feature | Checked by |
|---------|------------|
| Main build (4 threads, 6 wide, 10 ports) and edge build (2 threads, 4 wide, 7 ports) from one RTL | `make lint`, `make elab` |
| All ten units connected at the top level with flat ports, interfaces with modports inside | `make lint`, `make elab` |
| One thread end to end against QEMU commit traces: integer, FP, load/store, call, branch, divide, move and zero-idiom programs | `make test-top-main`, `make test-top-edge` |
| Mispredictions with and without checkpoints, exceptions and refetches, load misses and bank conflicts, divider rejects, backpressure, reset in mid-traffic and an access in the first cycle after reset | `make test-top-main`, `make test-top-edge` |
| Every thread of the build at once, each running its own program and checked against its own commit trace, with SMT mode and limits set through APB before traffic: per-thread backpressure, misses, bank conflicts, mispredictions with and without checkpoints, exceptions and refetches, kills of several threads in one cycle, exception and park or offline flush kills landed in the cancel cycle of a missed load of the same thread, a load miss meeting its own flush, moves across a checkpoint restore, one thread at its limit while the others rename from their reserves, weights 1 and 15, reset in mid-traffic | same (tests `mt_*`) |
| Branches without a checkpoint: a thread renames past several open branches without a checkpoint, and a misprediction walks back from the oldest; checkpoints run out on every thread with branches waiting on divides and slow load misses | same (tests `mt_branch_cap*`, and `mt_walk_long`, `mt_walk_deep`, `mt_walk_long_edge` for walks from the ROB limit), `make test-thread_sel` (scenario `branch_cap`) |
| Top-level monitors: reissue once per cancel and shadow kill after every miss at the ports, worst rename wait of each thread; bound checkers for per-thread retire order, thread isolation of kills, walks, alias tables and checkpoints, mapped registers with nonzero counts, APB4 handshake | every top-level test |
| Power-up reset of one and of two clock edges from random flop values, idle and under traffic, four seeds each, with every bound checker judging from the end of reset | tests `power_reset*` on both builds, the power-up runs of `make test-cfg`, `make test-freelist` and `make test-sched` |
| Reconfiguration under four-thread traffic (edge: two), checked against the model with every other thread's retire stream exact: mode changes, park and unpark, interrupts, offline and online in drain and flush policy and with the drain bound expiring, offline with a divide in flight, fence and unfence of every ALU and FP port, apply with every refused case, a mispredict, an exception and a mode switch in one cycle, park and offline in flush policy while every branch of the other threads mispredicts, the throughput of the unnamed threads on a steady loop, under random traffic and under streams of applies and parks of other threads | same (tests `reconf_*` not listed in dv/tb/known_failures.list) |
| A thread brought back from OFFLINE while its park is requested goes to PARKED without an ACTIVE cycle; `STATUS` in the set-up phase after a `MODE` or `FENCE` write, `FENCE_STATE` during a fence, `THREAD_REQ` with live requests | same (tests `reconf_offline_hold_park`, `reconf_status` and `reconf_offline_to_park` on both builds), `make test-cfg` |
| Atomics (LR/SC and AMOs) in a program of the project's own, taking a load credit only | same (tests `atomics_*`) |
| Stall-reason counters at the top against idle, limit-held and credit-starved threads and a thread parked with ops staged; every thread's reason against the documented order in the unit test; renamed, replay and fallback counters at the end of every test, the replay counter also with a cancel on every port in one cycle, by value for threads with no kills and within ranges from the ports for killed threads; occupancy of the threads that a mode change stops or brings online | same (tests `mt_stall_*`, `regs_count_exact`, `reconf_mode`, `replay_count_full`), `make test-thread_sel` |
| Whole register map at the top on both builds from the register header | same (tests `regs_*`) |
| Rename tables, move elimination with reference counts, banked free lists with one write and one read per bank | `make test-rat`, `make test-freelist` |
| Thread select with fits formed a cycle ahead of the pick, up to four threads a rename group on the main build (two on edge) with the shared pools and reach cut as a prefix over the rank order, partitions and allowances in two registered stages, dispatch steering by open ports | `make test-thread_sel` (scenario `group_ranks`), `make test-top-main` |
| `STARVE_BOUND` as a hard bound at every legal setting: the group order is formed from the waits of its own pick cycle, the smallest legal bound is the thread count and a lower nonzero write is raised to it | `make test-thread_sel` (scenario `starve_low`), tests `mt_starve_low`, `mt_starve_b*` not listed in dv/tb/known_failures.list, `regs_starve_low`, the starvation assertion of every top-level test |
| One rename slot and one dispatch lane per store, with the store-data queue written on lanes of its own (main build) | `make test-dispatch`, `make test-iq`, tests `mt_store_runs`, `mt_store_runs_edge` |
| Free register counts (`FREE_IREG`, `FREE_FREG`) and, at the end of every top-level test once traffic has drained, the free counts read through APB against the committed registers of the live threads and each pool's size | every top-level test, test `regs_acct` on both builds |
| Checkpoint store; configuration registers, thread state machines and handshakes at unit level | `make test-ckpt`, `make test-cfg` |
| Issue queues with age matrices, producer-entry wakeup and spare picks between sibling ports | `make test-iq` |
| Busy table with cancels and hit clears taken a cycle late and applied by the queue to the entry it writes, scheduled and speculative wakeups, selective replay | `make test-sched`, `make model` |
| Reorder buffer with the kill taken from a register before the walker's thread choice, each thread's tail room formed from registers and held at zero the cycle after a kill, release flags summed a cycle after they are registered, the dispatch group written a cycle late from held copies, load and store frees counted from registers, retire at full width outside the walker's offline turn, also past a mispredicted branch once its kill has removed the wrong path, with the releasing lanes packed low and the lanes above them left to the walker, recovery merge, walker; a unit test that checks retire by order, completion, kills and a bound and the released registers of a cycle as a set, and shows the walker's offline turn is needed | `make test-rob` (scenario `mispredict_burst`), tests `mt_retire_walk`, `mt_retire_walk_edge`, `retire_after_mispredict`, `retire_after_mispredict_edge` |
| Where every rename slot of a rate window goes: each empty slot charged to exactly one cause, checked to sum to the slot count, with the packets per cycle of every port and the hold time of every queue entry | rate tests with `+slots` (`make test-top-main`, `make test-top-edge`) |
| Three rate kernel sets, the third held to a class-mix rule (loads, stores, branches, ALU-port share) checked from the commit traces alone | `make class-mix-check` (run by `make programs`) |
| Tests aimed at coincidences (a kill at a refill, an offline request at a mispredict, an offline release beside a walk, a flush stop beside another thread's backward walk) find or sweep their cycle and fail when they reach none; the latencies the Interface Specification fixes and those it only bounds are stated there | tests `mt_kill_mix`, `reconf_mix`, `reconf_offline_to_park`, `reconf_off_walk`, `reconf_park_walks`, `mt_reserve_fill` |
| Kills against the reorder buffer's room, with every thread of the build: kills of one, two and every thread in cycles in a row near a full buffer, a thread killed at its ROB limit or reserve and refilling beside a neighbour at its share, a mispredict kill and an exception kill of one thread two cycles apart and a mispredict resolved beside an exception kill that removes it, every segment held at a kill, and the buffer drained to empty under a kill and refilled under mispredicts; no entry held by two ops and no segment by two threads, at the ports | tests `rob_kill_*` on both builds |
| Formal proofs at small sizes: free list heads, reference counts, free totals and occupancy against a shadow of every register's state; the age-matrix pick of a port pair; the flush, release, park and offline handshakes with their response bounds; the segment pool and lists of the reorder buffer, bounded; alias tables and checkpoints of one thread left alone by another thread's recovery; retire order and retired contents of each thread across kills, walks, park and offline, bounded; one reissue per cancel in the issue queues with the replay unit, bounded; mutants m29 and m47 proved equivalent (m47 at the formal and reduced sizes) | `make formal` (in CI), `make formal-full` (outside CI) |
| Line and branch coverage of the RTL over the unit and top-level suites of both builds, merged, per unit against 90%, and the test plan's cover points at the ports, APB and reference model | `make coverage`, `make regress` |
| Mutants: one-line faults of the units, each applied to a copy and found by its code text, with a row that does not apply failing the run; the copies build with warnings not fatal | `make mutants-ci` (in `make regress`), `make mutants-check` |
| Replay-cancel and reconfiguration handshake models in Murphi | `make model` (outside CI) |
| Unit synthesis through the stock OpenROAD flow's synthesis step with identical module bodies merged before mapping, timed with OpenSTA; bottom-up engine synthesis and timing of the linked unit netlists, failing on a negative slack of the engine | `make synth-<unit>`, `make synth`, `make synth-edge` (outside CI) |
| Layout of the reduced-build `sf_replay`, `sf_dispatch`, `sf_cfg`, `sf_freelist` and `sf_ckpt` at both corners, with a check that fails on a missing figure or names the stage of a stopped run, and a table of every unit that fails when any unit has no figures or fails; reset from unknown values in Icarus on unit netlists | `make pnr UNIT=<module>`, `make pnr`, `make pnr-check`, `make gl-reset`, `make gl-reset-unit` (outside CI) |
| Top-level tests with the netlist of `sf_replay` or `sf_cfg` in place of its RTL, with the ASAP7 cell models | `make gl-top UNIT=<module>` (outside CI) |

## Use

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs the following checks on both builds:

- `make lint` and `make elab`,
- `make formal`, the proofs at small sizes,
- every unit test (`make test-<unit>`),
- the top-level tests named in dv/tb/ci_tests.list, which hold at least one
  test of every row of the feature table and every top-level test named in
  the Safi-SMT Engine Design Review.

The simulators are built without coverage, which compiles and runs faster.
They are built first, with the test programs, and the two top-level suites
then start beside the other checks. Make runs as many jobs as there are
processors (`nproc`) and each suite runs half as many tests at once, so
`taskset -c 0,1 make ci` runs two jobs. The run ends with one line that
starts with `ci:` and gives the verdicts of both suites.

`make regress` runs the checks that CI leaves out:

- every top-level test and every unit test of both builds, with simulators
  built for coverage in `build/cov`,
- the coverage report of that run against its targets
  (`make coverage-report`),
- the mutants of the units on the main build (`make mutants-ci`).

It ends with one line that starts with `regress:` and fails when any of the
three fails. In both runs a top-level test listed in
dv/tb/known_failures.list is reported as KNOWN and does not fail the run,
and a listed test that passes is reported as FIXED. A coverage shortfall
listed in dv/cov/known_shortfalls.list is reported the same way.

`TOP_FILTER=<regex>` runs a subset of the top-level tests and `TOP_JOBS`
sets how many run at once. A top-level test is stopped after 3,600 s of
wall-clock time (`TOP_TIME_LIMIT`), which a correct test does not reach on a
loaded two-core machine. A hang is caught by the testbench's cycle watchdog.
`make test` runs every unit and top-level test without coverage, and
`make coverage` runs them with coverage and reports. `.ci/run` installs
ccache, which the simulator builds use when it is present.

The targets in the table below run outside both `make ci` and
`make regress`.

| Target | What it runs |
|--------|--------------|
| `make model` | The replay-cancel and reconfiguration models in Murphi, with rumur |
| `make formal-full` | The unbounded free list proofs and the m47 proofs at the reduced sizes, with a longer limit |
| `make mutants`, `make mutants-check` | Every row of the mutant table, and a check that finds the line of every row without a build |
| `make synth`, `make synth-edge`, `make synth-<unit>` | Synthesis and timing of the engine of each build and of one unit |
| `make pnr`, `make pnr UNIT=<module>`, `make pnr-check` | Layout of every unit of the reduced build with a table of their figures, layout of one unit, and the check of a unit's figures |
| `make gl-reset`, `make gl-reset-unit`, `make gl-top UNIT=<module>` | Simulations with unit netlists |
| `make class-mix-window` | The class mix of the ops renamed in each rate window |

The run times below were measured on an 8-core machine. Each two-processor
run of `.ci/run` was held to processors 0 and 1 with `taskset -c 0,1`, in a
clean clone with an empty HOME and a cold compiler cache; the run at
f17f8c4 had `make regress` on the other six processors, and the run at
4307c99 had the machine to itself. The packages were already installed, so
a new machine adds their download and installation (about 260 MB).

| Run | Revision | Processors | Wall time | CPU time | Result |
|-----|----------|------------|-----------|----------|--------|
| `bash .ci/run` | f17f8c4 | 2 | 31 min 14 s | 61.6 min (3,393 s user, 303 s system) | passed: every proof, every unit test, main 51 tests (50 passed, 1 known), edge 49 tests (48 passed, 1 known) |
| `bash .ci/run` | 09d8192 (the code of f17f8c4) | 8, no other jobs, cold compiler cache | 10 min 8 s | 66.0 min (3,638 s user, 319 s system) | passed, the same verdicts |
| `bash .ci/run` | 4307c99 | 2, no other jobs | 33 min 42 s | not measured | passed: every proof, every unit test, main 60 tests (58 passed, 2 known), edge 56 tests (54 passed, 2 known) |
| `bash .ci/run` | 4307c99 | 8, no other jobs, cold compiler cache, empty HOME | 8 min 35 s | not measured | passed: every proof, every unit test, main 60 tests (58 passed, 2 known), edge 56 tests (54 passed, 2 known) |
| `make regress` | f17f8c4 | 6 (`taskset -c 2-7`), compiler cache shared with earlier builds | 35 min 17 s | 157.5 min (8,796 s user, 656 s system) | passed: main 123 tests (116 passed, 7 known), edge 113 tests (104 passed, 9 known); coverage 98.4% of lines and 97.7% of branches, every unit 91.4% or more of lines and 94.1% or more of branches, 61 of 63 cover points with the other 2 listed; mutants 42 rows, 40 killed, 2 waived as proved equivalent |
| `make regress` | 77f1c4e | 8, shared with the last runs of other work | 27 min 53 s | not measured | passed: main 130 tests (124 passed, 6 known), edge 120 tests (110 passed, 10 known); coverage 98.5% of lines and 97.7% of branches, every unit 91.5% or more of lines and 94.1% or more of branches, 62 of 63 cover points with the other listed; mutants 56 rows, 54 killed, 2 waived as proved equivalent |
| `make regress` | d353ad2 | 8, beside `make synth-edge` for its first 20 minutes | 35 min 22 s | not measured | failed in mutants: m42 gave a build error, because its fault adds a width warning and the testbenches now build with warnings fatal; main 139 tests (131 passed, 8 known), edge 127 tests (115 passed, 12 known); coverage 98.5% of lines and 97.7% of branches, 62 of 63 cover points; mutants 56 rows, 53 killed, 2 waived, 1 not decided |
| `make regress` | 4b241b0 (mutant copies built with warnings not fatal) | 8, compiler cache and coverage builds kept from the run before | 17 min 51 s | not measured | passed: main 139 tests (131 passed, 8 known); edge 127 tests (115 passed, 12 known); coverage 98.5% of lines and 97.7% of branches, every unit 91.5% or more of lines and 94.1% or more of branches, 62 of 63 cover points with the other listed; 56 rows, 54 killed, 2 waived |
| `bash .ci/run` | 4b241b0 | 8, beside one mutant run, cold compiler cache, empty HOME | 11 min 29 s | not measured | passed: every proof, every unit test, main 64 tests (61 passed, 3 known), edge 57 tests (54 passed, 3 known); the clone grew to 8.3 GB |
| `bash .ci/run` | c80c29e | 8, no other jobs, cold compiler cache, empty HOME | 9 min 41 s | not measured | passed, the same verdicts |
| `make regress` | 3464394 | 8, beside the last top-level runs of other work, compiler cache shared | 35 min 57 s | not measured | failed in tests: two entries of the known failures were out of date (`reconf_rand_fence` passed at 80.3%, `reconf_off_walks_edge` failed at 69.0%); main 163 tests (155 passed, 8 known), edge 150 tests (137 passed, 11 known, 1 fixed, 1 failed); coverage and mutants as in the next row |
| `bash .ci/run` | c2aa2a6 | 8, beside the end of the mutant run before, shared compiler cache, empty HOME | 13 min 13 s | 93.6 min (5,215 s user, 401 s system) | passed: every proof, every unit test, main 76 tests (73 passed, 3 known), edge 68 tests (65 passed, 3 known); the clone grew to 8.3 GB |
| `make regress` | c2aa2a6 | 8, no other jobs, compiler cache shared | 21 min 52 s | not measured | passed: main 163 tests (155 passed, 8 known), edge 150 tests (138 passed, 12 known); coverage 98.5% of lines and 98.2% of branches, every unit 92.0% or more of lines and 95.3% or more of branches, 62 of 63 cover points with the other listed; mutants 56 rows, 54 killed, 2 waived as proved equivalent |
| `bash .ci/run` | a608b22 | 4 (`taskset -c 0-3`), beside a layout run and `make regress`, cold compiler cache, empty HOME | 35 min | not measured | passed: every proof, every unit test, main 76 tests (73 passed, 3 known), edge 68 tests (65 passed, 3 known) |
| `make regress` | 3d81bdf (the code of a608b22) | 4 (`taskset -c 4-7`), beside a layout run and `.ci/run` | mutants not finished when this line was written | not measured | tests passed: main 183 tests (175 passed, 8 known), edge 170 tests (158 passed, 12 known); coverage passed, 98.5% of lines and 98.2% of branches, 62 of 63 cover points with the other listed; mutants not recorded |
| `bash .ci/run` | e9a52c5 (the code of this revision, with the restructured `sf_rob`) | 8, beside a simulator build, cold compiler cache, empty HOME | 23 min | not measured | passed: every proof, every unit test, main 76 tests (73 passed, 3 known), edge 68 tests (65 passed, 3 known); `make regress` not run on this code |

The layout flow takes the engine unit by unit from the reduced layout
build (`SYN_BUILD=small`: two threads, four wide, 96 integer and 96 FP
registers, a 64-entry reorder buffer, 8 checkpoints and 8-entry queues),
because the engine and its larger units are far past the size that the
stock flow routes on one machine. The unit RTL is the same, and only the
build package differs. `make pnr` lays out all ten units and ends with a
table of them, and `make pnr UNIT=<module>` lays out one. The top module
holds only wiring and the reset gating of its outputs.

The test programs are built with gcc-riscv64-unknown-elf. Their commit logs
come from QEMU's riscv64 user-mode emulator (Debian package qemu-user) with
per-instruction register logging, because Spike is not served by the package
registries used here. QEMU is the nearest served substitute, and every traced
instruction is re-executed by the testbench's own decoder to check the trace.

## Measured Results

The table below gives the figures measured so far against the requirements'
targets, with the make target that measured each. A missed target is also
listed in the Safi-SMT Known Issues, with its cause where it is known.

| Figure | Target | Main | Edge | Make target |
|--------|--------|------|------|-------------|
| Micro-ops renamed per cycle, four threads (edge: two) on independent integer kernels, no mispredictions: rate kernels | at least 5.4 (edge 3.6) | 4.98 (missed) | 3.26 (missed) | `make test-top-main`, `make test-top-edge` at 77f1c4e (tests `mt_rate`, `mt_rate_edge`) |
| Same, second kernel set (copy and compare, matrix and histogram, table-driven tokenizer, tree and list walks) | at least 5.4 (edge 3.6) | 4.97 (missed) | 3.19 and 3.26 (missed) | same (tests `mt_rate_mix`, `mt_rate_mix_edge`, `mt_rate_mix_edge_b`) |
| Same, memory set (hash table, LRU cache, library copies and compares, radix sort), held to the class-mix rule of the Safi-SMT Engine Test Plan | at least 5.4 (edge 3.6) | 4.47 (missed) | 2.87 (missed) | same (tests `mt_rate_mem`, `mt_rate_mem_edge`) |
| Replayed issues with 10% of loads missing, four threads (edge: two) | under 12% | 0.45% (9.6% of loads missed) | 0.67% (9.7% of loads missed) | same, test `mt_miss10` |
| Longest wait of a thread with ready micro-ops for a rename slot, over every passing multithreaded test | 32 cycles at most | 18 (`mt_reserve_fill`) | 22 (`mt_starve_b32_edge`) | `make regress` at d353ad2, MEASURE `rename_wait_max` of the `mt_*` tests |
| Worst completion of a change after its request: mode change, offline (with a divide in flight), park, apply, fence | 1,500 cycles | 163, 466, 47, 27, 11 | 311, 110, 77, 23, 9 | `make regress` at d353ad2, MEASURE `change_*` of the `reconf_*` tests |
| Throughput kept by unnamed threads during a change, steady loop, lowest summed 4,096-cycle window (Safi-SMT Engine Test Plan, section 3): interrupt, apply, offline or online, park or unpark, mode, fence or unfence | at least 80% | 89.6% or more, every `reconf_steady_*` test passes | 91.3% or more, every `reconf_steady_*` test passes | same, tests `reconf_steady_*` |
| Same, four rate kernels that together exceed the rename rate | at least 80% | 67.1% in the park of the sixth round of `reconf_share_park_weight` and 65.7% after the weight apply of `reconf_share_park_steps`, where one thread is left in the sum and slows in its own last phase (missed); every other `reconf_share_*` test passes, 82.8% or more | not run (main-only tests) | same, tests `reconf_share_*` |
| Same, random traffic: apply, interrupt, offline or online, mode, park or unpark, fence | at least 80% | 80.3% or more, every `reconf_rand_*` test passes | apply, interrupt and both fences pass, 80.3% or more; mode 76.6%, unpark 72.6%, online 73.6% and 78.4% (missed, `make regress` at 3464394) | same, tests `reconf_rand_*` |
| Same, a stream of changes of one or two named threads, back to back for 4,096 cycles: integer limit and reserve applies, weight applies, parks and unparks (Safi-SMT Engine Test Plan, section 3.4) | at least 80% | weight applies 97.3%; limit and reserve applies 70.8%, parks 63.1% (missed) | parks 97.4%; limit and reserve applies 68.0% (missed) | `make regress` at d353ad2, tests `reconf_*_stream*` |
| Micro-ops renamed per cycle, one thread, no mispredictions | not a target | 4.51 | 3.13 (3.27 before the larger edge queues, see the Safi-SMT Known Issues) | same, test `int_rate` |
| Wakeup-select loop of `sf_iq`, slow corner | 0 ps or more | +875 ps | not run | `make synth-iq` at f244f9b |
| Worst setup slack of each unit alone, 400 MHz, slow corner: `sf_busy`, `sf_freelist`, `sf_rat`, `sf_ckpt`, `sf_replay`, `sf_cfg` | 0 ps or more | +212, +372, +330, +720, +426, +138 ps | +267, +403, +461, +891, +456, +609 ps | the parts of `make synth` and `make synth-edge` at b7e56c9 |
| Worst setup slack of `sf_iq` and `sf_dispatch` alone | 0 ps or more | `sf_iq` +148 ps (456,041 cells), +215 ps as a part (457,288 cells); `sf_dispatch` +290 ps | +383, +410 ps | `make synth-iq` at f244f9b; the parts of the engine runs at b7e56c9 |
| Worst setup slack of `sf_rob` alone | 0 ps or more | +60.2 ps, 681,581 cells, every path group met (reg-to-reg +60.2, in-to-reg +169.3, reg-to-out +702.2, in-to-out +274.8 ps), worst path the walker's position through the walk step into recovery's hold flag; +219.4 ps as a part of the engine (688,264 cells); -271.6 ps before at b7e56c9 | +552.4 ps, 265,092 cells | `make synth-rob` and `make eng-part PART=sf_rob` at 1bf3c15 (Safi-SMT Engine Implementation Data Sheet, section 7.6) |
| Worst setup slack and size of `sf_thread_sel` alone, with up to four threads a group | 0 ps or more, well under 173,249 cells | +206.1 ps, 148,805 cells; +30.1 ps in-to-reg as a part of the engine run (163,354 cells) | +367.7 ps | `make synth-thread_sel` at 4ce3f23 (synthesized without resource sharing, the RTL of 98dae76); the parts of the engine runs at b7e56c9 |
| Whole engine, linked unit netlists | 0 ps or more, in three hours | not run on the restructured `sf_rob`, whose part now meets by +219.4 ps; -331.5 ps at b7e56c9 (missed, and `make synth` fails on such a miss; inside `sf_rob`, from a thread's idle flag through the walker's clear of an entry into a bank flag), 2,076,013 cells; every path leaving a unit meets, the closest +115.1 ps from `sf_rob`; move-elimination count path +637.5 ps; 1,991 s from start to report | +367.7 ps, 948,363 cells, 693 s | `make synth` and `make synth-edge` at b7e56c9, every part from that revision (Safi-SMT Engine Implementation Data Sheet, section 7.5) |
| Layout of each unit of the reduced build (two threads, four wide, the sizes of the layout build): cells, utilization, setup and hold slack at the slow and fast corner, DRC | every unit, every net routed, no DRC, no negative slack | `sf_replay` 2,253 cells, WC +302 / +29 ps, BC +685 / +49 ps; `sf_dispatch` 12,197 cells, WC +246 / +31 ps, BC +660 / +29 ps; `sf_cfg` 17,744 cells, WC +460 / +43 ps, BC +843 / +46 ps; `sf_freelist` 25,353 cells, WC +197 / +47 ps, BC +639 / +54 ps; each 0 DRC and every net routed; `sf_ckpt` 37,565 cells with its hold buffers, WC +897 / +59 ps, BC +1,408 / +41 ps, 0 DRC; `sf_rat`, `sf_thread_sel`, `sf_busy`, `sf_iq` and `sf_rob` not laid out (missed) | not a separate build | `make pnr UNIT=<module>` at ee88adf (Safi-SMT Engine Implementation Data Sheet, section 10.1) |
| Line and branch coverage of the RTL, both builds merged | 90% each | 98.5% of lines, 98.2% of branches, every unit 92.0% or more of lines and 95.3% or more of branches; 62 of 63 cover points hit, the other listed | both builds merged | `make regress` at c2aa2a6 |
| Mutants killed | every row, at most two waived | 56 rows: 54 killed, m29 and m47 waived as proved equivalent (`make formal`, m47 at the formal sizes) | main build | `make regress` (`make mutants-ci`) at c2aa2a6 |

The class mix of the ops renamed in each rate window, in percent, and the
rate that the ALU ports allow are given below (`make class-mix-window`).

| Set | Build | Test | ALU | Branch | Mul | Div | Load | Store | Moves | Zero idioms | Need an ALU port | Ceiling |
|-----|-------|------|-----|--------|-----|-----|------|-------|-------|-------------|------------------|---------|
| rate kernels | main | `mt_rate` | 58.1 | 17.5 | 1.6 | 0.0 | 9.6 | 8.8 | 4.4 | 0.0 | 77.2 | 5.18 |
| rate kernels | edge | `mt_rate_edge` | 64.3 | 18.4 | 0.3 | 0.0 | 10.5 | 6.4 | 0.0 | 0.0 | 83.1 | 3.61 |
| second set | main | `mt_rate_mix` | 51.1 | 19.0 | 3.6 | 0.0 | 17.2 | 6.1 | 2.1 | 0.9 | 73.7 | 5.43 |
| second set | edge | `mt_rate_mix_edge` | 55.1 | 15.2 | 5.2 | 0.0 | 17.5 | 6.4 | 0.0 | 0.5 | 75.6 | 3.97 |
| second set | edge | `mt_rate_mix_edge_b` | 51.6 | 23.8 | 1.5 | 0.0 | 15.8 | 5.8 | 0.0 | 1.6 | 76.9 | 3.90 |
| memory set | main | `mt_rate_mem` | 46.7 | 14.7 | 2.1 | 0.0 | 16.6 | 18.0 | 1.9 | 0.0 | 63.5 | 6.30 |
| memory set | edge | `mt_rate_mem_edge` | 46.7 | 16.2 | 1.2 | 0.0 | 19.0 | 16.9 | 0.0 | 0.0 | 64.1 | 4.68 |

Every rename slot of each rate window is charged to exactly one cause by
the slot monitor (Safi-SMT Engine Microarchitecture, section 2.18), and the
causes sum to the slot count in every run. The table below gives the rate
and the share of the slots by cause in percent (`make test-top-main` and
`make test-top-edge` at 77f1c4e, tests run with `+slots`). Other holds
checkpoints, queue inserts and serialization. No slot went to queue room
as such, registers, the ROB, recovery or thread state in any of these
tests, and 6 slots of `mt_rate_mem_edge` went to store credits, and own limit is almost entirely the thread's issue-queue
headroom.

| Test | Build | Rate | Filled | No op staged | Packing | Guard band | Own limit | Lanes | Fit timing | Other |
|------|------|------|------|------|------|------|------|------|------|------|
| `int_rate` | main | 4.513 | 75.2 | 6.5 | 0.0 | 4.7 | 0.4 | 0.0 | 13.0 | 0.1 |
| `mt_rate` | main | 4.981 | 83.0 | 0.0 | 1.1 | 0.0 | 5.2 | 0.0 | 10.4 | 0.3 |
| `mt_rate_mix` | main | 4.968 | 82.8 | 0.0 | 1.5 | 0.0 | 5.3 | 0.0 | 10.1 | 0.3 |
| `mt_rate_mem` | main | 4.474 | 74.6 | 0.0 | 2.7 | 3.3 | 10.1 | 0.0 | 9.1 | 0.2 |
| `int_rate` | edge | 3.134 | 78.3 | 3.5 | 0.0 | 2.7 | 5.6 | 0.0 | 9.8 | 0.1 |
| `mt_rate_edge` | edge | 3.256 | 81.4 | 0.0 | 4.5 | 0.0 | 3.9 | 0.0 | 10.0 | 0.2 |
| `mt_rate_mix_edge` | edge | 3.192 | 79.8 | 0.0 | 6.4 | 0.3 | 4.2 | 0.0 | 9.2 | 0.1 |
| `mt_rate_mix_edge_b` | edge | 3.261 | 81.5 | 0.0 | 4.9 | 0.0 | 3.9 | 0.0 | 9.6 | 0.1 |
| `mt_rate_mem_edge` | edge | 2.866 | 71.6 | 0.0 | 2.7 | 6.6 | 11.4 | 0.0 | 7.5 | 0.0 |

The table below gives, for the same runs, the packets per cycle of each
issue port over the window and the mean cycles a queue entry is held from
its write to its first issue and from that issue to its free.

| Test | Build | Packets per cycle, port 0 up | Queue hold, waiting / after issue (cycles) |
|------|-------|------|------|
| `int_rate` | main | 0.700 0.697 0.748 0.750 0.396 0.396 0.796 0.796 0.000 0.000 | INT_A 6.59 / 1.17, INT_B 6.46 / 1.12, MEM 3.96 / 4.00, STD 9.35 / 1.00 |
| `mt_rate` | main | 0.914 0.974 0.984 0.984 0.241 0.240 0.436 0.436 0.000 0.000 | INT_A 5.69 / 1.02, INT_B 6.08 / 1.05, MEM 3.41 / 4.10, STD 6.14 / 1.33 |
| `mt_rate_mix` | main | 0.850 0.901 0.953 0.955 0.428 0.428 0.302 0.302 0.000 0.000 | INT_A 5.30 / 1.09, INT_B 5.80 / 1.12, MEM 2.86 / 4.96, STD 6.17 / 1.17 |
| `mt_rate_mem` | main | 0.682 0.678 0.738 0.740 0.372 0.374 0.804 0.804 0.000 0.000 | INT_A 4.23 / 1.14, INT_B 4.35 / 1.18, MEM 3.36 / 3.92, STD 4.57 / 1.06 |
| `int_rate` | edge | 0.733 0.648 0.646 0.275 0.275 0.552 0.000 | INT_A 8.77 / 1.09, INT_B 7.71 / 1.15, MEM 7.69 / 4.00 |
| `mt_rate_edge` | edge | 0.958 0.873 0.874 0.171 0.171 0.208 0.000 | INT_A 11.31 / 1.02, INT_B 8.01 / 1.06, MEM 7.94 / 4.49 |
| `mt_rate_mix_edge` | edge | 0.862 0.776 0.775 0.281 0.280 0.202 0.000 | INT_A 12.50 / 1.11, INT_B 9.38 / 1.06, MEM 7.98 / 4.94 |
| `mt_rate_mix_edge_b` | edge | 0.877 0.816 0.814 0.258 0.258 0.186 0.000 | INT_A 6.38 / 1.06, INT_B 6.45 / 1.22, MEM 7.35 / 4.94 |
| `mt_rate_mem_edge` | edge | 0.679 0.579 0.579 0.274 0.273 0.483 0.000 | INT_A 6.31 / 1.11, INT_B 6.54 / 1.22, MEM 6.17 / 4.12 |

The class mixes were taken from the same runs. Over whole traces the memory
set meets its rule (`make class-mix-check`), but its rate windows cover
mostly the kernels' fill phases, so their store share is higher, and the
one store-address port of the main build allows 5.56. The timing figures of the units and the stopped runs,
with their revisions and run times, are in the Safi-SMT Engine
Implementation Data Sheet.

## Release 1.0

Release 1.0 is the revision that carries this README. It holds both builds
of the engine with every feature of the table above, the testbench with its
reference model and the three kernel sets, the proofs of `make formal`, and
the synthesis and layout flows. Its figures are those of the tables above,
and its checks ran as given under Use.

The release contains:

- the main build (four threads, six wide, ten ports) and the edge build
  (two threads, four wide, seven ports) from one RTL, with the register
  header `include/sf_regs.h`;
- reconfiguration while the other threads run: SMT mode, park, offline and
  online in drain or flush policy, interrupts, limits and reserves applied
  at a safe point, and port fences;
- selective replay with speculative load wakeup, checkpoints with the
  walker as fallback, move elimination (main build) and the retire report;
- the Interface Specification, Microarchitecture, Configuration Registers,
  Test Plan, Design Review, the two protocol models and the Implementation
  Data Sheet.

The release does not meet every figure of the requirements. The rename
rate misses 5.4 and 3.6 on every kernel set, the whole main engine has not been
timed since `sf_rob` was restructured to meet 400 MHz, the unnamed threads keep under 80%
after some changes on the rate kernels and under random traffic on the edge
build, and the layout covers five units of the reduced build (`make pnr` fails). The proofs of retire order and of
one reissue per cancel are bounded. Every miss, failing test and weakness
is listed in the Safi-SMT Known Issues.

## Known Issues

Failing tests, missed targets, features not yet built and known weaknesses
are listed in the Safi-SMT Known Issues.

## Documents

The table below maps each document title to its file.

| Title | File |
|-------|------|
| Safi-SMT Engine Interface Specification | doc/interface.rst |
| Safi-SMT Engine Microarchitecture | doc/microarchitecture.rst |
| Safi-SMT Engine Configuration Registers | doc/registers.rst, with include/sf_regs.h |
| Safi-SMT Engine Design Review | doc/design_review.rst |
| Safi-SMT Engine Test Plan | doc/test_plan.rst |
| Safi-SMT Replay-Cancel Model | doc/replay_model.rst |
| Safi-SMT Reconfiguration Model | doc/reconfig_model.rst |
| Safi-SMT Engine Implementation Data Sheet | doc/implementation.rst |
| Safi-SMT Known Issues | doc/known_issues.rst |
