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
``SYNTH_CANONICALIZE_TCL``  merge step   identical module bodies mapped once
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

The ``read_slang`` front end gives every instance its own module, named after
its instance path, so identical banks were each mapped once per instance. The
canonicalize step therefore runs ``syn/sf_dedup.tcl``, which writes the design
out, merges the modules whose bodies agree once names, source attributes and
the numbering of internal cells are set aside (``syn/sf_dedup.py``), and reads
the result back. ``sf_rob`` falls from 93 modules to 15 and ``sf_busy`` from
78 to 44. A bank whose number is part of its body does not merge, which is
why the ready-table banks of ``sf_busy`` take their number as a constant
input.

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

====================================  ==========================================
Target                                Result
====================================  ==========================================
``make synth-<unit>``                 One unit alone (``make synth-iq`` for
                                      ``sf_iq``), synthesis and timing
``make synth-unit UNIT=<module>``     Same, by module name
``make synth``                        The whole engine, main build, bottom
                                      up (section 7), failing on negative
                                      setup slack in any engine path group
``make synth-edge``                   The same for the edge build
``make eng-time``                     Engine timing of the finished parts
                                      (``ENG_PARTIAL=1`` for a partial link)
``make syn-time UNIT=<module>``       Timing only, on the existing netlist
``make pnr``                          Layout of every unit of the reduced
                                      build and their table (section 10)
``make pnr UNIT=<module>``            Layout flow for one unit (section 10)
``make pnr-check UNIT=<module>``      Pass rule of a finished layout
``make gl-reset UNIT=<module>``       Reset from unknown values in Icarus on a
                                      unit netlist (section 11)
``make gl-reset-unit UNIT=<module>``  The same on the netlist of
                                      ``make synth-<unit>``
``make gl-top UNIT=<module>``         Top-level tests with one unit netlist
                                      in place of its RTL (section 11)
``make formal-full``                  Unbounded free-list proofs (section 12)
``make class-mix``                    Class mix and ALU-port ceiling of the
                                      rate kernel sets over whole programs
``make class-mix-window``             The same over the ops renamed in each
                                      rate window, from the rate test logs
====================================  ==========================================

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
``sf_cfg``         19c81d1  38,933   4,175   1,229.6     193.8      1,448.9     none
``sf_rob_tags``    2dd2662  30,345   2,088   1,882.4     1,234.4    1,174.1     530.2
``sf_dispatch``    a5dfe67  57,573   1,873   -2,042.5    -3,200.7   1,162.7     47.6
``sf_dispatch``    ee9fe81  49,257   3,473   134.9       -1,304.6   1,156.4     -0.5
``sf_dispatch``    81ab441  52,528   3,503   206.4       -467.3     1,172.8     -0.7
``sf_freelist``    a5dfe67  212,356  6,459   649.4       -40.1      1,075.0     476.7
``sf_freelist``    8fc3395  215,174  6,459   1,148.0     277.4      1,086.4     476.7
``sf_ckpt``        a5dfe67  156,641  19,545  1,334.1     681.6      1,634.6     none
``sf_busy``        5505296  495,769  9,166   512.1       -253.7     -182.4      -991.6
``sf_busy``        ed6efae  259,383  5,590   1,005.0     884.4      366.6       146.2
``sf_busy``        daf0b81  264,318  5,608   896.7       873.2      271.7       146.4
``sf_iq``          7bfafa4  404,616  21,316  704.0       191.4      415.6       256.4
``sf_dispatch``    86239e3  52,500   3,539   319.8       -388.8     1,135.0     22.7
``sf_dispatch``    15570cc  49,817   3,539   1,033.4     205.7      1,182.6     70.5
``sf_rat``         d753011  163,727  5,388   991.1       405.9      828.8       329.7
``sf_cfg``         d753011  39,382   4,175   1,216.6     142.8      1,495.9     none
``sf_ckpt``        81e9c1d  156,641  19,545  1,334.1     681.6      1,634.6     none
``sf_rob``         0015339  884,051  28,951  -3,357.1    -3,007.5   -173.3      -1,006.9
``sf_thread_sel``  d95966f  231,930  11,636  509.7       60.7       572.9       673.6
``sf_freelist``    ffcd817  128,777  6,454   1,451.4     340.9      837.3       446.0
``sf_freelist``    7c7615a  88,171   6,454   1,561.2     553.1      814.0       370.9
``sf_thread_sel``  2d94069  150,704  11,636  657.6       84.9       495.8       702.7
``sf_thread_sel``  ddb876b  189,282  11,636  605.4       89.8       578.0       690.5
``sf_rob``         4b53083  580,102  28,707  -630.7      -1,428.3   -79.5       -405.2
``sf_rob``         2b6bc76  586,975  28,693  -1,063.5    -1,553.2   -105.2      -389.3
``sf_rob``         3856cda  620,498  32,587  -659.0      -296.1     -111.5      -31.2
``sf_rob``         c0486c9  633,617  32,586  -681.6      -374.4     -141.4      -31.2
``sf_thread_sel``  7724e97  153,226  11,636  478.7       97.5       623.8       724.4
``sf_thread_sel``  dcaaa31  153,382  11,644  445.1       88.7       487.4       684.1
``sf_iq``          49d9a28  459,997  23,343  403.8       237.1      374.3       257.2
``sf_replay``      49d9a28  3,857    248     1,286.5     638.1      1,083.8     423.9
``sf_cfg``         49d9a28  39,885   4,175   1,200.8     39.3       1,495.9     none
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
``sf_cfg``         ``make synth-cfg``                    19c81d1  221 s      21 s
``sf_rob_tags``    ``make synth-unit UNIT=sf_rob_tags``  2dd2662  542 s      91 s
``sf_dispatch``    ``make synth-dispatch``               a5dfe67  701 s      94 s
``sf_dispatch``    ``make synth-dispatch``               ee9fe81  1,488 s    306 s
``sf_dispatch``    ``make synth-dispatch``               81ab441  677 s      79 s
``sf_freelist``    ``make synth-freelist``               a5dfe67  1,568 s    117 s
``sf_freelist``    ``make synth-freelist``               8fc3395  2,221 s    201 s
``sf_ckpt``        ``make synth-ckpt``                   a5dfe67  470 s      113 s
``sf_busy``        ``make synth-busy``                   5505296  2,881 s    229 s
``sf_busy``        ``make synth-busy``                   ed6efae  1,387 s    154 s
``sf_busy``        ``make synth-busy``                   daf0b81  1,420 s    123 s
``sf_iq``          ``make synth-iq``                     7bfafa4  1,561 s    285 s
``sf_dispatch``    ``make synth-dispatch``               86239e3  1,050 s    184 s
``sf_dispatch``    ``make synth-dispatch``               15570cc  1,309 s    372 s
``sf_rat``         ``make synth-rat``                    d753011  562 s      80 s
``sf_cfg``         ``make synth-cfg``                    d753011  266 s      10 s
``sf_ckpt``        ``make synth-ckpt``                   81e9c1d  1,187 s    269 s
``sf_rob``         ``make synth-rob``                    0015339  5,207 s    559 s
``sf_thread_sel``  ``make synth-thread_sel``             d95966f  1,737 s    321 s
``sf_freelist``    ``make synth-freelist``               ffcd817  341 s      46 s
``sf_freelist``    ``make synth-freelist``               7c7615a  427 s      81 s
``sf_thread_sel``  ``make synth-thread_sel``             2d94069  2,296 s    315 s
``sf_thread_sel``  ``make synth-thread_sel``             ddb876b  1,506 s    97 s
``sf_rob``         ``make synth-rob``                    4b53083  3,192 s    210 s
``sf_rob``         ``make synth-rob``                    2b6bc76  572 s      152 s
``sf_rob``         ``make synth-rob``                    3856cda  1,823 s    557 s
``sf_rob``         ``make synth-rob``                    c0486c9  2,274 s    285 s
``sf_thread_sel``  ``make synth-thread_sel``             7724e97  1,874 s    109 s
``sf_thread_sel``  ``make synth-thread_sel``             dcaaa31  1,669 s    387 s
``sf_iq``          ``make synth-iq``                     49d9a28  2,706 s    1,342 s
``sf_replay``      ``make synth-replay``                 49d9a28  94 s       29 s
``sf_cfg``         ``make synth-cfg``                    49d9a28  343 s      47 s
=================  ====================================  =======  =========  ======

The run of ``sf_thread_sel`` at d95966f used four cores (``SYN_CORES=4``)
on a machine that was running the CI suites at the same time. The runs from
ed6efae on were made on a machine at a load average of 33 to
45 on eight cores, so their run times are longer than the same runs would
take alone. The ``sf_ckpt`` run at 81e9c1d times the RTL of a5dfe67 again.
The run of ``sf_rob`` at 0015339 holds a retire change that was later
withdrawn. ``sf_rob`` as it stands on main is timed as a part of the
bottom-up engine run (section 7). The runs from ffcd817 on were made at a
load average of 20 to 40, with two cores each.

The runs at 49d9a28 were made at a load average of 15 to 20, beside a
layout run, the CI suites and the parts of the engine. ``sf_iq`` and
``sf_replay`` give exactly the cells and slacks of earlier runs of the same
RTL, which took 495 s and 68 s of synthesis at a lower load. ``sf_cfg``
holds 503 cells more than at d753011, because the flow settings and the
shared packages have changed since, and its worst path runs from ``paddr``
into the refusal register of the APB port (``refuse_q``) with +39.3 ps.

The free list at ffcd817 is the first figure of the banked lists. Revision
7c7615a decodes each increment, release and count-read lane once per file
and merges the changes of the lanes that name one register before the count
banks, which then take their change by AND-OR and no longer take a bank
number, so one count bank is mapped for both files. The integer file falls
from 72,140 to 48,831 cells and the FP file from 56,523 to 39,244, and the
count banks from 36,832 to 18,648 and from 28,638 to 14,504. The list banks
(17,182 and 13,832) are now the largest part.

Revision 2d94069 of thread select forms each room thermometer from one
difference per count and holds the staging buffers as banks of two rows
rotated by the tail and head. It also let a second thread into a group only
by the pools with room for two whole groups, which failed the top-level test
``mt_reserve`` (the heavy thread reached 110 of its 127 integer registers).
Revision ddb876b puts the pool sums of the pair back into the rank 1 limits
and keeps the two other changes, which leave the unit's behaviour unchanged
in every unit test. The sums of the pair take 77,284 cells in the top module
against 39,486 without them. Revision 7724e97 gives the same limits without
a sum for each pair. What the whole fit of each thread would leave in every
pool, queue and slot count is formed from registers as a thermometer, rank
0 selects one set of thermometers, and each prefix of the second thread
reads one bit per resource. The unit falls to 153,226 cells, with every
group positive, and its unit tests give the same counts as ddb876b, log for
log. The table below gives the cells of each submodule.

=========================  =========  ========  ========  ========  ========  ========
Submodule                  Instances  d95966f   2d94069   ddb876b   7724e97   dcaaa31
=========================  =========  ========  ========  ========  ========  ========
``sf_thread_sel``          1          91,000    39,486    77,284    42,136    42,436
``sf_thread_sel_stage``    4          90,092    56,569    57,349    56,441    56,297
``sf_thread_sel_fit``      4          50,380    51,204    51,204    51,204    51,204
``sf_thread_sel_prio``     1          in top    3,445     3,445     3,445     3,445
=========================  =========  ========  ========  ========  ========  ========

The figures of d95966f for the stage and the fit come from runs of each
module alone (``make synth-unit``), and its top module is the remainder of
the total. The figures of 7724e97 come from a run of the same thread select
RTL on a commit that was not kept. Revision dcaaa31 adds a flag per thread
that counts the thread-state stall reason for the whole stop of a thread
(Safi-SMT Engine Microarchitecture, section 4.3). It is a side output behind
the pick, and the unit keeps every group positive with 153,382 cells and
+88.7 ps in-to-reg, from ``in_uop`` into a fit register of thread 3.

