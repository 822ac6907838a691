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
| Branches without a checkpoint: a thread renames past several open branches without a checkpoint, and a misprediction walks back from the oldest; checkpoints run out on every thread with branches waiting on divides and slow load misses | same (tests `mt_branch_cap*`), `make test-thread_sel` (scenario `branch_cap`) |
| Top-level monitors: reissue once per cancel and shadow kill after every miss at the ports, worst rename wait of each thread; bound checkers for per-thread retire order, thread isolation of kills, walks, alias tables and checkpoints, mapped registers with nonzero counts, APB4 handshake | every top-level test |
| Reconfiguration under four-thread traffic (edge: two), checked against the model with every other thread's retire stream exact: mode changes, park and unpark, interrupts, offline and online in drain and flush policy and with the drain bound expiring, offline with a divide in flight, fence and unfence of every ALU and FP port, apply with every refused case, a mispredict, an exception and a mode switch in one cycle, the throughput of the unnamed threads on a steady loop and under random traffic | same (tests `reconf_*` not listed in dv/tb/known_failures.list) |
| A thread brought back from OFFLINE while its park is requested goes to PARKED without an ACTIVE cycle; `STATUS` in the set-up phase after a `MODE` or `FENCE` write, `FENCE_STATE` during a fence, `THREAD_REQ` with live requests | same (tests `reconf_offline_hold_park`, `reconf_status` and `reconf_offline_to_park` on both builds), `make test-cfg` |
| Atomics (LR/SC and AMOs) in a program of the project's own, taking a load credit only | same (tests `atomics_*`) |
| Stall-reason counters at the top against idle, limit-held and credit-starved threads and a thread parked with ops staged; every thread's reason against the documented order in the unit test; replay and fallback counters by value for threads with no kills | same (tests `mt_stall_*`, `regs_count_exact`), `make test-thread_sel` |
| Whole register map at the top on both builds from the register header | same (tests `regs_*`) |
| Rename tables, move elimination with reference counts, banked free lists with one write and one read per bank | `make test-rat`, `make test-freelist` |
| Thread select with fits formed a cycle ahead of the pick, partitions and allowances in two registered stages, dispatch steering by open ports | `make test-thread_sel`, `make test-top-main` |
| Checkpoint store; configuration registers, thread state machines and handshakes at unit level | `make test-ckpt`, `make test-cfg` |
| Issue queues with age matrices, producer-entry wakeup and spare picks between sibling ports | `make test-iq` |
| Busy table with cancels and hit clears taken a cycle late and applied by the queue to the entry it writes, scheduled and speculative wakeups, selective replay | `make test-sched`, `make model` |
| Reorder buffer, retire at full width outside the walker's offline turn, recovery merge, walker, and a unit test that shows the walker's offline turn is needed | `make test-rob` |
| Formal proofs at small sizes: free list heads, reference counts, free totals and occupancy against a shadow of every register's state; the age-matrix pick of a port pair; the flush, release, park and offline handshakes with their response bounds; the segment pool and lists of the reorder buffer, bounded; mutants m29 and m47 proved equivalent (m47 at the formal and reduced sizes) | `make formal` (in CI), `make formal-full` (outside CI) |
| Line and branch coverage of the RTL over the unit and top-level suites of both builds, merged, per unit against 90%, and the test plan's cover points at the ports, APB and reference model | `make coverage`, `make ci` |
| Mutants: one-line faults of the units, each applied to a copy and found by its code text, with a row that does not apply failing the run | `make mutants-ci`, `make mutants-check` |
| Replay-cancel and reconfiguration handshake models in Murphi | `make model` (outside CI) |
| Unit synthesis through the stock OpenROAD flow's synthesis step with identical module bodies merged before mapping, timed with OpenSTA; bottom-up engine synthesis and timing of the linked unit netlists | `make synth-<unit>`, `make synth`, `make synth-edge` (outside CI) |
| Layout of `sf_replay` and of the reduced-build `sf_dispatch` at both corners, with a check that fails on a missing figure or names the stage of a stopped run; reset from unknown values in Icarus on unit netlists | `make pnr`, `make pnr-check`, `make gl-reset`, `make gl-reset-unit` (outside CI) |
| Top-level tests with the netlist of `sf_replay` or `sf_cfg` in place of its RTL, with the ASAP7 cell models | `make gl-top UNIT=<module>` (outside CI) |

