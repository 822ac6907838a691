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
| Every thread of the build at once (four on the main build, two on the edge build), each running its own program and checked against its own commit trace, with SMT mode and limits set through APB before traffic: per-thread backpressure, misses, bank conflicts, mispredictions with and without checkpoints, exceptions and refetches, kills of several threads in one cycle, a load miss meeting its own flush, moves across a checkpoint restore, one thread at its limit while the others rename from their reserves, weights 1 and 15, reset in mid-traffic | `make test-top-main`, `make test-top-edge` (tests `mt_*`) |
| Top-level monitors: reissue once per cancel and shadow kill after every miss at the ports, worst rename wait of each thread; bound checkers for per-thread retire order, thread isolation of kills, walks, alias tables and checkpoints, mapped registers with nonzero counts, APB4 handshake | every top-level test |
| Reconfiguration under four-thread traffic (edge: two), checked against the model with every other thread's retire stream exact: mode changes with a second change refused while one is in progress and a reset in the middle of a change, a mode change that empties the register pool, park and unpark with the resume point and its branch tag, interrupts, offline and online in drain and flush policy and with the drain bound expiring, offline with an integer or FP divide in flight, offline under continuous mispredictions of the other threads, fence and unfence of every ALU and FP port, apply with every refused case, a mispredict, an exception and a mode switch in one cycle, and the throughput of the unnamed threads on a steady loop | `make test-top-main`, `make test-top-edge` (tests `reconf_*` not listed in dv/tb/known_failures.list) |
| A `MODE` write refused with `LIMIT_POOL` when the limits in force pass a pool, threads brought online only once every thread is within its limits, a guaranteed walker turn for offline releases, `park_ack` high exactly while a thread is parked | same, and `make test-cfg`, `make test-rob` |
| Atomics (LR/SC and AMOs) in a program of the project's own, taking a load credit only | same (tests `atomics_*`) |
| Stall-reason counters at the top against idle, limit-held and credit-starved threads; every thread's reason against the documented order in the unit test | same (tests `mt_stall_*`), `make test-thread_sel` |
| Whole register map at the top on both builds from the register header: reset values, reads, writes, strobes, reserved bits, read-only and write-one-to-clear fields, unmapped addresses, error and interrupt causes, live copies at apply, counters during traffic, a transfer in the first cycle after reset and one in reset | `make test-top-main`, `make test-top-edge` (tests `regs_*`) |
| Rename tables, move elimination with reference counts, free lists | `make test-rat`, `make test-freelist` |
| Thread select, partitions and allowances in two registered stages, dispatch steering by open ports, halved INT_B limits while an INT_B port is fenced | `make test-thread_sel`, `make test-top-main` (tests `reconf_steady_fence`, `reconf_fence`) |
| Checkpoint store; configuration registers, thread state machines and handshakes at unit level | `make test-ckpt`, `make test-cfg` |
| Issue queues with age matrices, producer-entry wakeup and spare picks between sibling ports | `make test-iq` |
| Busy table, scheduled and speculative wakeups, selective replay, atomics on the first load port | `make test-sched`, `make model` |
| Reorder buffer, retire at full width outside the walker's offline turn, recovery merge, walker | `make test-rob` |
| Replay-cancel and reconfiguration handshake models in Murphi | `make model` (outside CI) |
| Unit synthesis through the stock OpenROAD flow's synthesis step, timed with OpenSTA | `make synth-<unit>` (outside CI) |
| Mutants: 44 one-line faults of the units whose own tests pass, each applied to a copy and found by its code text, with a row that does not apply failing the run | `make mutants-ci`, `make mutants-check` |