Revision 4b53083 of ``sf_rob`` reads the RT1 and walker windows by offset
column, eight reads of 40 entries each instead of six reads of all 320,
clears retired entries from the RT2 lane registers, forms the sequence
number of a retired op in RT1, writes the banks through a one-hot word
select and counts the dispatch ranks of the segment state in parallel. It
falls from 884,051 to 580,102 cells and maps in 3,192 s at a load average
near 40, inside the 60-minute bound. Revision 2b6bc76 counts the load and
store credits again in the pick and clear cycle (Safi-SMT Engine
Microarchitecture, section 2.15), because counts that fell a cycle late moved
the schedule of the edge build, and was mapped in 572 s on a lightly loaded
machine. Every group still misses. The worst in-to-reg path starts at
``rob_ds_seq``, whose input drives 321 loads with no buffer (1,151 ps of
slew at the pin), and the worst reg-to-reg path runs from the kill
(``u_recov/kill_valid``) through the walker into the store count, 70 cells
deep. The committed tables of the four threads are still mapped once each,
because the indexed clear of a table leaves internal names that the merge
step does not renumber.

A first form of the held dispatch group (section 7.1), whose revision was
not kept, took the current-state select of every entry from the registered
lane write enables. They fan out through six buffer levels to each entry and
into the free-entry search, so ``make synth-iq`` gave 448,419 cells and
missed by 14.2 ps reg-to-reg and 49.5 ps reg-to-out. Revision e42d560
registers the write and the lane of each entry in DS, so each select is
driven by a flop of its own entry, and every group meets again (the run at
49d9a28 above).

A second restructure of ``sf_rob`` was built and not kept. It marked the
ops that dispatch in a kill cycle killed one cycle later inside each bank,
decoded the bank selects once, formed the walker's tail room and hold from
registers, counted the walker's load and store credits a cycle late and
cleared the committed tables by per-row compares, which lets the four tables
merge. ``make synth-rob`` gave 570,297 cells and -315.7 ps reg-to-reg,
-52.4 ps in-to-reg, -676.4 ps reg-to-out and -12.5 ps in-to-out. The
change put one more cycle between a refill and its trap, which moved
``mt_kill_mix``, ``mt_reserve``, ``reconf_rand_off_flush``, ``reconf_mix``
and ``reconf_rand_off_drain`` past their checks, so ``sf_rob`` stays at
revision 2b6bc76. Its worst reg-to-out path then ran from the segment
owners through the branch-entry read into ``recov_res_valid``, because each
bank gated its branch select with ``br_cpl_valid`` (401 loads).

Revisions f73f248 to 3856cda of ``sf_rob`` take the retire and walker
credit frees into registers before the counts, form every thread's walker
window beside the thread choice and write the dispatch group into the banks
a cycle late, from ten held copies of four banks each (Safi-SMT Engine
Microarchitecture, section 2.15). ``make synth-rob`` at 3856cda, with
``SYN_TIME_LIMIT=4200`` at a load average of 30 to 35, gives 620,498 cells
and misses by 659.0 ps. The input of 321 loads is gone, and no path reaches
a count from the RT1 pick or the walker. The worst reg-to-reg path runs from
the kill (``u_recov/kill_valid``) through the walker's thread choice, whose
select fans out through a chain of twelve buffers (550 ps) to the column
reads, and on through the processed prefix into the tail room register
(``rob_ds.tail_room``), 64 cells deep. The worst in-to-reg path runs from
``ctl_state`` through the interrupt block of recovery and the RT1 fill into
a retire credit register (-296.1 ps). The worst reg-to-out path runs from
the registered branch port (``br_cpl_rob``) through the entry read of a
branch into ``recov_res_valid`` (-111.5 ps), and the in-to-out path from
``rob_ds_valid`` to ``rob_ds_rob_id`` (-31.2 ps). The kill compare in each
bank is on none of these worst paths, and the kill still marks entries by a
sequence compare. The report of this run was overwritten by the next one,
so its cells per submodule are not given.

Revisions fddd37f to c0486c9 pack the releasing retire lanes, fill the RT1
slots through a one-hot state of slots and lanes used, select the walker
columns by a one-hot choice, read every thread's offline window beside the
choice and clear a blocked run after the RT1 chain. ``make synth-rob`` at
c0486c9, with ``SYN_TIME_LIMIT=4200`` at a load average near 33, gives
633,617 cells and misses by 681.6 ps. The walker path of 3856cda no longer
leads. The worst reg-to-reg path now runs from the segment head
(``u_segs/head_seg``) through the RT1 column reads, the completed prefix and
the slot fill into the retire credits, and on through the sum of the retire
and walker frees in ``sf_rob_entries`` (550 ps of its 3,161 ps) into the
free register (``st_free_q``), 70 cells deep. The worst in-to-reg path
reaches the same register from ``ctl_state`` through the interrupt block
(-374.4 ps). A third attempt registered the retire and walker free bits as
they leave their units and summed them after the register. With that change
alone ``make synth-rob`` gave 638,055 cells and -755.3 ps: the in-to-reg
path rose to -16.4 ps and the free register left every worst path, but the
walker path of 3856cda came back as the worst one, from the kill
(``u_recov/kill_valid``) through the walker's thread choice (1,234 ps) and
a column read into the tail room (``rob_ds.tail_room``), 69 cells deep.
That attempt, and two changes for the reg-to-out and in-to-out paths that
were built on it and not synthesized, are not part of this revision,
because the miss grew and the three changes had passed only a subset of
the tests.
The worst reg-to-out path runs from the segment head through the oldest-op
exception and the recovery event into ``recov_res_valid`` (-141.4 ps), and
the in-to-out path is unchanged. The table below gives the cells of each
submodule. Each ``sf_rob_bank`` was merged into one body, which the flow
log shows mapped once.

================================  =========  =============  =======
Submodule                         Instances  Cells of one   Cells
================================  =========  =============  =======
``sf_rob_bank``                   40         6,491          259,640
RT2 reads                         6          26,427         158,562
RT1 column reads                  32         1,531          48,992
Walker column reads               8          2,448          19,584
``sf_rob_cmt_table``              4          8,554          34,216
``sf_rob_walk``                   1          28,536         28,536
``sf_rob_segs``                   1          19,663         19,663
``sf_rob_recov``                  1          19,540         19,540
``sf_rob_entries``                1          15,380         15,380
``sf_rob_retire``                 1          14,472         14,472
``sf_rob_tags``                   1          13,534         13,534
``sf_rob``                        1          1,498          1,498
================================  =========  =============  =======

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

Revision ed6efae takes the cancels and hit clears into the ready tables of
``sf_busy`` from registered copies, and the queue applies the cycle's own
cancel and clear to the entry it writes, so no cancel crosses the unit in its
own cycle. Each table also compares only the wakeup lanes that can name its
file, and the integer table serves no third source. The unit then meets
400 MHz in every group with 259,383 cells, about half of the earlier figure.
At revision daf0b81, where a bank takes its number as a constant input, the
worst path is the feedthrough from a source tag (``busy_ds_src_tag``) through
an integer lookup to ``busy_ds_src_ready``, 17 cells deep, at +146.4 ps. The
table below gives its cells per submodule.

==================================  =========  =======
Submodule                           Instances  Cells
==================================  =========  =======
Integer banks (``sf_busy_bank``)    9          83,090
FP banks (``sf_busy_bank``)         7          34,979
Integer lookups (``sf_busy_read``)  12         62,784
FP lookups (``sf_busy_read``)       18         77,058
Body, dividers, ports, slots        6          6,407
==================================  =========  =======

Revision 7bfafa4 of ``sf_iq`` lets each queued source compare only the lanes
of the files it may name, keeps a producer entry only where the source may be
integer, splits the sources into banks of eight entries and gives each port's
issue select a module of its own. The table below gives its cells per
submodule.

==================================  =======
Submodule                           Cells
==================================  =======
Sources (18 banks)                  201,697
Queue bodies                        106,172
Age matrices                        33,965
Pickers                             20,652
Issue selects                       19,491
Lanes                               9,073
Free-entry search                   8,799
Top                                 4,767
==================================  =======

Revision 86239e3 of ``sf_dispatch`` leaves the cycle's kill out of the
allowance counts, and the credits of killed slots come back a cycle later
from a registered compare. Its worst in-to-reg path then moved to the RN1 op
decode through the pool sums into the registered free count of a partition
(-388.8 ps). Revision 15570cc counts the takes of each slot without the
thread and subtracts them after the smaller register pool is chosen, and
every path group meets 400 MHz.

``sf_rob`` at revision 0015339 is the first run of the unit to finish. Its
worst path is 91 cells deep, from the segment head (``u_segs/head_seg``)
through the RT1 pick, the bank clears and the walker into the store count of
the entry state (``u_entries/st_occ``). The worst in-to-reg path runs from
``thr_release_req`` to the load count, and the in-to-out path from
``rob_ds_valid`` to ``rob_ds_rob_id``. The table below gives its cells per
submodule.

================================  =========  =======
Submodule                         Instances  Cells
================================  =========  =======
``sf_rob_bank``                   40         352,880
RT2 reads                         6          193,002
Walker reads                      6          114,948
Flag reads                        24         76,776
``sf_rob_cmt_table``              4          36,920
Head reads                        4          32,804
``sf_rob_segs``                   1          19,349
``sf_rob_recov``                  1          18,726
``sf_rob_tags``                   1          13,628
``sf_rob_walk``                   1          11,867
``sf_rob_retire``                 1          7,172
``sf_rob_entries``                1          4,654
``sf_rob``                        1          1,325
================================  =========  =======

Revision d95966f of ``sf_thread_sel`` forms each thread's fit a cycle ahead
of the pick, from registered room (``sf_thread_sel_fit``, one instance per
thread), and checks it at the pick against the room left by the group in
RN1. The pick cycle then holds the thread choice, the rank select and the
slot mux, and the unit meets 400 MHz in every group. Its worst path runs from
an op of the input (``in_uop``) into the fit register of thread 0
(``g_fit[0].u_fit.alt_taken``), 37 cells deep with 8 buffers, at +60.7 ps.
The worst reg-to-reg path runs from the take sum register (``sum_q``) into
the same fit register, 44 cells deep, at +509.7 ps. The unit holds 231,930
cells, more than the 173,249 of 98368f8, because the fits of each thread are
formed twice, once for an idle cycle and once behind the thread's whole fit,
and the rank 1 limits are formed for every pair of threads.

Revision 3d597fe of ``sf_thread_sel`` forms the pair order for every
combination of cleared waits and picks one by the registered clears of the
pick, so that the order comes from the waits of its own pick cycle. With it
``make synth-thread_sel`` gives 154,459 cells and +64.5 ps worst, in-to-reg,
in 2,174 s. Revision f244f9b of ``sf_iq`` adds the write lanes of the store
data queue. ``make synth-iq`` gives 456,041 cells, +147.6 ps worst and
+875.4 ps for the wakeup-select loop, in 2,753 s.

6 Wakeup-Select Loop
====================

The wakeup-select loop of ``sf_iq`` closes at 400 MHz with 911.7 ps of
slack at revision 49d9a28 (``make synth-iq``), into the ready flops of the
first two integer queues (941.1 ps into the third). Holding the dispatch
group for a cycle puts one multiplexer ahead of the first step of the loop,
selected by a flop of the entry. In the first form of that change, with
the select formed from the lane write enables, the loop itself closed with
934.6 ps,
but the path from those enables into the ready flops missed by 14.2 ps.
The loop closed with 957.1 ps of
slack at revision 7bfafa4, from a ready flop of INT_A to
a ready flop of INT_A, after the split into source banks and issue modules.
At revision 040c6f6 it closed with 1,255.8 ps of slack. Its worst path starts at a ready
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

