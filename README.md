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
| Rename tables, move elimination with reference counts, free lists | `make test-rat`, `make test-freelist` |
| Thread select, partitions and allowances, dispatch steering | `make test-thread_sel` |
| Checkpoint store; configuration registers, thread state machines and handshakes at unit level | `make test-ckpt`, `make test-cfg` |
| Issue queues with age matrices and producer-entry wakeup | `make test-iq` |
| Busy table, scheduled and speculative wakeups, selective replay | `make test-sched`, `make model` |
| Reorder buffer, retire, recovery merge, walker | `make test-rob` |
| Mutants: one-line faults of the units whose own tests pass, each on a copy | `make mutants-ci` |

## Use

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint`, `make test` and `make elab` on both builds, then
`make mutants-ci`. `make test` builds the test programs and their commit
traces (`make programs`), the unit testbenches and the top-level suites. A
top-level test listed in dv/tb/known_failures.list is reported as KNOWN and
does not fail the run. `make model` (the replay-cancel Murphi model, with
rumur), `make synth`, `make synth-<unit>` and `make pnr` run outside CI.

The test programs are built with gcc-riscv64-unknown-elf. Their commit logs
come from QEMU's riscv64 user-mode emulator (Debian package qemu-user) with
per-instruction register logging, because Spike is not served by the package
registries used here. QEMU is the nearest served substitute, and every traced
instruction is re-executed by the testbench's own decoder to check the trace.

## Measured Results

The table below gives the figures measured so far against the requirements'
targets, with the make target that measured each. A target that has not been
measured is listed in the Safi-SMT Known Issues.

| Figure | Target | Main | Edge | Make target |
|--------|--------|------|------|-------------|
| Replayed issues with 10% of loads missing, one thread | under 12% | 1.18% | 1.14% | `make test-top-main`, `make test-top-edge` (test `miss10`) |
| Micro-ops renamed per cycle, one thread, no mispredictions | not a target (the 5.4 and 3.6 targets are for four and two threads) | 4.22 | 3.41 | same, test `int_rate` |
| Worst setup slack of `sf_thread_sel` alone, 400 MHz, slow corner | 0 ps or more | -570 ps | not run | `make synth-thread_sel` |
| Worst setup slack of `sf_rat` alone | 0 ps or more | -633 ps | not run | `make synth-rat` |
| Worst setup slack of `sf_cfg` alone | 0 ps or more | +602 ps | not run | `make synth-unit UNIT=sf_cfg` |

The wakeup-select loop of `sf_iq` has not been timed yet. The figures of the
runs are in the Safi-SMT Engine Implementation Data Sheet.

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
| Safi-SMT Engine Implementation Data Sheet | doc/implementation.rst |
| Safi-SMT Known Issues | doc/known_issues.rst |