## Use

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint`, `make test` and `make elab` on both builds under one
make sized from the processor count, with the longest jobs first, then
`make mutants-ci`. `make test` builds the test programs and their commit
traces (`make programs`), the unit testbenches and the top-level suites. A
top-level test listed in dv/tb/known_failures.list is reported as KNOWN and
does not fail the run. `TOP_FILTER=<regex>` runs a subset of the top-level
tests and `TOP_JOBS` sets how many run at once. `.ci/run` installs ccache,
which the simulator builds use when it is present. `make model` (the Murphi
models, with rumur), `make synth`, `make synth-<unit>` and `make pnr` run
outside CI.

On an 8-core machine that was also running two synthesis jobs, `bash .ci/run`
reached the end of lint, test and elab 13 minutes 28 seconds after it
started, package installation included, which misses the ten-minute aim.
The previous run, on an idle machine and with fewer tests, took 8 minutes
12 seconds.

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
| Micro-ops renamed per cycle, four threads (edge: two) on independent integer kernels, no mispredictions | at least 5.4 (edge 3.6) | 4.91 (missed) | 3.30 (missed) | `make test-top-main`, `make test-top-edge` (tests `mt_rate`, `mt_rate_edge`) |
| Replayed issues with 10% of loads missing, four threads (edge: two) | under 12% | 0.52% (11.6% of loads missed) | 0.85% (11.8% of loads missed) | same, test `mt_miss10` |
| Longest wait of a thread with ready micro-ops for a rename slot, over every passing multithreaded test | 32 cycles at most | 12 | 11 | same, MEASURE `rename_wait_max` of the `mt_*` tests |
| Worst completion of a change after its request: mode change, offline (with a divide in flight), park, apply, fence | 1,500 cycles | 165, 461, 85, 27, 11 | 133, 60, 34, 23, 7 | same, MEASURE `change_*` of the `reconf_*` tests |
| Throughput kept by unnamed threads during a change, steady loop, lowest window: interrupt, apply, offline or online, park or unpark, mode, fence or unfence | at least 80% | 95.2, 98.0, 91.0, 92.2, 93.1, 87.2 | 97.9, 96.6, 96.0, 94.3, 101.7, 92.8 | same, tests `reconf_steady_*` (noise floor 96% to 104% with no change) |
| Throughput kept by unnamed threads, four rate kernels that together exceed the rename rate, lowest window: fence, unpark, online | at least 80% | 75.1 (missed), 72.0 (missed), 80.2 | not run | `make test-top-main`, tests `reconf_share_*` |
| Micro-ops renamed per cycle, one thread, no mispredictions | not a target | 4.42 | 3.51 | same, test `int_rate` |
| Wakeup-select loop of `sf_iq`, slow corner | 0 ps or more | +1,256 ps | not run | `make synth-iq` |
| Worst setup slack of each unit alone, 400 MHz, slow corner: `sf_iq`, `sf_rat`, `sf_freelist`, `sf_ckpt`, `sf_replay`, `sf_cfg` | 0 ps or more | +221, +265, +277, +682, +424, +194 ps | not run | `make synth-<unit>` |
| Worst setup slack of `sf_thread_sel` alone | 0 ps or more | -961 ps (missed; best revision -716 ps) | not run | `make synth-thread_sel` |
| Worst setup slack of `sf_dispatch` alone | 0 ps or more | -467 ps (missed) | not run | `make synth-dispatch` |
| Worst setup slack of `sf_busy` alone | 0 ps or more | -992 ps (missed) | not run | `make synth-busy` |

`sf_rob`, the whole engine and the layout have no timing figure,
and the RTL on main holds later changes to `sf_dispatch`, `sf_rat` and
`sf_rob_tags` than the revisions timed. The figures of the
synthesis runs, with their revisions and run times, are in the Safi-SMT
Engine Implementation Data Sheet.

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
| Safi-SMT Replay-Cancel Model | doc/replay_model.rst |
| Safi-SMT Reconfiguration Model | doc/reconfig_model.rst |
| Safi-SMT Engine Implementation Data Sheet | doc/implementation.rst |
| Safi-SMT Known Issues | doc/known_issues.rst |