``make synth`` builds the engine bottom up. Each unit is a part of its own,
synthesized by the flow's synthesis step as a job of its own, and the top
level's own logic is one more part. ``read_slang`` refuses a black box with
interface ports, so every part elaborates the whole engine, and the
canonicalize hook (``syn/sf_part.tcl``) gives each unit module its plain name,
keeps the part's own unit and makes the others black boxes. Each unit netlist
is timed alone with the unit constraints. OpenSTA then links the top netlist
and every unit netlist as ``sf_engine`` and times it with the engine
constraints, so that every path between units is timed, and the report names
the move-elimination count path (``sf_rat`` to ``sf_freelist`` to ``sf_rat``
to ``sf_freelist`` in RN2) with its slack. A part stopped by its limit fails
the target and gives no figure, and the report tells a stopped part from one
that never ran. ``make synth-edge`` does the same for the edge build.

The flow's size-based hierarchy pass does not descend into a module that
already carries the keep mark, so a part whose unit was marked before that
pass mapped the whole unit as one flat module with one ``abc`` call. That is
why the earlier engine runs did not finish. The hook now runs the size-based
pass itself with the flow's threshold and marks the unit after it, so each
part keeps the same submodules as a run of the unit alone.

The run of both builds at revision f837670, whose RTL is that of
2b6bc76 (``make synth`` and ``make synth-edge``, two parts at a time, a limit
of 3,600 s each, at a load average of 10 to 22). The edge build meets 400
MHz in every group. The main build misses by 1,049.1 ps, and its worst path
leaves ``sf_rat``. The table below gives the whole engine of each build.

==================================  ===========  ===========
Figure                              Main         Edge
==================================  ===========  ===========
Cells                               1,956,020    844,298
Flops                               106,892      55,311
Worst setup slack                   -1,049.1 ps  +66.4 ps
Reg-to-reg                          -1,049.1 ps  +66.4 ps
In-to-reg                           +45.3 ps     +221.9 ps
Reg-to-out                          +606.2 ps    +830.1 ps
Worst hold slack, ideal clocks      +73.8 ps     +73.8 ps
Move-elimination count path         +626.3 ps    not present
Synthesis of the parts, summed      6,930 s      2,532 s
Engine timing                       858 s        418 s
==================================  ===========  ===========

The parts of the main build ended 4,490 s after the start. The engine
timing of the main build was started by hand 33 minutes later, when the
machine had the memory for it, because a layout run held 10 GB, so the
wall-clock time of 7,418 s in its report overstates the run. The edge build
took 2,119 s in all. The table below gives each part of the main build,
timed alone with the unit constraints. Slack is in picoseconds.

=================  =======  =======  ==========  =========  ==========  =========  =========  ======
Part               Cells    Flops    Reg-to-reg  In-to-reg  Reg-to-out  In-to-out  Synthesis  Timing
=================  =======  =======  ==========  =========  ==========  =========  =========  ======
``sf_busy``        265,596  5,896    850.0       954.5       248.4       225.8      960 s      214 s
``sf_iq``          405,117  21,318   703.7       216.6       420.2       252.3      417 s      246 s
``sf_rob``         585,459  28,693   -876.1      -1,321.0    -130.6      -477.8     1,004 s    616 s
``sf_thread_sel``  188,217  11,636   517.5       45.3        618.7       724.2      2,092 s    381 s
``sf_freelist``    91,776   6,454    1,563.0     585.1       844.4       372.4      382 s      49 s
``sf_rat``         166,074  5,388    989.2       404.0       828.8       329.7      952 s      124 s
``sf_dispatch``    50,085   3,539    963.0       256.1       1,133.2     -52.4      265 s      102 s
``sf_ckpt``        160,467  19,545   1,367.8     720.4       1,634.6     none       424 s      77 s
``sf_cfg``         39,440   4,175    1,225.1     167.5       1,450.0     none       265 s      23 s
``sf_replay``      3,726    248      1,257.6     585.8       1,084.7     427.9      107 s      12 s
top                                                                                 62 s
=================  =======  =======  ==========  =========  ==========  =========  =========  ======

The part of ``sf_rob`` misses in every group with the unit constraints, but
inside the engine, where its inputs come from the flops of the other
units, no path of ``sf_rob`` is worse than the one from ``sf_rat``. On the
edge build every part meets but ``sf_rob`` in-to-reg (-96.6 ps alone), and
the engine meets. The table below gives the worst path that leaves each
unit for another.

=================  ========  ========  ==================================================
Leaving            Main      Edge      End of the main path
=================  ========  ========  ==================================================
``sf_busy``        -17.8     449.2     source shadow of a queue in ``sf_iq``
``sf_cfg``         23.3      727.2     load count of ``sf_rob``
``sf_ckpt``        1,552.4   1,620.8   checkpoint snapshot in ``sf_rat``
``sf_dispatch``    820.5     1,422.3   producer record of a queue source
``sf_freelist``    897.2     1,278.6   rename table of ``sf_rat``
``sf_iq``          793.6     910.3     ready-table bank of ``sf_busy``
``sf_rat``         -1,049.1  523.9     source shadow of a queue (``rn.elim``)
``sf_replay``      659.5     942.7     divide count of a queue
``sf_rob``         -292.2    685.1     source shadow of a queue (``trap_seq``)
``sf_thread_sel``  208.3     657.6     partition of ``sf_dispatch``
=================  ========  ========  ==================================================

The registered release request of ``sf_rob`` takes the path from ``sf_cfg``
from -2,232.6 ps to +23.3 ps. The three misses between units end at the
source shadow of a queue, because the whole dispatch write ran in one
cycle from the rename registers to the queue entry flops. Revision e42d560
moves the queue write a cycle later (section 7.1).

The first whole-engine figures were of the RTL of revision ffcd817
(``make synth`` and ``make synth-edge`` at revision 563372f, with the
hierarchy fix of the hook), three parts at a time on the main build and two
on the edge build, each with a limit of 7,200 s. The machine was shared
with the top-level suites and other synthesis runs, at a load average of 10
to 40. The parts of ``sf_freelist`` on both builds and of ``sf_rob`` on the
edge build were run again after the fix, because their units, whose own
bodies are small, had been flattened into ``sf_engine`` and their timing step
failed. The engine timing was run again after a fix of the report, which had
called a run with no part missing partial. The table below gives each part of
the main build. Slack is in picoseconds, each unit alone with the unit
constraints.

=================  =======  =======  ==========  =========  ==========  =========  =========  ======
Part               Cells    Flops    Reg-to-reg  In-to-reg  Reg-to-out  In-to-out  Synthesis  Timing
=================  =======  =======  ==========  =========  ==========  =========  =========  ======
``sf_busy``        264,801  5,608    849.6       902.4      247.9       223.9      5,852 s    611 s
``sf_iq``          407,392  21,318   679.9       206.0      434.3       252.3      3,477 s    1,773 s
``sf_rob``         859,459  28,629   -2,507.2    -2,863.1   -123.9      -927.4     3,914 s    2,744 s
``sf_thread_sel``  231,704  11,636   690.7       107.8      612.6       703.6      2,272 s    215 s
``sf_freelist``    128,262  6,454    1,452.4     378.4      832.1       446.0      406 s      29 s
``sf_rat``         163,744  5,388    988.8       403.6      828.8       329.7      674 s      61 s
``sf_dispatch``    49,517   3,539    1,025.7     281.4      1,133.2     -52.4      259 s      41 s
``sf_ckpt``        160,467  19,545   1,367.8     720.4      1,634.6     none       217 s      63 s
``sf_cfg``         39,440   4,175    1,225.1     167.5      1,450.0     none       202 s      17 s
``sf_replay``      3,726    248      1,257.6     585.8      1,084.7     427.9      91 s       7 s
top                                                                                68 s
=================  =======  =======  ==========  =========  ==========  =========  =========  ======

The parts took 17,432 s of synthesis in all and ended 8,801 s after the
start of the run. The long parts ran while the machine was most loaded. The
part of ``sf_busy`` mapped its 25 modules in about 95 minutes at a load
average near 40, where the same part of the edge build, which started later,
took 2,955 s and the edge ``sf_rob`` took 205 s at a load near 10. The
in-to-out path of ``sf_dispatch`` (``rn_tid`` through the DS lanes to the
shadow of a queue source) misses by 52.4 ps in this part, against +70.5 ps
in the unit run of revision 15570cc, which maps the same path through the
wrapper.

The table below gives the whole engine of each build, linked from the parts
and timed with the engine constraints at the slow corner.

==================================  ===========  ===========
Figure                              Main         Edge
==================================  ===========  ===========
Cells                               2,308,575    946,648
Flops                               106,540      55,091
Worst setup slack                   -2,507.2 ps  -1,467.9 ps
Reg-to-reg                          -2,507.2 ps  -1,467.9 ps
In-to-reg                           +107.8 ps    +382.0 ps
Reg-to-out                          +568.0 ps    +834.2 ps
Worst hold slack, ideal clocks      +73.8 ps     +73.8 ps
Move-elimination count path         +740.6 ps    not present
Engine timing                       834 s        347 s
==================================  ===========  ===========

The worst path of each build lies inside ``sf_rob``. The table below gives
the worst path that leaves each unit for another, with its slack in
picoseconds.

=================  ========  ========  ==================================================
Leaving            Main      Edge      End of the main path
=================  ========  ========  ==================================================
``sf_busy``        22.3      530.7     source shadow of a queue in ``sf_iq``
``sf_cfg``         -2,232.6  -1,341.6  load count of ``sf_rob`` (thread phase to
                                       ``thr.release_req``)
``sf_ckpt``        1,524.7   1,620.0   checkpoint snapshot in ``sf_rat``
``sf_dispatch``    817.9     1,396.3   source record of a queue
``sf_freelist``    855.5     1,227.5   checkpoint snapshot in ``sf_rat``
``sf_iq``          801.3     924.6     ready-table bank of ``sf_busy``
``sf_rat``         -950.8    258.4     source shadow of a queue (``rn.elim``)
``sf_replay``      647.7     1,120.9   divide count of a queue
``sf_rob``         -356.0    689.9     source shadow of a queue (``trap_seq``)
``sf_thread_sel``  241.7     616.9     partition of ``sf_dispatch``
=================  ========  ========  ==================================================

The path from ``sf_cfg`` enters ``sf_rob`` at the release request and ends
at its load count, and the revision of ``sf_rob`` now on main takes that
request into a register first. The paths from ``sf_rat`` and ``sf_rob`` end
at the same source shadow of the first integer queue, 44 and 54 cells deep.
The move-elimination count path met 400 MHz with 740.6 ps of slack on the
main build, from ``rename.rc_tag`` of ``sf_rat`` through the count banks and
the allocation into the free count of the integer file.

7.1 Queue Write a Cycle Later
-----------------------------

Up to revision 2b6bc76 the dispatch write ran in DS from the rename
registers of ``sf_rat`` to the entry flops of the queues. The lanes of
``sf_dispatch`` waited for the kill compare and the move elimination, and
each queue then ranked its slots, applied the cancels and clears of the
cycle and wrote every entry. Revision e42d560 places the lanes from the
valid and zero bits alone, lets each queue rank its slots and find its free
entries in DS, holds the group with the cancels and clears applied, and
writes the entries in the next cycle (Safi-SMT Engine Microarchitecture,
sections 2.7 and 2.8). The ports of ``sf_iq`` behave exactly as before.

