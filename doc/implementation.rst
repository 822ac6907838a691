=========================================
Safi-SMT Engine Implementation Data Sheet
=========================================

1 Design
========

The engine is implemented in ASAP7 at one core clock of 400 MHz (2,500 ps).
Every array is built from flops, so synthesis maps the RTL to standard cells
only. Timing is closed unit by unit first, because the full design is too
large for the layout flow in one piece, and then checked on the whole engine
after synthesis.

Synthesis uses Yosys with the ``read_slang`` front end. It reads the packages,
interfaces and units of the main build file list, flattens the unit, maps the
flops onto the ASAP7 RVT sequential cells, and maps the logic with ``abc``
onto the RVT cells with a delay target of 2,500 ps. The small-drive, scan and
clock-gate cells are excluded, as in the platform configuration. OpenSTA
then times the netlist at the slow corner with ideal clocks and no wire
load.

A unit whose ports are interface modports is synthesized through a wrapper
(``syn/<unit>_syn_top.sv``) that instantiates the interfaces and exposes
every modport signal as a flat port, so that every port gets an I/O
constraint. The wrappers hold wiring only.

2 Constraints
=============

The table below gives the synthesis constraints (``syn/sf_unit.sdc``). Input
and output delays are a fraction of the period, so two units joined by a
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

The reset is false-pathed before placement because its net reaches every
control flop and is buffered only in the layout flow. Timing it on the
unbuffered netlist would report the fanout of that net, not the logic. The
layout constraints (``syn/orfs/constraint.sdc``) keep the same clock and
delays and time the reset as a data input.

The slow corner uses the ASAP7 RVT NLDM libraries at SS, 0.63 V and 100 C
(the platform's WC corner). The fast corner of the layout flow uses FF,
0.77 V and 25 C.

3 Make Targets
==============

The targets below run outside CI. Each writes its outputs under
``build/syn/<unit>/`` or ``build/pnr/<unit>/``.

================================  ==========================================
Target                            Result
================================  ==========================================
``make synth-unit UNIT=<module>`` One unit alone, report in ``report.txt``
``make synth-thread_sel``         Same for ``sf_thread_sel``
``make synth-rat``                Same for ``sf_rat``
``make synth-iq``                 Same for ``sf_iq``, with the loop slack
``make synth``                    The whole engine, main build
``make pnr UNIT=<module>``        Layout flow for one unit
================================  ==========================================

Each report gives the cell and flop counts, the worst setup and hold slack,
the worst setup slack of the in-to-reg, reg-to-out, reg-to-reg and in-to-out
paths with their end points, and the worst path in full. For ``sf_iq`` it
also gives the worst setup slack of the wakeup-select loop, which is the
worst flop-to-flop path that ends at the ready flop of a queued source
(``u_src.ready_q``). The grant of an ALU picker reaches that flop through the
producer-entry record, so the loop ends there.

4 Results
=========

The table below gives every figure measured so far, at 2,500 ps and the slow
corner. Slack is the worst setup slack over all path groups, and the next
three columns split it by group. A negative figure misses 400 MHz.

=================  ==========  ==========  ==========  ==========  =========  ==========================
Unit               Worst (ps)  In-to-reg   Reg-to-out  Reg-to-reg  Cells      Target
=================  ==========  ==========  ==========  ==========  =========  ==========================
``sf_thread_sel``  -570.3      -467.7      1,447.3     -570.3      84,031     ``make synth-thread_sel``
``sf_rat``         -633.2      121.7       -69.0       691.6       103,581    ``make synth-rat``
``sf_ckpt``        -209.0      -209.0      1,641.6     442.4       116,581    ``make synth-unit``
``sf_cfg``         601.8       601.8       1,446.4     1,118.9     26,566     ``make synth-unit``
=================  ==========  ==========  ==========  ==========  =========  ==========================

The worst path of ``sf_rat`` is a feedthrough from ``kill_seq`` to
``ckpt_snap_map`` (-633.2 ps against the 1,000 ps that the I/O delays leave
it). Its reg-to-out path ends on the same port.

The worst path of ``sf_thread_sel`` runs from the TS group register
(``ts_valid_q``) to the head sequence number of a staging buffer
(``g_stage[2].u_stage.head_seq_q``) through about 60 cells. Its worst
in-to-reg path starts at the allowance input.

The worst path of ``sf_ckpt`` runs from ``kill_seq`` to the occupancy
counters (``occ_q``).

No figure has been measured for ``sf_iq``, so the closure of the
wakeup-select loop at 400 MHz is not yet shown. Its ASAP7 mapping step had
not finished after more than an hour on the shared machine.

5 Not Run
=========

The items below were not measured, or were measured on an earlier revision.

* ``make synth`` on the whole engine was not run, because a single unit
  (``sf_iq``) alone takes more than an hour on the shared machine.
* ``make pnr`` was not run on any unit. The smallest unit synthesized so far
  (``sf_cfg``, 26,566 cells) is expected to take about an hour to route,
  which is past the time allowed for one run.
* ``make synth-iq`` was started but its ASAP7 mapping had not finished
  after more than an hour, so ``sf_iq`` and its wakeup-select loop have no
  figure.
* ``make synth-iq_loop`` synthesizes one integer queue alone with its own
  grants fed back through the producer-entry records (wrapper
  ``syn/sf_iq_loop_syn_top.sv``), so that the loop is a flop-to-flop path
  inside it. Its mapping had not finished after about an hour either.
* ``sf_freelist``, ``sf_dispatch``, ``sf_rob``, ``sf_busy`` and ``sf_replay``
  have not been synthesized alone.
* The ``sf_thread_sel`` and ``sf_ckpt`` figures were taken with an earlier
  revision of ``syn/sf_synth.tcl`` that ran the generic ``abc`` pass of
  ``synth`` before the ASAP7 mapping. The final mapping step was the same.
  The ``sf_ckpt`` figure is also from an earlier revision of its RTL.
* Hold slack is reported with ideal clocks before placement, so it is not a
  sign-off figure.
