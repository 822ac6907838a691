=========================================
Safi-SMT Engine Implementation Data Sheet
=========================================

1 Design
========

The engine is implemented in ASAP7 at one core clock of 400 MHz (2,500 ps).
Every array is built from flops, so synthesis maps the RTL to standard cells
only. Timing is closed unit by unit first, each unit alone with an I/O budget,
and then checked on the whole engine after synthesis.

Synthesis is the synthesis step of the stock OpenROAD flow, run from the
project's flow configuration (``syn/orfs/config.mk``) with the ``read_slang``
front end. The flow's own Yosys script and its ``abc`` speed script map the
design onto the ASAP7 RVT cells of the slow corner, with the clock period of
the design's SDC as the delay target. Mapping is hierarchical: a module
estimated above 1,000 NAND2 equivalents (the platform default) is kept as its
own module and smaller ones are flattened into their parents. OpenSTA then
times the netlist at the slow corner with ideal clocks and no wire load.

A unit whose ports are interface modports is synthesized through a wrapper
(``syn/<unit>_syn_top.sv``) that instantiates the interfaces and exposes
every modport signal as a flat port, so that every port gets an I/O
constraint. The wrappers hold wiring only.

2 Flow Settings
===============

The table below gives the settings that differ from the flow and platform
defaults.

==========================  ===========  ===================================
Setting                     Value        Reason
==========================  ===========  ===================================
``SYNTH_HDL_FRONTEND``      ``slang``    SystemVerilog interfaces and packages
``SYNTH_ARGS``              ``-noabc``   no generic ``abc`` pass before mapping
``SYNTH_HIERARCHICAL``      1            flat mapping of the large units is slow
``SYNTH_MEMORY_MAX_BITS``   1,000,000    inferred arrays are mapped to flops
``ADDER_MAP_FILE``          empty        adders are mapped by ``abc``
``CORNER``                  ``WC``       slow corner for mapping and timing
``NUM_CORES``               2            shared machine
==========================  ===========  ===================================

The flow reads the clock period for ``abc`` from the ``clk_period`` variable
of the SDC, so every SDC of the project sets the period through that name.

Hierarchical mapping hands every kept module to ``abc`` as one call, and the
time of a call grows faster than the size of the module. A unit whose logic
sits in one large module therefore maps slowly whatever the size threshold,
because the threshold only decides which small modules are flattened into
their parents. Every line of the flow log (``build/syn/<unit>/flow.log``)
starts with the seconds since the start of the run, so the time of each pass
and of each ``abc`` call on a kept module can be read from it, also for a run
that was stopped. Yosys itself runs without time stamps, because the flow
reads module names back from its log when it sizes the hierarchy and a
stamped name is not found.

3 Constraints
=============

The table below gives the unit constraints (``syn/sf_unit.sdc``). Input and
output delays are a fraction of the period, so two units joined by a
combinational path each keep 70% of the cycle and a feedthrough keeps 40%.

=========================  ===========================  ===================
Item                       Value                        Applies to
=========================  ===========================  ===================
Clock                      2,500 ps, ``core_clk``       ``clk``
Input delay, maximum       750 ps (0.30 of the period)  data inputs
Input delay, minimum       125 ps (0.05 of the period)  data inputs
Output delay, maximum      750 ps (0.30 of the period)  all outputs
Output delay, minimum      125 ps (0.05 of the period)  all outputs
Driving cell               ``BUFx2_ASAP7_75t_R``        data inputs
Output load                3.9 fF                       all outputs
Reset                      false path                   ``rst_n``
=========================  ===========================  ===================

The reset is false-pathed in the unit constraints because its net reaches
every control flop and is buffered only in the layout flow. Timing it on the
unbuffered netlist would report the fanout of that net, not the logic.

The whole engine is timed with its own constraints (``syn/sf_engine.sdc``).
They give every port except the clock separate minimum and maximum delays with
the same figures as the table above, including ``rst_n``, and declare no
timing exception. The timing report leaves ``rst_n`` out of its path groups
until the reset is buffered. The layout constraints of a unit
(``syn/orfs/constraint.sdc``) keep the same clock and delays and time the
reset as a data input.