The whole main engine with these units was synthesized in one run at
revision 790b13a, by the steps of ``make synth`` (``make eng-parts
SYN_JOBS=2 ENG_LIMIT=5400``, then ``make eng-time`` and ``make
eng-report``). The machine was shared with a layout run, the CI suites and
unit synthesis runs at a load average of 8 to 20, so the part limit was
raised to 5,400 s, and the run took 9,616 s from its start to its report.
The table below compares it with the run of f837670. Slack is in
picoseconds.

==================================  ===========  ===========
Figure                              f837670      790b13a
==================================  ===========  ===========
Cells                               1,956,020    1,981,164
Flops                               106,892      108,918
Worst setup slack                   -1,049.1     -941.2
In-to-reg                           +45.3        +16.4
Reg-to-out                          +606.2       +652.4
Move-elimination count path         +626.3       +610.9
Leaving ``sf_busy``                 -17.8        +267.8
Leaving ``sf_cfg``                  +23.3        +23.3
Leaving ``sf_ckpt``                 +1,552.4     +1,523.8
Leaving ``sf_dispatch``             +820.5       +1,241.9
Leaving ``sf_freelist``             +897.2       +839.7
Leaving ``sf_iq``                   +793.6       +718.8
Leaving ``sf_rat``                  -1,049.1     -705.1
Leaving ``sf_replay``               +659.5       +956.6
Leaving ``sf_rob``                  -292.2       +238.9
Leaving ``sf_thread_sel``           +208.3       +236.8
Synthesis of the parts, summed      6,930 s      13,334 s
Engine timing                       858 s        1,331 s
==================================  ===========  ===========

The table below gives each part of the run of 790b13a, timed alone with
the unit constraints. Slack is in picoseconds.

=================  =======  =======  ==========  =========  ==========  =========  =========  ======
Part               Cells    Flops    Reg-to-reg  In-to-reg  Reg-to-out  In-to-out  Synthesis  Timing
=================  =======  =======  ==========  =========  ==========  =========  =========  ======
``sf_busy``        265,596  5,896    850.0       954.5       248.4       225.8      3,754 s    136 s
``sf_iq``          465,067  23,344   389.5       232.5       341.0       250.9      3,269 s    509 s
``sf_rob``         585,459  28,693   -876.1      -1,321.0    -130.6      -477.8     740 s      833 s
``sf_thread_sel``  153,377  11,636   455.8       16.4        623.8       721.2      1,861 s    349 s
``sf_freelist``    91,992   6,454    1,571.6     579.9       739.4       372.4      387 s      52 s
``sf_rat``         166,076  5,388    975.1       390.0       828.8       329.7      1,255 s    279 s
``sf_dispatch``    49,901   3,539    963.0       260.2       1,178.3     308.8      404 s      240 s
``sf_ckpt``        160,467  19,545   1,367.8     720.4       1,634.6     none       784 s      234 s
``sf_cfg``         39,440   4,175    1,225.1     167.5       1,450.0     none       557 s      41 s
``sf_replay``      3,726    248      1,257.6     585.8       1,084.7     427.9      185 s      35 s
top                                                                                 138 s
=================  =======  =======  ==========  =========  ==========  =========  =========  ======

No path between units ends in a queue any more. The engine misses by
941.2 ps inside ``sf_rob``, from the kill (``u_recov/kill_valid``) into the
store count of its entry state, and the worst path leaving ``sf_rat`` ends
at the same count (``rn.seq``) with -705.1 ps. The dispatch part meets in
every group (in-to-out +308.8 ps, against -52.4 ps before). The ``sf_iq``
part of the first form of the held group, which took the entry selects from
the lane write enables, had missed by 39.6 ps reg-to-reg and 65.0 ps
reg-to-out alone, and the part with the per-entry write flops meets with
+232.5 ps. The same units linked from parts of separate runs had given the
same -941.2 ps. Revision dcaaa31 adds the stall flag of thread select
after this run. The unit alone meets with +88.7 ps (section 5), and the
flag is a side output behind the pick, so the engine was not synthesized
again.

The edge build was timed the same way, with its parts of ``sf_iq``,
``sf_dispatch`` and ``sf_thread_sel`` synthesized with ``make eng-part
SYN_BUILD=edge`` on a commit that was not kept, whose units are those of
790b13a, and its other parts from the run of f837670, whose units have not
changed since. It meets 400 MHz with +59.1 ps in every group (867,904
cells, 56,509 flops), its ``sf_iq`` part grows from 209,388 to 234,074
cells, and no path between units is under +525.8 ps.

7.2 Restructured Reorder Buffer
-------------------------------

The main engine was synthesized again with every part of 127b2a2, whose
units other than ``sf_rob`` are unchanged since, and the ``sf_rob`` part of
c0486c9 (``make eng-part PART=sf_rob``, then ``make eng-time`` and
``make eng-report``). The edge engine was synthesized in one run of
``make synth-edge`` on the RTL of 76a2646. The table below gives both
results, at the slow corner with ``syn/sf_engine.sdc``.

=================================  ==================  ==================
Figure                             Main                Edge
=================================  ==================  ==================
Cells                              2,021,994           885,609
Flops                              112,819             57,993
Worst setup slack                  -913.5 ps           +261.3 ps
Reg-to-reg                         -913.5 ps           +496.4 ps
In-to-reg                          +46.6 ps            +261.3 ps
Reg-to-out                         +652.2 ps           +849.8 ps
Move-elimination count path        +610.9 ps           none
Closest path leaving a unit        +66.8 ps            +571.6 ps
                                   (``sf_cfg``)        (``sf_thread_sel``)
Sum of the part synthesis times    12,970 s            2,842 s
Engine timing                      892 s               1,226 s
=================================  ==================  ==================

The worst main path stays inside ``sf_rob``. It runs from the kill register
of recovery (``u_recov/kill_valid``) through the walker's thread choice and
a column read into the tail room (``rob_ds.tail_room``), 66 cells deep. Its
part alone gives -847.1 ps reg-to-reg, -403.8 ps in-to-reg, -53.6 ps
reg-to-out and -65.6 ps in-to-out with the unit SDC, against -681.6 ps
worst in ``make synth-rob`` on the same RTL, because the part is mapped in
the context of the engine. The ``sf_rob`` part held 626,894 cells and took
1,139 s. Every path that leaves a unit meets on both builds. The edge
``sf_rob`` meets alone by +258.4 ps (259,166 cells).

7.3 Registered Kill and Lagged Free Sum
---------------------------------------

Before the change, the main engine was synthesized once more with every part
from revision afc761a (``make synth``, three parts at a time, a limit of
5,400 s each). It held 2,022,331 cells and 112,819 flops and missed by
960.5 ps, from the kill register of recovery into the tail room, as in
section 7.2. The move-elimination count path kept +610.9 ps, the closest
path leaving a unit was -95.1 ps from ``sf_cfg`` (``phase_q``) into the
store free count of ``sf_rob``, and in-to-reg was +46.6 ps, inside
``sf_thread_sel``. The run took 2,676 s, of which 606 s were engine timing.

``sf_rob`` then takes the kill from a register before the walker chooses a
thread, forms each thread's tail room from registers only and holds it at
zero in the cycle after a kill, registers the release flag of every lane
and sums the flags in the next cycle, and decodes the walker's state a
cycle ahead of the sum. The table below gives the two runs of
``make synth-rob`` on these changes. Slack is in picoseconds.

==========  =======  ==========  =========  ==========  =========  =========  ======
Commit      Cells    Reg-to-reg  In-to-reg  Reg-to-out  In-to-out  Synthesis  Timing
==========  =======  ==========  =========  ==========  =========  =========  ======
b259091     687,982  -958.5      n/a        n/a         n/a        n/a        n/a
ba2d2a3     702,022  -410.3      +131.0     -43.1       -25.4      714 s      218 s
==========  =======  ==========  =========  ==========  =========  =========  ======

The first run moved the worst path from the kill into the walker's clear of
the entry state, where one entry number fans out to 241 loads in the banks
(``ent_pend``). The second run reads the walker's columns per thread and
compares the late kill in each of the ten held group copies, and its worst
paths are that fanout, then the segment head (``u_segs/head_seg``, -211 ps),
the free segment count (-184 ps) and an RT2 read (-140 ps). The first run
was read from its flow log only, so its other groups are not given. The
allowance pipeline of ``sf_dispatch`` and ``sf_partition`` is unchanged,
because only the freeing counts lag, and a count that is low for a cycle
can never hand out a resource twice.

7.4 Rename Ranks and Store Lanes
--------------------------------

The engine of both builds was synthesized again with every part from
revision 98dae76, whose RTL is that of 976d340. It holds the registered kill
of ``sf_rob``, the rename ranks of ``sf_thread_sel``, the store-data lanes
and the larger edge queues. The SAT-based resource sharing of the flow's
coarse step does not finish on thread select with ranks (it was stopped
after 3,600 s in a unit run and after 3,200 s as a part), so the flow
synthesizes that unit without it, flattened below its own module, because
the flow's hierarchical mode runs its first coarse step without the extra
arguments (``SF_NOSHARE_UNITS``). ``make synth`` ran three parts at a time
and ``make synth-edge`` two, with a limit of 9,000 s and 5,400 s a part,
beside simulation jobs at a load average of 8 to 15. Every part finished,
and every figure below matches an earlier run that linked the part of
``sf_thread_sel`` from a separate run of the same RTL. The table below gives
the whole engine.

=================================  =====================  =====================
Figure                             Main                   Edge
=================================  =====================  =====================
Cells                              2,080,385              947,778
Flops                              113,236                60,607
Worst setup slack                  -924.8 ps              +297.2 ps
Reg-to-reg                         -924.8 ps              +297.2 ps
In-to-reg                          +30.1 ps               +367.7 ps
Reg-to-out                         +587.5 ps              +880.8 ps
Move-elimination count path        +637.5 ps              none
Closest path leaving a unit        +131.8 ps              +572.4 ps
                                   (``sf_thread_sel``)    (``sf_rob``)
Engine timing                      632 s                  240 s
Wall-clock time in the report      4,245 s                1,413 s
=================================  =====================  =====================

The worst main path stays inside ``sf_rob``. It runs from the walker's
backward flag (``u_walk/back_q``) through the clear of an entry into the
pending flag of the first bank (``u_entries/g_bank[0].u_bank/ent_pend``),
and 16 of its 32 cells are buffers that ``abc`` inserted for the fanout of
the cleared entry number into the banks. The kill no longer reaches the
tail room in one cycle, and the path from ``sf_cfg`` into the store free
count now meets by +519.2 ps. The table below gives each part of the main
build alone with the unit constraints. Slack is in picoseconds.

=================  =======  =======  ==========  =========  ==========  =========  =========  ======
Part               Cells    Flops    Reg-to-reg  In-to-reg  Reg-to-out  In-to-out  Synthesis  Timing
=================  =======  =======  ==========  =========  ==========  =========  =========  ======
``sf_busy``        265,677  5,896    860.0       966.3      211.9       213.8      1,734 s    229 s
``sf_iq``          457,288  23,506   355.6       215.1      301.2       300.4      1,199 s    492 s
``sf_rob``         687,527  32,792   -924.4      38.1       -150.2      -75.5      1,443 s    507 s
``sf_thread_sel``  163,354  11,693   360.5       30.1       300.0       637.9      1,693 s    131 s
``sf_freelist``    91,911   6,454    1,507.6     571.9      828.1       372.4      383 s      41 s
``sf_rat``         163,714  5,388    981.9       396.7      828.8       329.7      1,033 s    134 s
``sf_dispatch``    46,052   3,539    972.8       289.6      1,300.8     425.5      350 s      139 s
``sf_ckpt``        160,467  19,545   1,367.8     720.4      1,634.6     none       337 s      38 s
``sf_cfg``         40,606   4,175    1,219.8     138.4      1,450.9     none       131 s      16 s
``sf_replay``      3,726    248      1,257.6     585.8      1,084.7     427.9      67 s       10 s
top                                                                                 58 s
=================  =======  =======  ==========  =========  ==========  =========  =========  ======