## Use

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint`, `make elab`, `make formal` and `make test` on both
builds under one make sized from the processor count. The simulators are
built with coverage in `build/cov`, so the same test run gives the coverage
report, and `make mutants-ci` follows. `make test` builds the test programs
and their commit traces (`make programs`), the unit testbenches and the
top-level suites. A top-level test listed in dv/tb/known_failures.list is
reported as KNOWN and does not fail the run, and a coverage shortfall listed
in dv/cov/known_shortfalls.list is reported the same way. `TOP_FILTER=<regex>`
runs a subset of the top-level tests and `TOP_JOBS` sets how many run at
once. `make coverage` builds and runs the suites with coverage on its own.
`.ci/run` installs ccache, which the simulator builds use when it is present.
`make model` (the Murphi models, with rumur), `make formal-full`,
`make synth`, `make synth-edge`, `make synth-<unit>`, `make pnr` and
`make gl-reset` run outside CI.

On an 8-core machine without other jobs, `bash .ci/run` on a clean clone of
55ad9c3 passed in 62 minutes 30 seconds, package installation, the
instrumented tests of both builds, the coverage report and the mutants
included, so the 30-minute aim is missed. The longest top-level tests take
219 s to 299 s there (`regs_counters`, `mt_kill_response` and the three
`mt_branch_cap` tests), and the mutants take about 25 minutes. A run beside
the whole-engine synthesis and a layout run, at a load average of 15 to 20,
stopped four of those tests at the wall-clock limit of 600 s per test
(`TOP_TIME_LIMIT`).

The layout flow takes the engine unit by unit, and every unit but
`sf_replay` and `sf_cfg` from the reduced layout build (`SYN_BUILD=small`:
two threads, four wide, 96 integer and 96 FP registers, a 64-entry reorder
buffer, 8 checkpoints and 8-entry queues), because the units of the main
build are far past the size that the stock flow routes in a few hours. The
unit RTL is the same, and only the build package differs.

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
| Micro-ops renamed per cycle, four threads (edge: two) on independent integer kernels, no mispredictions: rate kernels | at least 5.4 (edge 3.6) | 4.81 (missed) | 3.21 (missed) | `make test-top-main`, `make test-top-edge` (tests `mt_rate`, `mt_rate_edge`) |
| Same, second kernel set (copy and compare, matrix and histogram, table-driven tokenizer, tree and list walks) | at least 5.4 (edge 3.6) | 4.78 (missed) | 3.11 and 2.99 (missed) | same (tests `mt_rate_mix`, `mt_rate_mix_edge`, `mt_rate_mix_edge_b`) |
| Same, memory set (hash table, LRU cache, library copies and compares, radix sort), held to the class-mix rule of the Safi-SMT Engine Test Plan | at least 5.4 (edge 3.6) | 4.32 (missed) | 2.85 (missed) | same (tests `mt_rate_mem`, `mt_rate_mem_edge`, at 78b6094) |
| Replayed issues with 10% of loads missing, four threads (edge: two) | under 12% | 0.50% (11.2% of loads missed) | 0.74% (9.7% of loads missed) | same, test `mt_miss10` |
| Longest wait of a thread with ready micro-ops for a rename slot, over every passing multithreaded test | 32 cycles at most | 15 | 13 | same, MEASURE `rename_wait_max` of the `mt_*` tests |
| Worst completion of a change after its request: mode change, offline (with a divide in flight), park, apply, fence | 1,500 cycles | 427, 462, 49, 27, 11 | 229, 69, 39, 23, 9 | same, MEASURE `change_*` of the `reconf_*` tests |
| Throughput kept by unnamed threads during a change, steady loop, lowest window: interrupt, apply, offline or online, park or unpark, mode, fence or unfence | at least 80% | 80% or more in every window (every `reconf_steady_*` test passes) | same | same, tests `reconf_steady_*` |
| Same, four rate kernels that together exceed the rename rate | at least 80% | first window under 80%: 77.2% (fence), 78.9% (unpark), 78.0% (online in two steps) (missed) | not run | `make test-top-main`, tests `reconf_share_*` |
| Same, random traffic: apply, interrupt, offline or online, mode, park or unpark, fence | at least 80% | apply, interrupt, offline and online, mode and park pass; first window under 80%: fence 77.3% (missed) | apply, interrupt, mode and online in drain policy pass; first window under 80%: online in flush policy 79.2%, unpark 76.9%, fence 70.3% (missed) | same, tests `reconf_rand_*` (no change: 84.9% to 120.4% main, 93.0% to 105.7% edge) |
| Micro-ops renamed per cycle, one thread, no mispredictions | not a target | 4.31 | 3.27 | same, test `int_rate` |
| Wakeup-select loop of `sf_iq`, slow corner | 0 ps or more | +912 ps | not run | `make synth-iq` at 49d9a28 |
| Worst setup slack of each unit alone, 400 MHz, slow corner: `sf_busy`, `sf_freelist`, `sf_rat`, `sf_ckpt`, `sf_replay`, `sf_cfg` | 0 ps or more | +226, +372, +330, +720, +428, +168 ps | +289, +403, +461, +891, +454, +521 ps | the parts of the engine run at 790b13a (main) and of `make synth-edge` at f837670 (edge) |
| Worst setup slack of `sf_iq` and `sf_dispatch` alone | 0 ps or more | `sf_iq` +237 ps (459,997 cells), `sf_dispatch` +260 ps | +459, +450 ps before the queue write moved a cycle later | `make synth-iq` at 49d9a28; `sf_dispatch` from its part of the engine run at 790b13a; edge from `make synth-edge` at f837670 |
| Worst setup slack of `sf_rob` alone | 0 ps or more | -1,553 ps (missed), 586,975 cells, 572 s | -97 ps in-to-reg (missed) | `make synth-rob` at 2b6bc76; edge from `make synth-edge` at f837670 |
| Worst setup slack and size of `sf_thread_sel` alone | 0 ps or more, well under 173,249 cells | +89 ps, 153,382 cells | +222 ps (RTL before the last two thread select changes) | `make synth-thread_sel` at dcaaa31; edge from `make synth-edge` at f837670 |
| Whole engine, linked unit netlists | 0 ps or more, in three hours | -941 ps (missed, inside `sf_rob`), 1,981,164 cells, 9,616 s on a shared machine; move-elimination count path +611 ps | +59 ps, 867,904 cells, parts of the current units from two runs (+66 ps, 2,119 s in one run at f837670) | the steps of `make synth` (`make eng-parts`, `make eng-time`, `make eng-report`) at 790b13a, before the stall flag of thread select; edge from `make synth-edge` at f837670 with the parts of `sf_iq`, `sf_dispatch` and `sf_thread_sel` linked in by `make eng-part` and `make eng-time` |
| Layout of `sf_replay`: cells, utilization, setup and hold slack slow and fast corner, DRC | every net routed, no DRC, no negative slack | 3,983 cells, 21%, WC +155 / +51 ps, BC +624 / +49 ps, 0 DRC, 6,773 s, 2.2 GB; `sf_cfg` stopped in detailed routing on main and on the reduced build (missed) | not run | `make pnr UNIT=<module>`, `make pnr-check UNIT=<module>` |
| Layout of the reduced-build `sf_dispatch` (two threads, four wide, the sizes of the layout build) | same | 12,155 cells, 23%, WC +313 / +23 ps, BC +688 / +31 ps, 0 DRC, 1,294 s, 5.7 GB; reduced `sf_ckpt` and `sf_freelist` stopped twice each (missed) | not a separate build | `make pnr UNIT=sf_dispatch SYN_BUILD=small SYN_CORES=3`, `make pnr-check` |
| Line and branch coverage of the RTL, both builds merged | 90% each | 98.4% of lines, 97.8% of branches, every unit 91.4% or more of lines and 94.1% or more of branches; 61 of 63 cover points hit, the other 2 listed | both builds merged | `make ci`, `make coverage` |
| Mutants killed | every row, at most two waived | 42 rows: 40 killed, m29 and m47 waived as proved equivalent (`make formal`, m47 at the formal sizes) | main build | `make mutants-ci`; m47 survives `test-rob` in `MUTANT_IDS=m47 make mutants` at 49d9a28 |

The class mix of the ops renamed in each rate window, in percent, and the
rate that the ALU ports allow are given below (`make class-mix-window`).

| Set | Build | Test | ALU | Branch | Mul | Div | Load | Store | Moves | Zero idioms | Need an ALU port | Ceiling |
|-----|-------|------|-----|--------|-----|-----|------|-------|-------|-------------|------------------|---------|
| rate kernels | main | `mt_rate` | 58.4 | 17.3 | 1.7 | 0.0 | 9.4 | 8.8 | 4.4 | 0.0 | 77.4 | 5.17 |
| rate kernels | edge | `mt_rate_edge` | 64.0 | 18.5 | 0.6 | 0.0 | 10.2 | 6.7 | 0.0 | 0.0 | 83.1 | 3.61 |
| second set | main | `mt_rate_mix` | 51.1 | 19.2 | 3.4 | 0.0 | 17.1 | 6.2 | 2.1 | 0.9 | 73.7 | 5.43 |
| second set | edge | `mt_rate_mix_edge` | 55.0 | 15.3 | 5.1 | 0.0 | 17.6 | 6.5 | 0.0 | 0.5 | 75.4 | 3.98 |
| second set | edge | `mt_rate_mix_edge_b` | 50.4 | 23.9 | 1.4 | 0.0 | 17.0 | 5.8 | 0.0 | 1.5 | 75.7 | 3.96 |
| memory set | main | `mt_rate_mem` | 46.9 | 14.6 | 2.2 | 0.0 | 16.3 | 18.2 | 1.8 | 0.0 | 63.7 | 6.28 |
| memory set | edge | `mt_rate_mem_edge` | 46.7 | 16.2 | 1.2 | 0.0 | 19.0 | 16.9 | 0.0 | 0.0 | 64.1 | 4.68 |

The first two sets' class mixes were taken before the thread select change,
from the logs of the rate tests. The memory set's were taken at 78b6094.
Over whole traces the memory set meets its rule (`make class-mix-check`),
but its rate windows cover mostly the kernels' fill phases, so their store
share is higher, and the one store-address port of the main build allows
5.49. The timing figures of the units and the stopped runs,
with their revisions and run times, are in the Safi-SMT Engine
Implementation Data Sheet.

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