The slow corner uses the ASAP7 RVT NLDM libraries at SS, 0.63 V and 100 C
(the platform's WC corner). The fast corner of the layout flow uses FF,
0.77 V and 25 C.

4 Make Targets
==============

The targets below run outside CI. Each writes its outputs under
``build/syn/<unit>/`` or ``build/pnr/<unit>/``, and its summary to
``build/syn/<unit>/report.txt``.

=================================  ==========================================
Target                             Result
=================================  ==========================================
``make synth-<unit>``              One unit alone (``make synth-iq`` for
                                   ``sf_iq``), synthesis and timing
``make synth-unit UNIT=<module>``  Same, by module name
``make synth``                     The whole engine, main build
``make syn-time UNIT=<module>``    Timing only, on the existing netlist
``make pnr UNIT=<module>``         Layout flow for one unit
=================================  ==========================================

A wall-clock limit in seconds is set with ``SYN_TIME_LIMIT`` (for example
``make synth-rob SYN_TIME_LIMIT=3600``). A run stopped by the limit fails,
prints the last pass that it started and gives no figure. A dry run of any
synthesis target (``make -n synth-<unit>``) prints the flow call without
starting the flow.

Each report gives the leaf cell and flop counts, the cell count under each
top-level instance, the worst setup and hold slack, the worst setup slack of
the in-to-reg, reg-to-out, reg-to-reg and in-to-out paths with their end
points and depth, the run time of synthesis and of timing, and the worst path in full.
The depth of a path is the number of logic cells on it, the launching flop
excluded, and the report gives the buffers among them separately. The target
fails when a report line is missing, when OpenSTA reports an error
or a warning other than the libraries' own (warning 1212), when the netlist
holds a latch, or when Yosys finds a combinational loop.

The wakeup-select loop of ``sf_iq`` is the worst flop-to-flop path that starts
and ends at the ready flop of a queued source (``u_src.ready_q``). It runs
through the request, the age-matrix picker, the grant and the producer-entry
record of the consumer. The report gives its slack overall and for the ready
flops of each queue, and the slack of the same grant into the queue's own
entry state (``issued_q`` and ``valid_q``).

5 Unit Results
==============

The table below gives the size and the worst setup slack of each unit alone
at 2,500 ps and the slow corner. Slack is in picoseconds for each path group,
a negative figure misses 400 MHz, and "none" marks a group without a path.

=================  =======  =======  ======  ==========  =========  ==========  =========
Unit               Commit   Cells    Flops   Reg-to-reg  In-to-reg  Reg-to-out  In-to-out
=================  =======  =======  ======  ==========  =========  ==========  =========
``sf_thread_sel``  adc27bd  114,336  5,263   -1,786.0    -1,978.3   1,409.3     684.2
``sf_thread_sel``  2b6f543  153,630  8,555   -716.2      889.8      821.2       734.7
``sf_thread_sel``  98368f8  173,249  9,512   -961.2      889.8      851.3       678.3
``sf_rat``         adc27bd  158,484  4,120   963.3       329.3      219.2       -419.2
``sf_rat``         a5dfe67  165,797  5,412   747.6       265.0      519.4       284.0
``sf_iq``          adc27bd  432,318  22,030  344.6       -239.2     440.0       287.0
``sf_iq``          040c6f6  446,922  22,020  827.5       220.8      444.1       252.3
``sf_replay``      ff10b72  3,857    248     1,286.5     638.1      1,083.8     423.9
``sf_cfg``         ff10b72  36,369   4,178   1,279.6     175.9      1,473.2     none
``sf_cfg``         19c81d1  38,933   4,175   1,229.6     193.8      1,448.9     none
``sf_rob_tags``    2dd2662  30,345   2,088   1,882.4     1,234.4    1,174.1     530.2
``sf_dispatch``    a5dfe67  57,573   1,873   -2,042.5    -3,200.7   1,162.7     47.6
``sf_dispatch``    ee9fe81  49,257   3,473   134.9       -1,304.6   1,156.4     -0.5
``sf_dispatch``    81ab441  52,528   3,503   206.4       -467.3     1,172.8     -0.7
``sf_freelist``    a5dfe67  212,356  6,459   649.4       -40.1      1,075.0     476.7
``sf_freelist``    8fc3395  215,174  6,459   1,148.0     277.4      1,086.4     476.7
``sf_ckpt``        a5dfe67  156,641  19,545  1,334.1     681.6      1,634.6     none
``sf_busy``        5505296  495,769  9,166   512.1       -253.7     -182.4      -991.6
=================  =======  =======  ======  ==========  =========  ==========  =========

The table below names the target and the RTL revision of each figure above,
with the wall-clock time of the synthesis step and of timing on the shared
machine.

=================  ====================================  =======  =========  ======
Unit               Target                                Commit   Synthesis  Timing
=================  ====================================  =======  =========  ======
``sf_thread_sel``  ``make synth-thread_sel``             adc27bd  1,867 s    549 s
``sf_thread_sel``  ``make synth-thread_sel``             2b6f543  1,814 s    416 s
``sf_thread_sel``  ``make synth-thread_sel``             98368f8  2,602 s    360 s
``sf_rat``         ``make synth-rat``                    adc27bd  2,097 s    254 s
``sf_rat``         ``make synth-rat``                    a5dfe67  1,007 s    135 s
``sf_iq``          ``make synth-iq``                     adc27bd  5,554 s    981 s
``sf_iq``          ``make synth-iq``                     040c6f6  3,884 s    493 s
``sf_replay``      ``make synth-replay``                 ff10b72  68 s       26 s
``sf_cfg``         ``make synth-cfg``                    ff10b72  362 s      24 s
``sf_cfg``         ``make synth-cfg``                    19c81d1  221 s      21 s
``sf_rob_tags``    ``make synth-unit UNIT=sf_rob_tags``  2dd2662  542 s      91 s
``sf_dispatch``    ``make synth-dispatch``               a5dfe67  701 s      94 s
``sf_dispatch``    ``make synth-dispatch``               ee9fe81  1,488 s    306 s
``sf_dispatch``    ``make synth-dispatch``               81ab441  677 s      79 s
``sf_freelist``    ``make synth-freelist``               a5dfe67  1,568 s    117 s
``sf_freelist``    ``make synth-freelist``               8fc3395  2,221 s    201 s
``sf_ckpt``        ``make synth-ckpt``                   a5dfe67  470 s      113 s
``sf_busy``        ``make synth-busy``                   5505296  2,881 s    229 s
=================  ====================================  =======  =========  ======

At revision adc27bd the worst path of ``sf_thread_sel`` starts at the
allowance input (``allow_allow``), runs through the first and second slot
runs of a thread (``g_first[3].u_run`` and ``g_second[3].u_run``) and ends at
the staged count of a staging buffer (``g_stage[3].u_stage.staged``). It is 81 cells deep, and
23 of them are buffers that ``abc`` inserted for high-fanout nets (1,207 ps).
The worst reg-to-reg path takes the same route from the TS group register
(``ts.valid``) and is 97 cells deep.

Two later revisions of ``sf_thread_sel`` were timed with the same target,
recording only the in-to-reg and reg-to-reg groups: -1,245.8 ps and
-1,109.5 ps at 120,073 cells (f1edcd2), and -1,194.6 ps and -1,067.7 ps at
140,303 cells (5d28da9). The worst path of the later one runs from the pool
allowance input through the rank select of the second-pass room to the stall
register, 65 cells deep, 11 of them a buffer chain of about 560 ps.

Revision 2b6f543 registers the allowance inside thread select, so the pick no
longer starts at an input and the in-to-reg group meets 400 MHz. The worst
path is now reg-to-reg, from the head of a staging buffer
(``g_stage[2].u_stage.head_q``) back to its head sequence (``head_seq``), 71
cells deep with 17 buffers. The table below gives its arrival after each
step.

==================================  ============
Step                                Arrival (ps)
==================================  ============
Window select                       718
First-pass run                      1,467
Rank select                         1,975
Second-pass run                     2,710
Staging head update                 3,208
==================================  ============

Revision 98368f8 reads the headroom and reach of thread select as
thermometers, keeps the lag in three groups and registers the windows. Its
worst path starts at the lag register (``lag_q``) and is 72 cells deep with
14 buffers. The sum of the registered takes and the thermometer shift at the
start of the cycle take 928 ps, against 718 ps for the window select of
revision 2b6f543, so the path ends at 3,452 ps and misses by 961.2 ps.

At revision adc27bd the only miss of ``sf_rat`` was the feedthrough from
``kill_seq`` to ``ckpt_snap_map``, 32 cells against the 1,000 ps that the I/O
delays leave it. Revision a5dfe67 sends the checkpoint snapshots from DS
registers and keeps the kill out of the move count check, and every path
group then meets 400 MHz. Its worst path runs from ``kill_seq`` through the
rename stage into an alias-table entry (``u_table.map_q``), 32 cells deep
with 5 buffers.

At revision adc27bd the only miss of ``sf_iq`` was the path from the
dispatch thread (``iq_ds_tid``) through the lane allocation of a queue to its
free-entry count (``g_queue[3].u_queue.free_cnt``), 45 cells deep. Revision
040c6f6 counts the dispatch slots sent to each queue instead of the lanes
written, and adds a spare pick to the picker of each port. Every path group
of the unit then meets 400 MHz. The worst in-to-reg path runs from
``iq_ds_tid`` through the lane allocation of the first queue into its source
record (``u_src.shadow_q``), 32 cells deep with 9 buffers (396 ps). The worst
reg-to-reg path runs from the entry state of the floating-point queue
(``valid_q``) through its free-entry search (``u_lane.u_free``) into the same
kind of record, 33 cells deep.

The worst path of ``sf_cfg`` at revision 19c81d1, which adds a registered
check of every thread's occupancy against its limits, runs from the APB
address (``paddr``) through the register decode into the refusal record of
the APB block (``u_apb.refuse_q``). It is 30 cells deep, and 16 of them are
buffers on the fanout of the address decode.

Both misses of ``sf_dispatch`` at revision a5dfe67 end at the allowance
register (``allow_q``). The worst in-to-reg path starts at the rename thread
(``rn_tid``) and is 108 cells deep with 17 buffers. It spends 19 cells in the
DS group count (``u_ds``), 34 cells in the occupancy and free sums and 54
cells, about 2.4 ns, in the partition of one issue queue
(``g_part[10].u_part``). The worst reg-to-reg path starts at the RN2 thread
register (``rn2_tid_q``) and takes the same sums and the partition of the
reorder buffer (``g_part[0].u_part``), 97 cells deep with 12 buffers. The
partition arithmetic alone is close to a full cycle at the slow corner.

Revision ee9fe81 computes the allowance in two registered stages, and the
reg-to-reg group then meets 400 MHz. The in-to-reg path still misses by
1,304.6 ps. It runs from ``rn_tid`` through the lane allocation of ``u_ds``
(950 ps), the occupancy sum of a queue and the headroom subtraction into the
headroom register of its partition (``g_part[9].u_part.head``), 69 cells
deep with 10 buffers. The feedthrough from ``rn_tid`` through the DS lanes to
``iq_ds_tid`` misses by 0.5 ps with 20 cells.

Revision 81ab441 counts the DS group from the dispatch copy and takes the
pipeline counts off the limit last. The in-to-reg miss falls to 467.3 ps, on
a path from the kill sequence (``kill_seq``) through the kill compare of the
rename pipeline copies and the pending counts into a headroom register
(``g_part[5].u_part.head``), 50 cells deep with 6 buffers. The feedthrough of
the DS lanes misses by 0.7 ps, from ``rn_tid`` to ``iq_ds_src_shadow`` with
18 cells.

The only miss of ``sf_freelist`` at revision a5dfe67 is -40.1 ps on the
in-to-reg path from the floating-point flag of an allocation
(``rename_alloc_fp``) to the push of a released register in the integer file
(``u_int.push_valid_q``). The path is 39 cells deep with 5 buffers. It counts
the pops of the file, sets the count of each popped register in a count bank
(``g_count[5].u_count``), selects the zero flag of the released register and
checks the lower lanes for the same register. Four push lanes miss, by 6.3 ps
to 40.1 ps. Revision 8fc3395 tests each count for zero without the set of a
same-cycle pop, so the allocation no longer reaches the push, and every path
group meets 400 MHz. Its worst path runs from a move increment
(``rename_inc_tag``) through a count bank to the same push register, 28 cells
deep.

``sf_ckpt`` meets 400 MHz in every group, and its worst path runs from the thread of the TS group (``ts_tid``) to the checkpoint occupancy
register, 23 cells deep.

``sf_busy`` at revision 5505296, with its ready tables split into banks and
read modules, finished for the first time (run on a later merge that holds
the same ``sf_busy`` RTL, with a limit of 9,000 s on a quieter machine). It
misses 400 MHz in three groups. The worst path is the feedthrough from the
cancel mask (``sched_cancel_mask``) through a port's wakeup stage
(``g_port[5].u_port``) and a source read into the shadow output of dispatch
(``busy_ds_src_shadow``), 20 cells deep with 3 buffers, at -991.6 ps. The
cancel input drives 149 loads and the wakeup select of the port 133 loads
without buffers, with slews of 672 ps and 1,283 ps, so most of the miss is
fanout that the layout flow buffers. The in-to-reg path from the cancel mask
into a bank's mask register misses by 253.7 ps, and the reg-to-out path from
the port stage to the same output by 182.4 ps.

``sf_rob_tags`` (revision 2dd2662) holds the branch tags of accepted ops that
have not reached dispatch. Its ports are flat, so it is synthesized without a
wrapper. Its worst path is the feedthrough from ``next_seq`` to
``next_br_tag``, 10 cells deep.

The synthesis step drives high-fanout nets through chains of ``BUFx2``
cells. The floorplan step of the layout flow repairs setup timing by removing
buffers and resizing gates on failing paths, so part of the buffer delay in a
figure above will not survive into the placed design. The logic depth of a
path is not changed by that step.

6 Wakeup-Select Loop
====================

The wakeup-select loop of ``sf_iq`` closes at 400 MHz with 1,255.8 ps of
slack (``make synth-iq``, revision 040c6f6). Its worst path starts at a ready
flop of the first integer queue, goes through the picker of its first port
and the grant, and ends at a ready flop of the second queue through the
producer-entry record. It is 25 cells deep with an arrival of 1,224.8 ps, and
five of its cells are buffers (271 ps). The same grant reaches the entry state
of its queue (``valid_q``) with 1,412.9 ps of slack. At revision adc27bd,
before the spare pick, the loop had 1,416.9 ps of slack with 23 cells.

The table below gives the worst loop path into the ready flops of each queue
at both revisions.

==========================  ===============  ===============
Queue ending the loop       adc27bd (ps)     040c6f6 (ps)
==========================  ===============  ===============
``g_queue[0]``              1,443.2          1,275.4
``g_queue[1]``              1,433.9          1,255.8
``g_queue[2]``              1,476.1          1,284.6
``g_queue[3]``              1,487.7          1,376.9
``g_queue[4]``              1,416.9          1,277.4
==========================  ===============  ===============

A run of one integer queue with its own grants fed back through the
producer-entry records (``make synth-iq_loop``, wrapper
``syn/sf_iq_loop_syn_top.sv``) gave 1,511.2 ps for the same loop, with
99,046 cells. That view leaves out the fanout of each grant into the other
four queues, so the figure of the whole unit is the one that counts.

7 Whole Engine
==============

No whole-engine figure has been measured. One run of the flow's synthesis
step on the main build (``SYNTH_HIERARCHICAL = 1``, two cores) was stopped by
the operating system for lack of memory after 1 h 16 min, at 8.1 GB, while
still in the generic synthesis passes and before any mapping. The machine was
shared with other synthesis and simulation jobs at the time. That run also
predates the ``clk_period`` name in the SDC, so its ``abc`` pass would have had
no delay target.

A second run, on the same settings with the delay target in place and the
machine less loaded, passed the generic synthesis at about 8.0 GB and reached
the ``abc`` mapping after about two hours. ``abc`` maps the kept modules one
after another, and in the next hour it finished only the first few modules of
``sf_busy``, so the run was stopped after 2 h 42 min without a netlist. The
unit runs show why: the mapping of ``sf_iq`` alone takes about 38 minutes,
one ready table of ``sf_busy`` took about 40 minutes, and the entry store of
``sf_rob`` did not finish in 42 minutes (section 8).

The cell count of the engine is therefore estimated from the unit runs. The
table below gives the latest figure of each of the ten units (section 5) and
whether the layout flow can take the unit whole, which it does up to 40,000
cells.

=================  =======  =========  ===============
Unit               Commit   Cells      Layout
=================  =======  =========  ===============
``sf_thread_sel``  98368f8  173,249    reduced sizes
``sf_rat``         a5dfe67  165,797    reduced sizes
``sf_freelist``    8fc3395  215,174    reduced sizes
``sf_ckpt``        a5dfe67  156,641    reduced sizes
``sf_rob``         none     see below  reduced sizes
``sf_dispatch``    81ab441  52,528     reduced sizes
``sf_iq``          040c6f6  446,922    reduced sizes
``sf_busy``        5505296  495,769    reduced sizes
``sf_replay``      ff10b72  3,857      whole
``sf_cfg``         19c81d1  38,933     whole
=================  =======  =========  ===============

The nine measured units hold 1,748,870 cells. ``sf_rob`` has no figure
(section 8) and is past 40,000 cells by a wide margin. The branch-tag store
of ``sf_rob`` alone (``sf_rob_tags``) maps to 30,345 cells, and the input
that ``abc`` receives for the entry store of ``sf_rob`` held 498,741 gates
before its split. The engine is therefore well above 1.75 million cells,
more than 40 times the size that the layout flow takes whole. ``sf_cfg`` is
within 3% of that limit.

The paths between units, which no unit run can see, have not been timed. The
unit SDC leaves each side of such a path 70% of the cycle.

8 Runs Without a Result
=======================

The table below lists the unit runs that ended without a figure. A run stopped
by hand or by its wall-clock limit is recorded here and never as a figure.
The last pass is the one running when the run stopped, and its start is given
in seconds from the start of the run.

=================  ==========================  =======  ========  ===========================  ========
Unit               Target                      Commit   Stopped   Last pass                    Started
=================  ==========================  =======  ========  ===========================  ========
``sf_freelist``    ``make synth-freelist``     adbfc47  1,570 s   ``abc`` on ``u_fp``          460 s
``sf_freelist``    ``make synth-freelist``     889562d  1,500 s   ``abc`` on ``u_fp``          413 s
``sf_rob``         ``make synth-rob``          a5dfe67  4,000 s   ``abc`` on ``u_entries``     1,460 s
``sf_rob``         ``make synth-rob``          b72ce65  4,200 s   ``abc`` on a segment bank    4,165 s
``sf_busy``        ``make synth-busy``         a5dfe67  4,000 s   ``abc`` on ``g_file[1]``     3,543 s
``sf_busy``        ``make synth-busy``         5505296  4,000 s   ``abc`` on a read module     3,973 s
=================  ==========================  =======  ========  ===========================  ========

The run of ``sf_freelist`` had a limit of 3,600 s and was stopped by hand after
1,570 s to give a re-timing of ``sf_iq`` the machine. Reading the sources took
70 s and the generic passes 390 s. The hierarchical flow kept the two register
files (``u_int`` and ``u_fp``, both ``sf_freelist_file``) as modules and
flattened nothing else of size. The netlist that Yosys extracted for ``u_fp``
holds 211,260 AND nodes at 104 levels after structural hashing, and ``abc``
had not finished it after 1,110 s. The integer file is about 1.3 times larger
and had not started. No size threshold helps here, because each file is one
module. Most of its logic is the reference-count update of every register
(six lanes of set, increment and release compares and their sum), the
decode of the list writes and the six head and count read multiplexers, and
the run time would fall if that logic sat in its own submodules.

Revision 889562d moves the reference-count update, the list-slot writes and
the head and count reads of each file into submodules (``sf_freelist_count``,
``sf_freelist_slots`` and ``sf_freelist_read``). Its run had a limit of
1,500 s (``SYN_TIME_LIMIT=1500``) and reached it. Reading took 21 s and the
generic passes with the hierarchy sizing 391 s. The module left in
``u_fp`` still holds 78,196 AND nodes at 76 levels, mostly the compares of
the six lanes against every register and list slot, and ``abc`` had not
finished it after 1,087 s. The integer file and the submodules were not
reached.

Revision 36b4f31 moves those compares into banks of 32 registers and 32 list
slots, each its own module, and the run at revision a5dfe67 finished (section
5). Of its 1,568 s of synthesis, ``abc`` took about 1,320 s. The table below
gives where that time went.

=========================  =======  ==========  ==================
Module mapped by ``abc``   Calls    Total time  Time of one call
=========================  =======  ==========  ==================
``sf_freelist_count``      16       828 s       35 s to 81 s
``sf_freelist_slots``      16       272 s       17 s to 20 s
``sf_freelist_read``       18       129 s       up to 11 s
``sf_freelist_file``       2        90 s        48 s and 42 s
=========================  =======  ==========  ==================

The run of ``sf_rob`` at revision a5dfe67 had a limit of 4,000 s
(``SYN_TIME_LIMIT=4000``) and reached it. Reading took 13 s and the generic
passes with the hierarchy sizing 1,189 s, on a machine shared with two other
synthesis runs. ``abc`` then mapped the body of the unit in 3 s and the
committed alias tables (``u_cmt``, 63,384 gates in its input) in 255 s. It
spent the remaining 2,540 s on the entry store (``u_entries``,
``sf_rob_entries``) without finishing it. The input of that call holds
498,741 gates, or 1,207,516 AND nodes at 248 levels after structural hashing.
For comparison, the integer ready table of ``sf_busy`` (271,127 gates) took
2,368 s in the run below. The segment state, retire, branch tags, recovery
and walker modules were not reached. The run time would fall if the entries
were held in banks of a few segments, each its own module, with the reads
across all 320 entries in read modules of their own, as in ``sf_freelist``.

Revision b72ce65 does that. The entries sit in 40 segment banks
(``sf_rob_bank``) and every read across the 320 entries is a read module
(``sf_rob_read``). Its run had a limit of 4,200 s and reached it. The generic
passes ended at 2,317 s. Of that, 620 s went to ordering the 24 write ports
of the one array that Yosys still inferred as a memory, the branch tags of
``sf_rob_tags`` (``tag_q``, four rows of 512 bits). ``abc`` then mapped the
body of the unit in 5 s and 24 of the 40 banks in 1,843 s, 48 s to 154 s each
for about 8,700 gates in each input, and stopped in the 25th. No read module
and no other submodule was reached. Revision 56963c1 writes the branch tags
with constant indices, so no memory remains in the unit. It has not been run.

The run of ``sf_busy`` at revision a5dfe67 also had a limit of 4,000 s and
reached it. Reading took 20 s and the generic passes 541 s. The small modules
mapped in seconds, and then ``abc`` spent 2,368 s on the integer ready table
(``g_file[0].u_table``, ``sf_busy_table``), whose input holds 271,127 gates,
or 684,370 AND nodes at 90 levels after structural hashing. The run stopped
457 s into the floating-point table (``g_file[1].u_table``, 213,089 gates).
Each table holds the update of every register (cancel, 16 wakeup compares,
hit clear and six DS writes) and the 18 source lookups with their same-cycle
bypass in one module.

Revision 5505296 moves the update into banks of 32 registers
(``sf_busy_bank``) and each source lookup into a read module of its own
(``sf_busy_read``). Its run had the same limit and reached it on a machine
loaded far past its eight cores. Reading and the generic passes took 915 s.
``abc`` mapped all 16 banks in 2,585 s, 150 s to 254 s each for about 13,000
gates in each input, and then 7 of the 36 read modules in 421 s. It stopped
in the eighth. The split replaces one call of 2,368 s per file with calls of
a few minutes, and at this load the remaining reads need about 30 minutes
more.

Earlier runs of ``sf_freelist`` and ``sf_rob`` had not finished their mapping
after about an hour on the shared machine. Those runs kept no time-stamped log.

9 Not Measured
==============

The items below have no figure from the flow described above.

* ``sf_rob`` has no unit figure (section 8). The run of its split revision
  (b72ce65) stopped at its limit in ``abc``. A run of revision 56963c1 with a
  limit of 9,000 s had mapped every bank and was in the entry-store body when
  this data sheet was written.
* The RTL on main is later than the timed revision in ``sf_dispatch``
  (the fence rule after 81ab441), ``sf_rat`` (4023fad,
  the registered move source) and ``sf_rob_tags`` (56963c1). These
  revisions have not been timed.
* ``make synth`` on the whole engine has no result (section 7), and the
  paths between units have not been timed. The move-elimination count path,
  which crosses ``sf_rat`` and ``sf_freelist`` twice, was estimated only as
  the sum of its unit legs, 3,446 ps on the a5dfe67 netlists and 2,645 ps
  with the 8fc3395 free list, before wires.
* The edge build has not been synthesized, because every target reads the
  main build.
* ``make pnr`` was not run on any unit.
* Hold slack is reported with ideal clocks before placement, so it is not a
  sign-off figure.