``make synth-thread_sel`` at 4ce3f23 gives 148,805 cells and 11,296 flops,
+530.7 ps reg-to-reg, +206.1 ps in-to-reg, +245.3 ps reg-to-out and
+710.0 ps in-to-out, in 2,122 s of synthesis and 208 s of timing. Its worst
path runs from an input op into the fit register of thread 0. The edge
parts all meet, the closest ``sf_rob`` at +168.5 ps reg-to-out.

7.5 Retire Past a Mispredicted Branch and Whole Replay Counts
-------------------------------------------------------------

Revision b7e56c9 removes the entry flag that ended every retire run at a
mispredicted branch, with the column bit that RT1 read for it, and widens
the per-thread replay count of ``sf_replay`` and its input to ``sf_cfg``
from three bits to ``REPLAY_W`` (four in both builds). ``make synth-rob``,
``make synth`` and ``make synth-edge`` were run on that revision, three
parts at a time with a limit of 7,200 s a part, beside a layout run and
simulation jobs at a load average of 4 to 8. Every part finished. The table
below gives the whole engine.

=================================  =====================  =====================
Figure                             Main                   Edge
=================================  =====================  =====================
Cells                              2,076,013              948,363
Flops                              112,924                60,419
Worst setup slack                  -331.5 ps              +367.7 ps
Reg-to-reg                         -331.5 ps              +480.0 ps
In-to-reg                          +30.1 ps               +367.7 ps
Reg-to-out                         +536.1 ps              +770.9 ps
Move-elimination count path        +637.5 ps              none
Closest path leaving a unit        +115.1 ps              +609.2 ps
                                   (``sf_rob``)           (``sf_rob``)
Sum of the part synthesis times    3,460 s                1,145 s
Engine timing                      493 s                  203 s
Wall-clock time in the report      1,991 s                693 s
=================================  =====================  =====================

The worst main path stays inside ``sf_rob``, 32 cells deep with 15
buffers. It runs from the idle flag of a thread (``thr.idle``) through the
walker's choice of the entry to clear into the pending flag of the first
bank (``u_entries/g_bank[0].u_bank/ent_pend``), the fanout of section 7.3.
The closest path leaving a unit runs from a registered branch resolution of
recovery (``u_recov/br_cpl_rob``) into the checkpoint store. The
``sf_rob`` part alone gives 682,950 cells, -334.1 ps reg-to-reg, -19.6 ps
in-to-reg, -230.2 ps reg-to-out and -51.4 ps in-to-out with the unit
constraints, in 471 s of synthesis. Every other main part and every edge
part meets, and ``sf_replay`` holds 3,765 cells and 252 flops (main) and
2,289 cells and 210 flops (edge).

``make synth-rob`` gives 696,902 cells and 32,472 flops, -271.6 ps
reg-to-reg (63 cells deep with 16 buffers, from the segment head
``u_segs/head_seg`` into itself), +42.3 ps in-to-reg, -71.4 ps reg-to-out
and -22.4 ps in-to-out, in 481 s of synthesis and 121 s of timing. The
walker's clear fanout, the worst path of the earlier run, now meets in the
unit run. ``sf_rob`` still misses 400 MHz, and the whole main engine with it.

``make synth-replay`` and ``make synth-cfg`` on the same revision give 4,209
and 39,841 cells, +389.3 ps and +252.8 ps worst, and ``make gl-reset-unit``
passes on both netlists (section 11.1).

7.6 Registered Walker Clears and Head Successor
-----------------------------------------------

Revision 1bf3c15 restructures ``sf_rob`` so that every path group meets 400
MHz alone and as a part of the engine run. The ports behave as before, and
the latencies that the Safi-SMT Engine Interface Specification fixes are
unchanged. The changes are the following.

* The banks apply a walker clear in the cycle after its walk step. Each
  group of four banks holds its own copy of the step's lanes, loaded only by
  the lanes into that group, so the thread choice and the walk prefix end at
  these copies instead of driving one entry number into every bank. A thread
  walked backward is not walked forward in the next cycle, because that pass
  would read the entries whose clears have not landed yet. The first clear
  of an entry now lands three cycles after the kill of its thread at the
  earliest.
* The offline release forms its prefix apart from the window and column
  reads of the other walk modes, so the committed table clears no longer
  wait for them. The busy flag behind ``thr.idle`` is formed from the walk
  flags of the cycle, with the same value as before.
* The segment lists keep the successor of each thread's head segment and
  the columns of the retire window that lie in the head segment in
  registers, formed from the next links and the next head offset. Retire
  therefore reads its window without a list read or an offset compare. The
  successor is picked from its two link reads by an AND-OR, because with a
  mux there synthesis shared one read behind a muxed index, which put the
  read behind the retire step again.
* Retire fills its slots from thermometer prefixes of the ready slots
  instead of counts.
* Recovery compares each branch resolution with the head event and with
  every mispredicted resolution of its thread from registers, and its live
  check reads the entry through a copy of the registered entry number that
  only a valid lane loads.
* The entry number of each dispatch lane is formed in ``sf_rob`` from run
  counts of its own. Inside ``sf_rob_segs`` the crossing flags drive the link
  and owner writes of every segment, and that fanout held back the dispatch
  output.

The table below gives ``make synth-rob`` and the ``sf_rob`` part of ``make
eng-part PART=sf_rob`` on the main build at revision 1bf3c15, both timed with
the unit constraints, beside the figures of b7e56c9 (section 7.5). Slack is
in picoseconds.

==========  =========================  =========================  =========================  =========================
Figure      ``make synth-rob``         ``make synth-rob``         part, b7e56c9              part, 1bf3c15
            b7e56c9                    1bf3c15
==========  =========================  =========================  =========================  =========================
Cells       696,902                    681,581                    682,950                    688,264
Flops       32,472                     33,150                     not given                  33,150
Reg-to-reg  -271.6                     +60.2                      -334.1                     +219.4
In-to-reg   +42.3                      +169.3                     -19.6                      +180.2
Reg-to-out  -71.4                      +702.2                     -230.2                     +616.9
In-to-out   -22.4                      +274.8                     -51.4                      +253.7
Synthesis   481 s                      879 s                      471 s                      872 s
Timing      121 s                      193 s                      not given                  263 s
==========  =========================  =========================  =========================  =========================

The worst remaining path of both runs leaves the walker's position
(``u_walk/walk_seg``) and runs through the walk step into the hold flag of
recovery (``u_recov/hold``), 53 cells deep with 11 buffers in the unit run
and 49 cells with 8 buffers in the part. The same step into the registered
release lanes meets by 85.4 ps in the unit run, and every other path of that
run meets by more than 100 ps. ``make synth-rob SYN_BUILD=edge`` at 1bf3c15
gives 265,092 cells and 17,003 flops, +758.2 ps reg-to-reg, +677.8 ps
in-to-reg, +747.5 ps reg-to-out and +552.4 ps in-to-out, in 375 s of
synthesis and 67 s of timing. The whole engine has not been synthesized again
at this revision.

8 Runs Without a Result
=======================

The table below lists the unit runs that ended without a figure. A run stopped
by hand or by its wall-clock limit is recorded here and never as a figure.
The last pass is the one running when the run stopped, and its start is given
in seconds from the start of the run.

=================  ==========================  =======  ========  =============================  ========
Unit               Target                      Commit   Stopped   Last pass                      Started
=================  ==========================  =======  ========  =============================  ========
``sf_freelist``    ``make synth-freelist``     adbfc47  1,570 s   ``abc`` on ``u_fp``            460 s
``sf_freelist``    ``make synth-freelist``     889562d  1,500 s   ``abc`` on ``u_fp``            413 s
``sf_rob``         ``make synth-rob``          a5dfe67  4,000 s   ``abc`` on ``u_entries``       1,460 s
``sf_rob``         ``make synth-rob``          b72ce65  4,200 s   ``abc`` on a segment bank      4,165 s
``sf_busy``        ``make synth-busy``         a5dfe67  4,000 s   ``abc`` on ``g_file[1]``       3,543 s
``sf_busy``        ``make synth-busy``         5505296  4,000 s   ``abc`` on a read module       3,973 s
``sf_rob``         ``make synth-rob``          72fb366  3,600 s   ``abc`` on ``sf_rob_retire``   n/a
``sf_freelist``    ``make synth-freelist``     e7ac9c1  2,307 s   ``abc`` on the count banks     n/a
``sf_thread_sel``  ``make synth-thread_sel``   7cb5474  3,600 s   ``abc`` on the unit body       n/a
``sf_rat``         ``make synth-rat``          ffcd817  1,690 s   ``abc`` on the rename table    n/a
=================  ==========================  =======  ========  =============================  ========

The three runs above the last row were made at a load average of 33 to 45.
The run of ``sf_rat`` at ffcd817 was stopped by hand to give its cores to
the top-level suites. The run of ``sf_rob`` at 72fb366 merged identical bodies and mapped
the 40 banks in one call of 119 s. The banked free list of e7ac9c1 was
stopped by hand when its count banks, at 175 s to 230 s of ``abc`` each,
showed that it would pass its limit. The run of ``sf_thread_sel`` at 7cb5474
is the first of the revision that forms each thread's fit a cycle ahead.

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

* A layout of any unit of the main build but ``sf_replay``, and of the
  reduced build but ``sf_dispatch`` (section 10). The reduced ``sf_rat``,
  ``sf_thread_sel``, ``sf_busy``, ``sf_iq`` and ``sf_rob`` have not been
  laid out, and both runs of the reduced ``sf_freelist`` stopped in
  detailed routing.
* A top-level test on the netlist of any unit but ``sf_replay`` and
  ``sf_cfg``, or on a whole-engine netlist (section 11).
* Hold slack of the synthesis runs is reported with ideal clocks before
  placement, so it is not a sign-off figure.

10 Layout
=========

The layout flow takes the engine unit by unit, because the engine is far
past 40,000 cells and a unit's ports carry its I/O budget. Every unit is laid
out from the reduced layout build (``rtl/pkg/sf_build_small_pkg.sv`` with
``rtl/sf_small.f``), the same unit RTL at smaller sizes. ``make pnr`` without
``UNIT`` lays out all ten units of that build, as many at a time as the cores
and memory allow (``PNR_JOBS``, ``PNR_CORES``), checks each with ``make
pnr-check`` and ends with a table of every unit (``scripts/pnr_report.py``).
It fails when a unit has no figures or fails its check. ``make pnr
UNIT=<module>`` lays out one unit of the reduced build, and ``PNR_BUILD=main``
one unit of the main build. The top module ``sf_engine`` holds wiring and
the reset gating of its outputs only, no flop, so it is laid out within no
unit.

One flow configuration (``syn/orfs/config.mk``) and one constraint file
(``syn/orfs/constraint.sdc``) serve every unit, with the settings of section
2, both corners (``CORNERS = WC BC``), no macros, ``MACRO_PLACE_HALO = 2 2``,
``GDS_ALLOW_EMPTY = fake.*`` and the global routing layers of section 10.1.
The 400 MHz clock and separate minimum and maximum delays apply to every
port, and no timing exception is declared.

``sf_replay`` has 1,950 ports, more than the die edge of a 40% core holds,
so its core utilization is set to 20% (``PNR_UTIL_sf_replay``). A run has a
wall-clock limit (``PNR_TIME_LIMIT``). ``make pnr-check`` (``scripts/pnr_check.py``)
reads the flow's reports and fails when a figure or report section is
missing or unparsed, when a net is not routed, when the router reports a DRC
violation, or when the setup or hold slack is negative at either corner.
The worst slack of each corner is read from that corner's own paths
(``syn/orfs/corners.tcl``). For a run that did not reach the final report,
it names the stage in which the run stopped.

