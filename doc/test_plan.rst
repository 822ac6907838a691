==========================
Safi-SMT Engine Test Plan
==========================

1 Design
========

The top-level tests run the engine against the reference model on the
committed instruction streams of freestanding RISC-V programs. Each program
is built by ``dv/tb/programs.mk``, run in QEMU, and its commit trace is fed
to the testbench front end of one thread. Two groups of tests measure
throughput: the rate tests, which check the rename rate of the requirements,
and the share tests, which check the throughput kept by the threads that a
reconfiguration change does not name.

2 Rate Kernel Sets
==================

2.1 Sets
--------

A rate test runs one kernel per thread with a front end that never
mispredicts (``+oracle``) and measures the ops renamed per cycle over a
window of at least 21,000 cycles. The main build must rename at least 5.4
ops per cycle with four threads, and the edge build at least 3.6 with two.
The edge build runs a pair of kernels of a set. The sets are listed in the
table below, thread 0 first.

================  =======================================  ========================================
Set               Kernels                                  Tests
================  =======================================  ========================================
rate kernels      ``kern_checksum``, ``kern_sort``,        ``mt_rate``, ``mt_rate_edge``
                  ``kern_string``, ``kern_chase``
second set        ``mix_copy``, ``mix_matrix``,            ``mt_rate_mix``, ``mt_rate_mix_edge``,
                  ``mix_parse``, ``mix_tree``              ``mt_rate_mix_edge_b``
memory set        ``mem_hash``, ``mem_list``,              ``mt_rate_mem``, ``mt_rate_mem_edge``
                  ``mem_copy``, ``mem_sort``
================  =======================================  ========================================

The first two sets need an ALU port for 74% to 83% of their ops and hold
only 6% to 9% stores and 9% to 18% loads, so the ALU ports bound their rate
near the main build's target. They stay in the suite as ALU-dense code. The
memory set has the memory density of ordinary integer code and is held to
the rule of section 2.2. Its kernels are a chained hash table with inserts,
lookups and removals (``mem_hash``), a least-recently-used cache kept as an
index and a doubly linked list (``mem_list``), word and string library
routines (``mem_copy``) and a byte-wise radix sort of records with binary
searches (``mem_sort``). The edge build runs ``mem_hash`` and ``mem_list``.

2.2 Class-Mix Rule of the Memory Set
------------------------------------

The memory set must meet the limits below for the four threads together
and for each thread alone, on the main build, and its edge pair must meet
them for both threads together and for each thread, on the edge build.
Shares are of all committed instructions of a trace.

=====================================  ===========
Class                                  Share
=====================================  ===========
Loads                                  20% to 30%
Stores                                 8% to 14%
Branches and jumps                     10% to 20%
Ops that need an ALU port              at most 66%
=====================================  ===========

The rule is fixed before any kernel of the set is written and is checked
from the commit traces alone, with no engine run. The kernels are real
integer algorithms, a different one on each thread, and they are not
edited after their first engine run.

2.3 Class-Mix Measurement
-------------------------

``sf_class_mix`` decodes every instruction of a commit trace with the
reference model's decoder and counts its class. An op needs an ALU port
when it is a plain ALU op, a branch or jump, a multiply, a divide or a
system op. Ops that complete at rename need no port: zero idioms on both
builds, and integer and FP register moves on the main build only, which
eliminates them. A load or store of the AMO class counts as neither. The
tool also gives the ceiling that each port group puts on the rename rate,
the number of ports of the group divided by its share of ops.

``make class-mix-check`` runs the tool on the memory set for both builds
and fails when a kernel or a set breaks a limit of section 2.2, or when a
trace is missing or a line of it cannot be decoded. ``make class-mix``
prints the mix of every set without a verdict.

3 Share Window
==============

A share test requests a change while every thread runs a long program and
compares, for each thread that the change does not name, the ops it
accepted in a window that starts at the request with those of an equal
window just before it. The window is at least the share window and covers
the whole change. The requirements ask that the unnamed threads keep at
least 80% of their prior throughput. The same measurement on a run with
no change at all (a control) gives the spread of the windows caused by the
programs alone, and the share window must be long enough that this spread
cannot fail the 80% target.