The flow caps the buffers of one timing repair at 20% of the cells.
``PNR_HOLD_<unit>`` (or ``PNR_HOLD_BUFFERS`` for any unit) raises that cap
for the hold repair of the clock tree step (``syn/orfs/hold.tcl``). It is
set to 40% for ``sf_ckpt`` (``PNR_HOLD_sf_ckpt``), whose run below needed
21.5%. The constraints and the checks are the same with or without it.

The reduced layout build keeps the two threads and four lanes of the edge
build and reduces its register files to 96 integer and 96 floating-point
registers, its reorder buffer to 64 entries, its checkpoints to 8 and each
issue queue to 8 entries. The table below gives every unit synthesized at
those sizes (``make synth-<unit> SYN_BUILD=small``). The first six were run on
the RTL of ffcd817 at a load average of 20 to 40, and the last four at
revision f837670 with a limit of 1,800 s (``SYN_TIME_LIMIT=1800``), one at a
time beside a layout run, at a load average of 7 to 20. The pins are the port
bits of the synthesis wrapper.

=================  =======  =======  ======  =====  ============  =========
Unit               Commit   Cells    Flops   Pins   Worst setup   Synthesis
=================  =======  =======  ======  =====  ============  =========
``sf_replay``      ffcd817  2,286    208     1,040  +458.9 ps     87 s
``sf_cfg``         ffcd817  17,303   2,077   783    +621.9 ps     443 s
``sf_dispatch``    ffcd817  20,525   1,811   3,264  +501.8 ps     311 s
``sf_ckpt``        ffcd817  30,457   4,176   2,312  +961.3 ps     150 s
``sf_rat``         ffcd817  48,957   2,946   2,992  +448.3 ps     1,161 s
``sf_thread_sel``  ffcd817  59,615   4,104   2,044  +335.7 ps     1,077 s
``sf_freelist``    f837670  26,538   2,086   701    +501.5 ps     24 s
``sf_busy``        f837670  75,356   2,515   1,308  +283.1 ps     435 s
``sf_iq``          f837670  78,216   4,329   2,004  +479.0 ps     446 s
``sf_rob``         f837670  97,393   6,451   1,799  +160.1 ps     382 s
=================  =======  =======  ======  =====  ============  =========

Each of the last four meets 400 MHz with no negative path group. The worst
path of ``sf_rob`` runs from the thread state input (``ctl_state``) into the
store occupancy of the entry store (``u_entries``), 38 cells deep. The
wakeup-select loop of ``sf_iq`` closes with 1,442.6 ps of slack at these
sizes.

The table below gives each layout run.

===============  ========  ===========  ==================================================
Unit             Commit    Result       Note
===============  ========  ===========  ==================================================
``sf_replay``    92fbb6a   stopped      pin placement, 1,946 pins for 1,500 positions at
                                        40% utilization
``sf_replay``    ea764d7   stopped      3,600 s limit in detailed routing, iteration 1,
                                        622 violations
``sf_replay``    a25b8d3   pass         6,773 s, peak memory 2.19 GB, three-bit replay
                                        counts
``sf_replay``    b7e56c9   pass         figures below, 543 s, peak memory 3.50 GB
``sf_ckpt``      ffcd817   stopped      reduced build, clock tree step at 2,803 s, hold
                                        repair reached the cap of 20% buffers
``sf_dispatch``  da0a8a1   stopped      reduced build, pin placement at 400 s, 3,264
                                        pins for 2,496 positions at 41% utilization
``sf_cfg``       da0a8a1   stopped      reduced build, 5,100 s limit in detailed
                                        routing, iteration 1, 4,835 violations after
                                        iteration 0
``sf_cfg``       ffcd817   stopped      main build, 10,800 s limit in detailed
                                        routing, 80% of iteration 0, 7,742 violations
``sf_ckpt``      f837670   stopped      reduced build, ``PNR_HOLD_BUFFERS=40``, killed
                                        by the kernel out of memory at 7,215 s in
                                        detailed routing, iteration 2, 778 violations
                                        after iteration 1, router at 9.9 GB
``sf_dispatch``  not kept  stopped      reduced build, RTL of f837670, 20% utilization,
                                        732 s limit in detailed routing, 20% of
                                        iteration 0
``sf_dispatch``  not kept  pass         reduced build, RTL of f837670, 1,290 s, peak
                                        memory 5.39 GB, figures below
``sf_dispatch``  not kept  pass         reduced build, RTL of e42d560, 1,294 s, peak
                                        memory 5.69 GB
``sf_dispatch``  e037768   pass         reduced build, RTL of e42d560, 3,335 s, peak
                                        memory 5.70 GB, figures below
``sf_freelist``  not kept  stopped      reduced build, RTL of f837670, three cores,
                                        3,300 s limit in detailed routing, iteration 2,
                                        9,546 violations after iteration 0 and 2,456
                                        after iteration 1, router at 8.5 GB
``sf_freelist``  dfc05bb   stopped      reduced build, RTL of f837670, four cores, 30%
                                        utilization, one empty site beside each cell,
                                        7,200 s limit in detailed routing, iteration
                                        3, 1,573 violations after iteration 2 and
                                        1,150 at its midpoint, router at 10.0 GB
===============  ========  ===========  ==================================================

A run marked not kept was made on a commit that is not in the history of
main. The unit RTL it ran is named in the note.

The checkpoint store of ``sf_ckpt`` writes each snapshot from an input
through a mux (``map_q`` from ``snap_map``, and ``rs_map_q`` from
``cm_map``), so nearly every flop captures an input a few gates behind the
125 ps minimum input delay. Once the clock tree was built for its 4,176 flops,
4,116 flop ends failed hold, the worst by 63.3 ps at ``rs_map_q``. The repair
inserted 6,438 buffers, reached the flow's cap and stopped the run.

The second run (``make pnr UNIT=sf_ckpt SYN_BUILD=small PNR_HOLD_BUFFERS=40
PNR_TIME_LIMIT=8071``) had the same constraints and got through the clock
tree step in 142 s, 453 s after its start, at a load average of 10 to 24.
The clock reached the flops 268 ps to 302 ps after the clock port (WC), and
4,116 flop ends failed hold, the worst by 139.1 ps. The repair inserted
6,657 hold buffers (``BUFx2_ASAP7_75t_R``) in 67 s, 21.5% of the 30,908
cells placed, so the run needed only a little more than the flow's own cap.
It left no hold violation, and the utilization rose from 40% to 47%. Global
routing used 16.6% of the routing resources with no overflow and found no
setup or hold violation. Its worst setup slack was +886.8 ps and its worst
hold slack +42.0 ps, which are not layout figures.

The router log shows where the time of detailed routing went. The pin
access of the 38,835 cells (21,761 instance groups) ran twice, in the global
routing step (1,084 s) and again in detailed routing (989 s), with about one
core of the two at that load. Iteration 0 then took 1,943 s and iteration 1
took 1,933 s. Of the violations after iteration 0, 93% lay on M2 and M3,
where the cell pins are reached, and almost no wire went above M4 (149,714 um
in all, of which 5,029 um on M5 and above). The violations therefore come
from the dense cell rows and not from congestion. The table below gives the
violations after each iteration by type, summed over the layers.

==================  ===========  ===========
Violation type      Iteration 0  Iteration 1
==================  ===========  ===========
End-of-line keep    3,084        371
Metal spacing       765          232
Short               578          61
End-of-line         514          91
Recheck             1,014        5
Cut spacing         34           18
Corner spacing      1            0
Total               5,990        778
==================  ===========  ===========

The router held 9.2 GB after iteration 0 and 9.9 GB at its peak, against
5.7 GB for the reduced ``sf_cfg``. The kernel stopped it for lack of memory
30% into iteration 2, with 714 violations left, while the machine was shared
with other jobs. The run had not reached its limit and gave no layout
figure, and ``make pnr-check`` fails on it with the last stage named
(``5_2_route``).

``sf_dispatch`` has 3,264 ports, and at 41% utilization its die edge held
2,496 pin slots. The slots grow with the die edge, so the unit needs about
24%, and its utilization is set to 20% (``PNR_UTIL_sf_dispatch``), the
margin at which ``sf_replay`` places its pins. Its run (``make pnr
UNIT=sf_dispatch SYN_BUILD=small PNR_TIME_LIMIT=732``) was started late and
had a limit of 732 s. The die edge held 3,484 slots for
the 3,264 pins, and pin placement passed. The floorplan step removed 10,429
of the 20,525 cells of the netlist, which drive nothing. The clock
tree step found 160 flop ends failing hold, the worst by 101.0 ps, and
inserted 283 hold buffers, and the utilization after it was 23%. Global
routing took 219 s, of which 164 s was pin access, and the limit stopped the
run 20% into the first iteration of detailed routing, with no violation so
far and the router at 3.5 GB.

The run of ``sf_cfg`` (``make pnr UNIT=sf_cfg SYN_BUILD=small
PNR_TIME_LIMIT=5100 PNR_HOLD_BUFFERS=40``) was placed at 42% utilization. Its
clock tree step found 56 flop ends with hold violations and inserted 132
buffers, far below the flow's own cap, so the larger allowance had no effect.
After global routing the worst setup slack was +564.6 ps and the worst hold
slack +21.9 ps (WC), with no hold violation, and the clock reached the flops
171 ps to 198 ps after the clock port. Detailed routing started at 3,950 s,
had 4,835 violations after its first iteration and was stopped by the limit
in the second, at a router memory of 5.7 GB. These slacks come from before
detailed routing and are not layout figures.

The run of ``sf_cfg`` of the main build (``make pnr UNIT=sf_cfg
PNR_TIME_LIMIT=10800``, 39,382 cells after synthesis) was placed at 42%
utilization on two cores, on the machine shared with the synthesis runs and
the top-level suites. Global routing ended after about 8,800 s with a clock
slack of +307 ps, and detailed routing was 80% through its first iteration,
with 7,742 violations, when the limit stopped it. The router then held
8.7 GB. Neither run of ``sf_cfg`` reached a layout figure, so ``sf_cfg`` is
listed as a miss in the Safi-SMT Known Issues.

The first run of the reduced ``sf_freelist`` (26,538 cells after synthesis,
701 pins) was placed at 40% utilization and stopped at its 3,300 s limit in
the third iteration of detailed routing, with 2,456 violations after the
second. As in ``sf_ckpt``, the violations lay on the lower layers where the
cell pins are reached. The second run (``make pnr UNIT=sf_freelist
SYN_BUILD=small SYN_CORES=4 PNR_TIME_LIMIT=7200``) therefore placed the
unit at 30% utilization with one empty site on each side of every cell
(``PNR_UTIL_sf_freelist`` and ``PNR_CELL_PAD_sf_freelist``), on four cores
at a load average of 8 to 20. Pin access of the 25,487 instance groups took
35 s, the clock tree step inserted 49 hold buffers, and after global
routing the worst setup slack was +184.7 ps (WC), which is not a layout
figure. Detailed routing started at 2,400 s. Its iterations left 8,867,
1,778 and 1,573 violations and took 2,370 s, 1,144 s and 1,003 s, and the
limit stopped the fourth halfway with 1,150 violations and the router at
10.0 GB. The padding cut the violations after the second iteration by a
quarter, but the run needs about an hour more at that load, which the
machine's memory allows only with no other large job beside it. Neither
run reached a layout figure, so the reduced ``sf_freelist`` is listed as a
miss in the Safi-SMT Known Issues.

The passing runs of the reduced ``sf_dispatch`` (``make pnr
UNIT=sf_dispatch SYN_BUILD=small SYN_CORES=3``, with limits of 6,600 s,
3,600 s and 3,600 s) ran on three cores. The first is of the RTL before the
lanes were placed ahead of the kill compare, and the second and third are
of the RTL now on main. The third, at e037768, gave exactly the figures of
the second, and its run time is longer because it shared the machine with
the engine synthesis and the CI suites at a load average of 6 to 13. The
floorplan step of the third removed 10,238 cells that drive nothing, of
20,525 in the netlist, and the clock tree step inserted 282 hold buffers.
Why the synthesized netlist holds that much dead logic has not been
examined. The table below gives the figures of the first and the third
run (``make pnr-check``).

=================================  ======================  ======================
Figure                             RTL of f837670          e037768
=================================  ======================  ======================
Cells, without fill and tap cells  12,056                  12,155
Area                               1,521 um2               1,530 um2
Utilization                        23%                     23%
Setup and hold slack, WC           +300.4 ps, +20.0 ps     +313.3 ps, +22.8 ps
Setup and hold slack, BC           +678.3 ps, +28.3 ps     +687.7 ps, +31.2 ps
Nets not routed                    0 of 13,297             0 of 13,401
Router DRC violations              0                       0
Run time                           1,290 s                 3,335 s
Peak memory                        5.39 GB                 5.70 GB
=================================  ======================  ======================

The table below gives the figures of the layout of ``sf_replay`` at
revision b7e56c9, with the four-bit replay counts and 1,950 ports
(``make pnr UNIT=sf_replay PNR_TIME_LIMIT=9000 SYN_CORES=3``, which ends
with ``make pnr-check``). The run started from a new synthesis of the unit,
and no ECO or metal change was applied. It ran beside the engine synthesis
at a load average of 4 to 8. The earlier run of a25b8d3, with three-bit
counts, took 6,773 s and gave 3,983 cells, +154.8 ps and +50.8 ps at WC and
+624.0 ps and +49.4 ps at BC.

=================================  ======================
Figure                             Value
=================================  ======================
Cells, without fill and tap cells  4,311
Area                               508 um2
Utilization                        21%
Setup and hold slack, WC           +178.4 ps, +59.3 ps
Setup and hold slack, BC           +633.5 ps, +49.4 ps
Nets not routed                    0 of 4,556
Router DRC violations              0
Run time                           543 s
Peak memory                        3.50 GB
=================================  ======================

10.1 Global Routing of the Lower Layers
---------------------------------------

Every stopped run of ``sf_cfg``, ``sf_ckpt`` and ``sf_freelist`` above
stalled in detailed routing, with most violations on M2 and M3 where the cell
pins are reached. The platform's global routing script lowers the capacity of
every layer from M2 to M7 by the same 25%, so the global router filled M2 and
M3 and left the layers above nearly empty. In a repeat of the padded
``sf_freelist`` run 55,000 um of its 161,000 um of wire lay on M2 and
67,000 um on M3, against 12,000 um on M5 and above, and 4,242 of the 8,867
violations after the first iteration were end-of-line keepouts on M2 beside
the cell pins. The same counts as in the stopped run came out, so the stall
was not caused by the load of the machine.

The flow therefore reads the project's own global routing script
(``syn/orfs/fastroute.tcl``, ``FASTROUTE_TCL``), which lowers the capacity
of M2 and M3 by 60% and keeps 25% on M4 to M7. The clock and signal layers
are those of the platform. With it the per-unit settings of the earlier
``sf_freelist`` runs (30% utilization, one empty site beside each cell) are
no longer needed and are removed. The table below gives the violations
after each iteration of detailed routing.

=====================================  =======================================================
Run                                    Violations after each iteration
=====================================  =======================================================
``sf_freelist``, platform script       8,867, 1,778, 1,573, stopped in the fourth (dfc05bb)
``sf_freelist``, 30%, padded           6,299, 1,023, 688, 36, 5, 5, 0
``sf_freelist``, 40%, not padded       6,522, 1,074, 886, 35, 1, 0
``sf_cfg``                             3,806, 243, 161, 0
``sf_dispatch``                        1,615, 53, 12, 0
``sf_replay``                          379, 13, 5, 0
=====================================  =======================================================

The two ``sf_freelist`` runs with the new script ran from the working tree
before revision ee88adf, with its settings, three cores each beside each
other and the synthesis of other work. The other runs are of ee88adf
(``make pnr UNIT=<module> SYN_CORES=<n>``, which lays out the reduced build
and ends with ``make pnr-check``). The table below gives their figures.

=================================  =============  ===============  ===========  ===============
Figure                             ``sf_replay``  ``sf_dispatch``  ``sf_cfg``   ``sf_freelist``
=================================  =============  ===============  ===========  ===============
Cells, without fill and tap cells  2,253          12,197           17,744       25,353
Area                               290 um2        1,529 um2        2,424 um2    3,243 um2
Utilization                        22%            23%              42%          40%
Setup slack, WC                    +302.3 ps      +246.1 ps        +460.1 ps    +197.2 ps
Hold slack, WC                     +29.0 ps       +31.3 ps         +42.7 ps     +46.5 ps
Setup slack, BC                    +685.1 ps      +659.6 ps        +843.3 ps    +639.2 ps
Hold slack, BC                     +49.3 ps       +29.3 ps         +46.3 ps     +54.3 ps
Nets not routed                    0 of 2,405     0 of 13,444      0 of 17,815  0 of 25,222
Router DRC violations              0              0                0            0
Cores                              2              2                2            3
Run time                           551 s          2,108 s          3,481 s      4,181 s
Peak memory                        1.80 GB        5.26 GB          5.93 GB      8.45 GB
=================================  =============  ===============  ===========  ===============

The runs shared the machine and are not measures of the flow's speed. The
first run of ``sf_ckpt`` at ee88adf had 4,960 violations after the first
iteration (5,990 with the platform script) and was stopped by the kernel for
lack of memory 40% into the second, at 10.4 GB, while three other layout runs
and a simulator build held the rest of the machine's 24 GB. The second run
(``make pnr UNIT=sf_ckpt SYN_CORES=5``, with the hold allowance of 40%)
inserted 6,657 hold buffers for 4,116 failing flop ends, as before, and its
iterations left 4,960, 349, 139, 4 and 0 violations. It passed with 37,565
cells at 47% utilization, +897.0 ps and +58.9 ps at WC, +1,408.1 ps and
+41.3 ps at BC, every one of 38,539 nets routed, no router violation, in
3,552 s at a peak of 10.59 GB.

The detailed router held about 0.33 GB per thousand cells in these runs.
``sf_rat``, ``sf_thread_sel``, ``sf_busy``, ``sf_iq`` and ``sf_rob`` hold
48,957 to 97,393 cells at the reduced sizes (section 10), which puts their
routers at 16 GB to 32 GB, and they have not been laid out. ``make pnr``
therefore does not pass yet (Safi-SMT Known Issues).

11 Gate Level
=============

11.1 Reset From Unknown Values
------------------------------

``make gl-reset UNIT=<module>`` simulates a unit netlist of the bottom-up
engine run in Icarus Verilog with the ASAP7 cell models of the platform.
``make gl-reset-unit UNIT=<module>`` does the same on the netlist of
``make synth-<unit>``, whose top is the unit's synthesis wrapper. Every flop
starts unknown, the reset is held for a few cycles with every data input at
0, and the check fails when a control output (valid, ready, acknowledge,
request, state, the APB response and the interrupt lines, picked by name) is
still unknown after the reset. A run without a reset leaves 64 outputs
unknown, so the check can fail. The table below gives the netlists checked.

=========  =================  ==========================  =======================
Build      Netlist            Run                         Control outputs checked
=========  =================  ==========================  =======================
main       ``sf_replay``      engine part                 6
main       ``sf_cfg``         engine part                 9
edge       ``sf_replay``      engine part                 6
edge       ``sf_cfg``         engine part                 9
edge       ``sf_dispatch``    engine part                 8
edge       ``sf_ckpt``        engine part                 2
main       ``sf_replay``      ``make synth-replay``       6
main       ``sf_cfg``         ``make synth-cfg``          9
small      ``sf_replay``      ``make synth-replay``       6
small      ``sf_cfg``         ``make synth-cfg``          9
small      ``sf_dispatch``    ``make synth-dispatch``     8
small      ``sf_ckpt``        ``make synth-ckpt``         2
small      ``sf_rat``         ``make synth-rat``          4
small      ``sf_thread_sel``  ``make synth-thread_sel``   2
=========  =================  ==========================  =======================

The netlists of ``make synth-replay`` and ``make synth-cfg`` at revision
b7e56c9, with the four-bit replay counts, pass as well.

11.2 Top-Level Tests on a Unit Netlist
--------------------------------------

``make gl-top UNIT=<module>`` builds the top-level testbench of the main
build with the netlist of ``make synth-<unit>`` in place of the unit's RTL
and runs named top-level tests against the reference model. The netlist
keeps the flat ports of the synthesis wrapper, so ``dv/gl/gl_shim.py`` writes
a module of the unit's name with the unit's own interface ports around it,
from the wrapper and the port list of the RTL. The script fails when a port of the
wrapper or of the unit is left unconnected, when the netlist ports differ
from the wrapper, or when a cell of the netlist has no model. The five TT
cell model files of the platform are compiled as they are, because
Verilator 5.052 takes their sequential primitives.

A checker bound to the unit is kept when it reads only the unit's ports. A
checker that reads internal signals has nothing to connect to in a netlist
and is left out, which is ``sf_replay_chk`` for ``sf_replay`` and
``sf_cfg_chk`` for ``sf_cfg``. The port property checker of ``sf_cfg``
(``sf_cfg_prop_chk``) still runs. Every other checker, the reference model
and the pass rule of the top-level tests are the same as on the RTL.

The simulator is built with ``--x-initial unique --x-assign unique``, and
each test runs with ``+verilator+rand+reset+2`` and a fixed seed
(``GL_SEED``, 1 by default). Every flop of the netlist and of the rest of the
engine therefore starts from a random value, and a run can be repeated.
``TEST`` names the tests, with a default list for each unit, and a name that
is in no test list fails the target. A missing netlist, a missing cell model
and a failing test fail it as well. A test has a wall-clock limit of 1,800 s
(``GL_TIME_LIMIT``). The simulator is rebuilt only when the netlist, the RTL
or the testbench has changed, and its compile uses the job slots of make
(``make -j4 gl-top UNIT=sf_replay``).

The tests were run at revision 54a4996 on the RTL of ffcd817, with the
netlists of ``make synth-replay`` (3,857 cells) and ``make synth-cfg``
(39,885 cells) of that revision. The same tests were run on the RTL with the
same plusargs (``make test-top-main TOP_ARGS='+verilator+rand+reset+2
+verilator+seed+1'``), and the log of each netlist run matches its RTL run
line for line, wall-clock lines aside. The table below gives each test on
the netlist, with the cycles and replayed issues of its log and its run time
at a load average of 20 to 40 on eight cores.

=============  ======================  ======  =======  ========  ========
Unit           Test                    Result  Cycles   Replayed  Run time
=============  ======================  ======  =======  ========  ========
``sf_replay``  ``mt_miss10``           pass    4,762    82        36 s
``sf_replay``  ``mt_miss_flush``       pass    8,513    54        55 s
``sf_replay``  ``mem_harsh``           pass    1,954    295       16 s
``sf_replay``  ``miss10``              pass    25,861   1,206     245 s
``sf_cfg``     ``reconf_mode``         pass    11,485   56        155 s
``sf_cfg``     ``reconf_park``         pass    7,321    60        94 s
``sf_cfg``     ``reconf_off_drain``    pass    8,314    65        109 s
``sf_cfg``     ``reconf_fence``        pass    6,355    21        76 s
``sf_cfg``     ``reconf_irq``          pass    6,840    49        79 s
``sf_cfg``     ``regs_map``            pass    7,131    0         100 s
``sf_cfg``     ``regs_errors``         pass    3,178    0         44 s
``sf_cfg``     ``regs_live``           pass    2,918    0         35 s
``sf_cfg``     ``regs_reset``          pass    2,831    0         27 s
=============  ======================  ======  =======  ========  ========

No test fails on a netlist. ``regs_counters`` is left out of the default
list of ``sf_cfg`` because it took 1,585 s on the RTL at that load.

The default tests of ``sf_replay`` were run again at revision b2ba322 on the
netlist of ``make synth-replay`` at b7e56c9 (4,209 cells), which holds the
four-bit replay counts. The table below gives them, with their run times at
a load average of about 4. The ``sf_cfg`` tests were not run again on its
netlist of that revision.

=============  ======================  ======  =======  ========  ========
Unit           Test                    Result  Cycles   Replayed  Run time
=============  ======================  ======  =======  ========  ========
``sf_replay``  ``mt_miss10``           pass    4,674    75        3 s
``sf_replay``  ``mt_miss_flush``       pass    8,787    42        6 s
``sf_replay``  ``mem_harsh``           pass    1,989    273       1 s
=============  ======================  ======  =======  ========  ========

Building the simulator takes longer than the tests. With the ``sf_replay``
netlist, Verilator took 9 minutes and the C++ compile 48 minutes at that
load, and with the ``sf_cfg`` netlist 18 and 42 minutes, against 37 minutes
for the whole RTL simulator. The first build with ``sf_cfg`` was stopped by
the kernel when the machine ran out of memory, at 2.7 GB in Verilator.


12 Formal Proofs
================

``make formal`` runs SymbiYosys on the units at the sizes of the formal
build package (``rtl/pkg/sf_build_formal_pkg.sv``: two threads, two lanes,
four registers a file, eight queue entries). Each property is written as an
immediate assertion for the proof and again as a concurrent assertion in a
bound checker (``rtl/chk/sf_*_prop_chk.sv``), which runs in every unit and
top-level test. The input contract is assumed in the proof and asserted in
simulation. Each task has a wall-clock limit of 300 s, and a task that
reaches it fails the target as undecided. The table below gives each task
of ``make formal``, measured at a load average of about 40, and the four
tasks of the reorder buffer at about 20. The isolation, retire order and
reissue tasks were measured in one run of ``make -j3 formal`` at a load
average of about 20, a run of 6 min 23 s in all, on revision
08ca67b.

==================  ==================  ======================  =====
Task                Unit                Kind                    Time
==================  ==================  ======================  =====
freelist heads      ``sf_freelist``     bounded, depth 8        27 s
freelist counts     ``sf_freelist``     unbounded, heads        48 s
                                        assumed
freelist free       ``sf_freelist``     bounded, depth 8        22 s
freelist occ        ``sf_freelist``     unbounded               56 s
freelist cover      ``sf_freelist``     cover, depth 10         12 s
iq_pick prove       ``sf_iq_age``,      unbounded               39 s
                    ``sf_iq_pick``
iq_pick cover       same                cover                   14 s
cfg bmc             ``sf_cfg``          bounded, depth 14       52 s
cfg cover           ``sf_cfg``          cover                   22 s
replay_m29 prove    ``sf_replay``       unbounded               61 s
rob_m47 prove       ``sf_rob_segs``     unbounded               23 s
rob_m47 retire      ``sf_rob_retire``,  unbounded               15 s
                    ``sf_rob_recov``
rob_segs bmc        ``sf_rob_segs``     bounded, depth 12       46 s
rob_segs cover      ``sf_rob_segs``     cover, depth 12         2 s
rat_thread prove    ``sf_rat``          unbounded               11 s
rat_thread cover    same                cover, depth 6          5 s
ckpt_thread prove   ``sf_rat``,         unbounded               53 s
                    ``sf_ckpt``
ckpt_thread cover   same                cover, depth 8          71 s
rob_order bmc       ``sf_rob``          bounded, depth 10       107 s
rob_order cover     same                cover, depth 12         95 s
iq_reissue bmc      ``sf_iq``,          bounded, depth 8        164 s
                    ``sf_replay``
iq_reissue cover    same                cover, depth 8          73 s
==================  ==================  ======================  =====

The m29 task proves by induction from reset that the mutated ``sf_replay``
of mutant row m29 behaves exactly as the unchanged unit at the main sizes.
``eqy`` cannot show it, because its partitions start from arbitrary register
values and the mutant differs only in a reset value.

Mutant row m47 inverts the hold of the head offset in ``sf_rob_segs``. The
m47 prove task compares the mutated module with the unchanged one from
reset, and proves by induction that every output is equal, except the head
offset of a thread that holds no segment. It assumes that a branch kill
names a thread that holds a segment. This holds because a branch completes
only through its resolution, which is sent once (Interface Specification,
section 5.8), so a resolution that passes the live check names a branch that
has not retired. The ROB unit test checks the assumption in every cycle. Within ``sf_rob`` only retire
reads the head offset. The m47 retire task proves that two copies of
``sf_rob_retire`` and ``sf_rob_recov``, whose head offsets differ only for
threads without a segment, give the same outputs. Retire takes its kill bus
and block from free inputs there, which covers the values recovery gives it
in ``sf_rob``. Both tasks run at the formal sizes (four segments) in ``make
formal``, and at the sizes of the reduced build (two threads, four lanes,
eight segments) in ``make formal-full``, where they take 46 s and 287 s. At
the main sizes the segment numbers do not fill their six bits, and the
induction fails on states that name a segment past the last one.

The rob_segs tasks check the segment pool and lists of ``sf_rob_segs``
without the walker. The environment takes no more new segments than are
free, retires only written entries, and kills from the head. A shadow of the
segments that threads hold gives these properties:

* a segment is handed out only when no thread holds it, and never to two
  threads in one cycle;
* a segment is given back only by the thread that holds it, and only once;
* the pool holds no held segment and no segment twice;
* every segment is held, on its way back to the pool or in it, and the
  counts per thread plus the free count equal the pool size;
* the head and tail segments of a list are held by the list's thread, and
  both offsets are at most the segment size.

The cover task reaches an empty pool, a thread that gives back its last
segment and takes a new one, and a kill of a thread that spans two segments,
all within eight cycles. These properties have no bound checker of their
own. In simulation, ``sf_rob_chk`` asserts the segment totals and a pool
without repeats.

The rat_thread and ckpt_thread tasks prove that a recovery of one thread
changes nothing of another thread's alias table and checkpoints. Every input
of ``sf_rat`` is left free, and in the ckpt_thread task ``sf_rat`` forms the
snapshots that ``sf_ckpt`` stores, while kills, restore requests,
resolutions and undo writes stay free. The properties are these:

* an alias-table entry changes only under a rename of its own thread that
  its kill has not dropped, or in a cycle with an undo write, a restore or an
  init of its own thread;
* the register that a rename writes is in its thread's table in the next
  cycle, unless the thread itself recovers in the rename cycle;
* a checkpoint held by a thread without a kill, restore request or
  resolution of its own keeps its owner, branch and table, except for the
  snapshot of a branch of the same thread;
* a thread takes a checkpoint only with a request of its own, and its
  checkpoint count moves only with its own takes and the frees of its own
  events.

The rob_order task checks ``sf_rob`` at its ports. The configuration
unit's thread sequence (``sf_cfg_thread``) drives the thread state, flush
and release handshakes, with park, offline and drain requests left free, so
the proof runs through kills, walks, park and offline. The environment
numbers the dispatched ops of each thread consecutively and restarts the
numbering at ``kill_seq`` after a kill and at zero after an init, as the
Safi-SMT Engine Interface Specification, sections 3.7 and 5.3, give it. It
assumes the following:

* an op dispatches three cycles after a pick, which is made only for an
  active thread that is neither held nor killed, and a kill in the two
  cycles between drops it;
* dispatch takes no more than the tail room and the free segments offer,
  and keeps a thread's ops within half the sequence space;
* a writeback or resolution names an op dispatched in an earlier cycle that
  is neither killed, retired nor complete, and a branch completes only
  through its resolution.

Two writeback lanes and the branch lanes complete the ops, which are
arithmetic ops and branches without checkpoints. Interrupts and exceptions
are free. The checkers assert that each thread retires its sequence numbers
consecutively from the kill point or from zero after an init, that every
retired op is one that its own thread dispatched and has not lost to a kill,
with the destination, register, branch tag and kind it was dispatched with,
and that the segment, tail room and load and store counts of a thread that
has been idle and without an event of its own for four cycles do not move. The cover task reaches a retire
after a kill and after an init, a retire beside a kill of the other thread,
two threads retiring in one cycle, and an idle thread checked in a kill
cycle of the other.

The iq_reissue task holds ``sf_iq`` and ``sf_replay``, connected as in the
engine, with dispatch restricted to a port of the op's queue that executes
its class. Sources, wakeups, divider answers, load responses and kills are
free. A model of each queue entry follows its op from the pick. The op is
cancelled by a cancel of a shadow bit that its packet still carries, by the
replay of its own shadow bit as a load from two cycles after the pick, or by
a divider reject three cycles after the pick. The checker asserts that an
op in flight stays issued and is picked again only after a cancel, that a
cancelled op is re-armed, and that it stays in its entry until it is picked
again or killed.
The cover task reaches the reissue of a cancelled consumer and of a load
sent back by a bank conflict.

The rob_order and iq_reissue tasks are bounded, because the induction does
not close on the state of the whole unit. An induction of depth 4 of the
iq_reissue properties, tried with and without the assertion that an op in
flight stays issued, fails on states that no run reaches, and so does one
of depth 3 of the rob_order properties. The depths are the deepest that
finish inside the limit at a load average of about 30.

``make formal-full`` runs the unbounded proofs outside CI with a limit of
1,200 s. The heads proof passes alone in 1,139 s, and the proofs of the free
totals and of the counts without the heads assumption were undecided at the
limit on the banked free list.

13 Coverage
===========

Line and branch coverage is measured by Verilator on the RTL in rtl/units,
rtl/top and rtl/pkg, over the unit and top-level suites of both builds,
merged with ``verilator_coverage``. The testbench, checkers and interfaces
are left out (``dv/cov/sf_cov.vlt``), and only passing tests are counted.
``make regress`` builds its simulators with coverage, so the one test run
gives the report. Every exclusion is listed with its reason in
``dv/cov/exclusions.list``, and every shortfall that does not fail the
report is listed with its cause in ``dv/cov/known_shortfalls.list``.

The table below gives the figures of the coverage report of
``make regress`` at revision 77f1c4e, over both builds.

=================  ================  ==================  ========
Unit               Lines             Branches            Excluded
=================  ================  ==================  ========
``sf_busy``        103/108, 95.4%    89/90, 98.9%        0+0
``sf_cfg``         205/224, 91.5%    114/116, 98.3%      0+0
``sf_ckpt``        63/66, 95.5%      34/34, 100%         0+0
``sf_dispatch``    262/262, 100%     63/66, 95.5%        2+6
``sf_engine``      5/5, 100%         none                0+0
``sf_freelist``    114/114, 100%     26/26, 100%         0+0
``sf_iq``          363/374, 97.1%    102/104, 98.1%      29+24
``sf_rat``         239/239, 100%     57/58, 98.3%        0+0
``sf_replay``      47/47, 100%       32/34, 94.1%        0+0
``sf_rob``         737/737, 100%     232/232, 100%       0+0
``sf_thread_sel``  575/579, 99.3%    160/170, 94.1%      0+0
Overall            2,713/2,755,      909/930, 97.7%      31+30
                   98.5%
=================  ================  ==================  ========

The excluded lines and branches are constant functions that run only at
elaboration and one guard against a class code that dispatch never writes.
62 of the 63 cover points were hit. The other, a kill meeting a cancel in
the replay unit, is listed with its cause in the Safi-SMT Known Issues.
