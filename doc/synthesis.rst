.. ============================================================================
.. synthesis.rst : synthesis and timing of the default build
.. ============================================================================

=========================
Tackle-IRS Synthesis
=========================

1. Design
=========

The default build (``rtl/tk_irs.f``, top ``tk_irs_top``, ``NUM_ENGINES = 3``)
is synthesized for the ASAP7 RVT cells at the slow corner (SS, 0.63 V,
100 C) by ``make synth``. The units stay as modules, each timed in place with
the whole design, so that cells and area can be given per top-level
instance. Every figure in Sections 2 to 4 was printed by ``make synth`` on
the design named in Section 2, and the reports are kept in ``build/synth/``.

The default build holds 13 SRAM macros behind ``tk_ram_1p``, five
``fakeram7_256x256``, two ``fakeram7_256x32`` and six ``fakeram_256x128``.
They are black boxes timed by their Liberty models, and are listed by unit in
the next table.

=====================  ====================  =====  ==========================================
Unit                   Macro                 Count  Contents
=====================  ====================  =====  ==========================================
``u_frame_store``      ``fakeram7_256x256``  2      frame data
``u_frame_store``      ``fakeram7_256x32``   2      erasure flags
``u_ctx_store``        ``fakeram7_256x256``  2      syndromes and modified syndromes, erased
                                                    columns and trial words
``u_frame_tracker``    ``fakeram7_256x256``  1      located columns of each slot
``u_ingress``          ``fakeram_256x128``   2      delay buffer beat data
``u_ingress``          ``fakeram_256x128``   2      delay buffer REL
generator table        ``fakeram_256x128``   2      low and high words of the generators
=====================  ====================  =====  ==========================================

1.1 Constraints
---------------

The constraints are in ``syn/constraints.sdc`` and are listed in the next
table. The asynchronous reset ``rst_ni`` carries no delay, because it reaches
only the reset synchronizer.

==============================  ==========================================
Constraint                      Value
==============================  ==========================================
clock ``clk_i``                 2,353 ps (425 MHz)
clock uncertainty               50 ps setup, 10 ps hold
clock transition                20 ps, ideal clock
input delay, data ports         700 ps maximum, 50 ps minimum
output delay, data ports        700 ps maximum, -50 ps minimum
input drive                     ``BUFx2_ASAP7_75t_R``
output load                     4 fF
cells not used                  ``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``
==============================  ==========================================

2. Results
==========

The totals of the run are listed in the next table. Cell counts include the
eight macros. Slack is timed on the netlist with an ideal clock, wires
estimated by fan-out and no buffering of high-fan-out nets, which the layout
will add. Earlier runs missed the clock by 333 ps at the ingress inputs, by
62 ps on the engine load and, once the erasure front end, the errata
evaluator and the encoder were in, by up to 263 ps in the encoder planner,
86 to 267 ps in the syndrome and erasure unit and 13 to 183 ps in the
evaluator. With the store ring and 16 slots in, the evaluator's split stage
missed by 36.6 ps and the encoder's length check by 28.8 ps, neither of them
changed by that work. The split stage now selects a mask of erased entries
set when the frame arrives instead of comparing the erasure count, and the
encoder sums the row dimensions as a tree. After the review changes the
egress packer's erasure count missed by 11.3 ps and then the ingress lane
positions by 6.0 to 76.0 ps, and then the packer's beat decision by
14.6 ps. The packer now registers the row and padding of every lane for the
coming beat and the room left by each compacted beat, and the ingress looks
up a starting frame's profile with the accepted beat, a clock ahead of its
use. Once every egress register was a state bit, the packer's fill decision
(from ``u_pack.carry_count_q``) missed by 29.0 ps at the write enables of
its output FIFO ``u_pack.out_mem_q`` on 101 endpoints, and the packer now
writes the entries held free by the beat's credits on every merge beat and
moves only the write pointer on the decision. Each of these paths was
pipelined, moved to registered operands or taken off the write enables, and
the figures below are from the run on the RTL of release 1.0 with the egress
register changes.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           946,189
registers                       119,355
total area                      143,573.1 um²
worst negative slack (WNS)      0 ps (worst slack +61.7 ps)
total negative slack (TNS)      0 ps
failing endpoints               none
slack by the layout estimate    +5.9 ps
run time, memory                190 s of CPU, 2.3 GB
==============================  ==========================================

The layout estimate counts a clock tree and buffers at the ports. Its
latest path runs in the synthesis engine (``disc_q[7]`` to
``aux_q[1][860]``, +5.9 ps), followed by the encoder's lookahead LFSR
(``u_lfsr.state_q`` to ``u_lfsr.state_q``, +6.6 ps).

2.1 Worst path by unit
----------------------

The worst path that ends in each unit is listed in the next table. Depth
counts the cells between the start and the end flop or port.

==========================  ==========  =====  ================================================================
Unit                        Slack (ps)  Depth  Start, end
==========================  ==========  =====  ================================================================
``u_error_eval``            +61.7       26     ``u_locator.build_state_q[0]``, ``u_locator.item_q[160]``
encoder                     +70.7       23     ``u_lfsr.state_q[503]``, ``u_lfsr.state_q[874]``
``u_syndrome``              +74.4       25     ``s1_log_q[5][0]``, ``s2_slot_q[6][2][3]``
``u_egress``                +146.2      26     ``u_pack.win_row_q[1]``, ``u_pack.fixed_count_q[3]``
``u_root_search``           +169.9      27     ``job_q[46]``, ``count_q[8]``
engines (each)              +183.3      22     ``disc_q[0]``, ``aux_q[0][1979]``
``u_stats``                 +362.0      31     ``count_q[224]``, ``count_q[229]``
``u_ingress``               +414.8      23     ``in_frame_q``, ``pos_q[43]``
``u_regs``                  +421.3      10     ``apb_penable_i``, ``rdata_q[31]``
``u_frame_tracker``         +427.4      20     ``u_syndrome/drain_row_q[1]``, ``u_job_queue.count_q[4]``
top level                   +429.4      14     ``u_intake.frame_prof_q[1]``, ``enc_in_tready_o``
``u_ctx_store``             +791.4      13     ``u_syndrome/drain_row_q[1]``, ``wdata_q[54]``
``u_frame_store``           +860.4      23     ``u_ingress/entry_q[7]``, ``claim_q[10]``
generator table             +1,363.2    7      ``u_regs/u_gen_expand.state_q[0]``, macro ``addr_in[7]``
``u_reset_sync``            +2,164.0    1      ``sync_q[0]``, ``sync_q[1]``
==========================  ==========  =====  ================================================================

2.2 Cells and area by unit
--------------------------

The cells and area of each unit are listed in the next table. The engine row
is one of three identical instances, and the total also counts the two
inverters of the top level.

==========================  =========  ============  ======
Unit                        Cells      Area (um²)    Macros
==========================  =========  ============  ======
encoder                     267,783    36,254.1      0
``u_syndrome``              175,160    23,300.0      0
``u_error_eval``            161,777    20,440.5      0
``u_egress``                94,896     13,585.1      0
``u_frame_store``           5,549      7,014.7       4
``u_synth_engine`` (each)   48,084     6,978.4       0
``u_ctx_store``             2,228      5,799.1       2
``u_frame_tracker``         36,088     5,319.1       0
``u_root_search``           26,195     3,592.4       0
generator table             30         2,754.8       2
``u_regs``                  15,775     2,224.9       0
``u_stats``                 11,337     1,603.5       0
``u_ingress``               5,112      748.6         0
``u_reset_sync``            5          0.9           0
**total**                   946,189    143,573.1     8
==========================  =========  ============  ======

The encoder is the largest unit. Its 16 lanes of lookahead multipliers for
32 coefficients (512 general multipliers) and the double-buffered lookahead
vectors take most of it.

2.3 Macros
----------

The macros of the netlist are listed in the next table.

====================  =====  ======================================
Macro                 Count  Instance
====================  =====  ======================================
``fakeram7_256x256``  2      ``u_frame_store`` (data)
``fakeram7_256x32``   2      ``u_frame_store`` (erasure flags)
``fakeram7_256x256``  2      ``u_ctx_store`` (syndromes and modified
                             syndromes, erased columns)
``fakeram_256x128``   2      generator table (low and high words)
====================  =====  ======================================

Arrays of up to 4,096 bits are built from flops, and their registers are
counted in Section 2.4.

2.4 Registers by unit
---------------------

The registers of each unit are listed in the next table. The counts are the
flop cells of each module in the cell report (``build/synth/cells.rpt``),
and the groups are the flops of the netlist (``build/synth/synth.v``)
grouped by register name. The arrays that synthesis infers as memories are
listed with their ports in the memory report (``build/synth/memories.rpt``).
Some arrays, such as the encoder's lookahead vectors (a packed array) and
the tracker's descriptor table, are built as plain registers and are found
in the netlist only. The engine row is one of three identical instances, and
the counts add up to the 119,355 registers of Section 2.

==========================  =========  ===========================================================
Unit                        Registers  Largest groups (bits)
==========================  =========  ===========================================================
encoder                     22,957     ``u_lookahead.vectors_q`` 10,752, ``u_lfsr.s1_vectors_q``
                                       4,096, ``u_lfsr.state_q`` 2,048, ``u_out_fifo.mem_q`` 1,064
``u_syndrome``              18,405     ``u_capture.list_q`` 4,096, ``acc_q`` 4,096, ``queue_q``
                                       2,736, ``u_erasure.job_columns_q`` 2,048,
                                       ``u_erasure.job_syndromes_q`` 2,048
``u_egress``                17,891     ``held_start_q`` 4,445, ``buffer_q`` 3,456,
                                       ``u_pack.list_fix_q`` 2,304,
                                       ``u_pack.u_erasure.values_q`` 2,048
``u_error_eval``            14,190     ``u_values.fixes_q`` 2,304, ``u_values.erasure_values_q``
                                       2,048, ``u_locator.frame_q`` 1,418, ``u_locator.fifo_q``
                                       1,024
``u_synth_engine`` (each)   9,575      ``aux_q`` 4,096, ``window_q`` 4,096, ``lambda_q`` 512
``u_frame_tracker``         9,124      ``lambda_table_q`` 4,096, ``desc_table_q`` 2,880,
                                       ``u_job_queue.mem_q`` 896
``u_regs``                  2,059      ``profiles_q`` 1,360, ``u_gen_expand.poly_q`` 256
``u_stats``                 1,885      ``count_q`` 1,728
``u_frame_store``           1,447      ``base_q`` 320, ``word_data_q`` 256, ``buffer_data_q`` 256
``u_root_search``           1,349      ``job_q`` 453, ``chien_q`` 264, ``cols_q`` 256
``u_ingress``               920        ``pos_q`` 192, ``lane_q`` 192, ``stage_q`` 149
``u_ctx_store``             400        ``wdata_q`` 256, ``modified_q`` 128
generator table             1          response valid
``u_reset_sync``            2          ``sync_q`` 2
**total**                   119,355
==========================  =========  ===========================================================

The one array over 4,096 bits held in flops is the encoder's
``u_lookahead.vectors_q`` (two buffers of 21 lookahead vectors). It stays in
flops because all 16 lanes of the LFSR read a vector of the active buffer on
every clock, which a single-port macro behind ``tk_ram_1p`` cannot serve.
``held_start_q`` of the egress is a single register (the verdict held for the
next frame) rather than an array, and every other array is at or below
4,096 bits.

2.5 Decode slot count
---------------------

A trial of 32 decode slots (``SLOTS``) was synthesized by ``make synth`` on
a scratch copy of the design, to price the slot count against the ingress
stall of a deep frame followed by many shallow ones (Tackle-IRS
Architecture, Section 6). For the trial the context store took a third
``fakeram7_256x256``, one per region. The tracker's Lambda table (8,192
bits) and the syndrome unit's frame queue (5,504 bits), which pass the
memory limit of synthesis at 32 slots, were split into two flop arrays
each. The two runs are compared in the next table.

==============================  ===============  ===============
Figure                          16 slots         32 slots
==============================  ===============  ===============
cells                           943,848          1,002,161
registers                       118,409          130,897
total area                      142,904.3 um²    153,409.0 um²
worst slack                     +91.3 ps         +19.2 ps
``u_frame_tracker`` area        5,344.2 um²      10,271.3 um²
``u_ctx_store`` area            5,797.8 um²      8,682.0 um²
``u_syndrome`` area             23,233.3 um²     25,322.4 um²
==============================  ===============  ===============

The 32 slots cost 10,504.6 um² (7.4%) and 58,313 cells (6.2%), over the 5%
of the block's area allowed for them, so the design keeps 16 slots. A
32-slot design would also have to put the two split arrays and the tracker's
descriptor table (5,760 bits) behind ``tk_ram_1p``, because arrays over
4,096 bits are macros unless they are read in parallel on every clock.

3. Findings of the run
======================

No latch, combinational loop or multiply driven net was reported, and every
macro name resolved to its Liberty cell. The run reported no warning, and
its log and reports give the following.

- The read past the end of ``buffer_q`` in ``rtl/tk_egress.sv``, which
  the previous run reported, is gone. The 24-entry buffer is now kept in
  three blocks of 8 entries, read with the low pointer bits and chosen by
  the high ones, and the memory report lists it as three words of 1,152
  bits. Assertions still check that every read and write index stays below
  24 and that both pointers wrap from 23 to 0.
- 3,130 register bits are constant in the netlist, such as
  ``sort_flag_q[100]`` of the syndrome unit's erasure capture, and a
  constant register that no reset sets is taken to power up at its
  constant. The log names no other bit, so the units that hold them are
  not known.
- 9,345 nets exceed the slew limit and 241 the capacitance limit before
  buffering. The worst is the synchronized reset, which fans out to every
  unit and is buffered during layout.
- The synthesis netlist itself was not proved against the RTL. The routed
  netlists of the units were, as Section 6 describes.

4. Timing
=========

The RTL of release 1.0 (Section 2) met 425 MHz at the slow corner after
synthesis, with +61.7 ps of worst slack and no failing endpoint, and the
layout estimate met it with +5.9 ps. No timing exception is used and the
clock was not relaxed. Margins of unchanged paths move between runs after
changes elsewhere in the design, because the whole netlist is optimized
again. In this run only the egress
changed, yet ``u_regs`` lost 252 ps, the encoder 166 ps and the evaluator
88 ps, and the ingress gained 208 ps. A path under about +250 ps is
therefore one to watch: the evaluator's locator stage, the encoder's
lookahead LFSR, the syndrome unit's slot stage, the egress packer's count,
the root search count and the synthesis engine, which with the LFSR sets
the layout estimate.

5. Layout
=========

``make pnr`` synthesizes the default build as in Section 1 and lays the
netlist out with the stock OpenROAD-flow-scripts flow of ``$FLOW_HOME`` on
the ASAP7 platform. The settings are in ``syn/pnr/config.mk`` and the
constraints in ``syn/pnr/constraints.sdc``. The tool commands are kept in
``tools/pnr.mk``. Each layout runs in ``build/pnr/<module>/``, and
``syn/pnr/check_layout.py`` reads its reports at the end (``make
pnr-check`` reads them again). ``make equivalence`` then proves the routed
netlists, as Section 6 describes.

5.1 Units
---------

The block is laid out unit by unit. Every module that synthesis keeps
(``SYNTH_KEEP`` in ``tools/synth.mk``) is taken from the hierarchical
netlist ``build/synth/synth.v`` and laid out on its own with the same
config and SDC, so the three synthesis engines share the layout of
``tk_synth_engine``. A layout of the whole block (``PNR_MODE=whole``) was
started first with four cores. Its floorplan took 3.6 minutes, macro
placement 1.8 and the first placement without pins 1.3, so global
placement only began after about 7 minutes, at 3.1 GB. That is longer than a
whole flow of 150,000 cells takes on this machine, which put the 944,000
cells well past an hour, and the run was stopped in global placement.

Laying out the units leaves three things unchecked, as listed below.

- Paths between units are timed against the port budgets of the SDC
  (700 ps of each period outside the unit), not against each other.
- The two cells of ``tk_irs_top`` itself, outside the units, get no
  layout.
- The units are not placed beside each other, so wires between them and
  the top-level clock tree are not built.

5.2 Settings
------------

The settings that differ from the platform defaults are listed in the next
table.

==============================  ==============================================
Setting                         Value
==============================  ==============================================
corners                         ``WC`` (SS, 0.63 V, 100 C) and ``BC``
                                (FF, 0.77 V, 25 C), setup and hold at both
macro views                     ``fakeram7_256x256``, ``fakeram7_256x32``,
                                ``fakeram_256x128`` (LEF and Liberty)
macro halo                      2 um by 2 um
core utilization                50 %, 25 % for the units with macros
placement density               0.60, 0.45 for the units with macros
``tk_reset_sync`` die           30 um by 30 um, set directly
pins                            every track of M4 and M6 (horizontal),
                                M5 and M7 (vertical)
hold repair margin              10 ps (``HOLD_SLACK_MARGIN``)
IR drop analysis                left out
==============================  ==============================================

The macro Liberty files have one corner only (typical, 0.7 V), so their
timing is the same at ``WC`` and ``BC``. The units with macros get a lower
utilization, so that the 84 um tall macros fit inside the core.

5.3 Constraints
---------------

``syn/pnr/constraints.sdc`` holds the clock and port budgets of Section 1.1
with one change. The reset input ``rst_ni`` also gets the input budget
(700 ps maximum, 50 ps minimum), so that every port but the clock has
separate minimum and maximum delays. Before placement only the data pins
are timed. The floorplan step turns recovery and removal checks off
(``syn/pnr/floorplan_timing.tcl``), because the synchronized reset is one
unbuffered net to every register until placement buffers it. From
placement on, the reset is timed like the data. No timing exception is
used.

5.4 Results
-----------

A layout passes when every net with two or more pins has a wire, the
router reports no DRC violation, and no setup or hold slack is negative at
either corner. ``check_layout.py`` fails a layout whose reports, sections
or lines are missing or cannot be read. The figures of each layout, as
printed by ``make pnr`` (for ``tk_egress``, by ``make pnr-tk_egress`` and
``check_layout.py``), are listed in the next table. Cells include the
buffers, tap and fill cells of the layout, area is the area of all cells,
and time is the sum of the flow's steps.

====================  =======  ==========  ======  =============  ============  ===  ==================  ==========  ======
Layout                Cells    Area (um²)  Macros  Setup WC (ps)  Hold BC (ps)  DRC  Routed nets         Time (min)  Result
====================  =======  ==========  ======  =============  ============  ===  ==================  ==========  ======
``tk_encoder``        651,486  40,491.5    0       +38.6          +20.6         0    316,522 of 316,522  19.4        PASS
``tk_syndrome``       408,812  25,222.5    0       +68.1          +20.4         0    198,153 of 198,153  5.6         PASS
``tk_error_eval``     373,663  22,962.5    0       +728.2         +12.1         0    191,923 of 191,923  16.7        PASS
``tk_egress``         235,798  20,031.5    0       +488.4         +23.4         0    170,338 of 170,338  4.4         PASS
``tk_synth_engine``   115,136  7,624.1     0       +714.7         +24.8         0    55,656 of 55,656    3.8         PASS
``tk_frame_tracker``  90,158   6,371.5     0       +767.0         +16.5         0    48,367 of 48,367    2.6         PASS
``tk_root_search``    65,040   4,199.9     0       +615.9         +22.2         0    35,427 of 35,427    3.1         PASS
``tk_regs``           39,628   2,537.2     0       +683.6         +25.4         0    19,548 of 19,548    1.2         PASS
``tk_stats``          25,899   1,691.4     0       +844.8         +41.1         0    12,291 of 12,291    0.8         PASS
``tk_frame_store``    81,095   7,404.7     4       +499.7         +13.5         0    8,569 of 8,569      0.5         PASS
``tk_ingress``        14,368   959.3       0       +594.5         +19.1         0    9,496 of 9,496      0.4         PASS
``tk_ctx_store``      62,299   6,076.0     2       +822.8         +6.6          0    4,367 of 4,367      0.3         PASS
``tk_gen_table``      27,267   2,916.2     2       +820.7         +20.7         0    1,273 of 1,273      0.3         PASS
``tk_reset_sync``     1,950    6.3         0       +1442.8        +10.9         0    12 of 12            0.2         PASS
====================  =======  ==========  ======  =============  ============  ===  ==================  ==========  ======

The ``tk_egress`` row is of the netlist of Section 2, the RTL of release
1.0 with the egress register changes, laid out on its own by ``make
pnr-tk_egress`` in 4.4 minutes of the flow's steps. The other 13 rows are of the run of
``make pnr`` before it, on the netlist of the release RTL before those
changes (953,872 cells), whose units have the same RTL as in Section 2.
Those 13 layouts ran two at a time with two cores each, from 02:22 to 02:59
on the eight-core build machine, which other jobs kept at a load of 9 to
18, so ``make pnr`` took 38 minutes with synthesis. Every layout was made
with ``HOLD_SLACK_MARGIN = 10``.

The first layout of ``tk_egress`` on this RTL failed on hold, with
-80.5 ps at ``BC`` and -151.5 ps at ``WC``. The worst hold path ran from the
input port ``verdict_i[837]``, which carries the 50 ps minimum input delay,
to ``held_start_q[722]``, whose clock arrives after about 245 ps. The verdict
hold register loads about 4,400 bits straight from that port, so 13,396
endpoints missed hold after clock tree synthesis, and hold repair stopped at
its limit on inserted buffers, a share of the instance count that the
smaller netlist had lowered below what the previous layout (249,108 cells,
+20.8 ps) had used. ``syn/pnr/config.mk`` now gives ``tk_egress`` a second
hold repair after the clock tree with a limit of 40% of the instances
(``syn/pnr/hold_repair.tcl``), and the layout of the table passes with
+23.4 ps at ``BC`` and +63.3 ps at ``WC``. Constraints and budgets are
unchanged, and no other unit uses the setting. Among all layouts, the
thinnest hold slack is that of ``tk_ctx_store`` (+6.6 ps at ``BC``).

The worst setup endpoints of each layout are listed in
``reports/asap7/<module>/base/6_worst_setup.rpt`` and the worst path in
``6_finish.rpt``.

The thinnest setup paths of the layouts end in the encoder intake
(``u_intake.frame_prof_q``, +38.6 ps, and ``enc_in_tready_o`` against its
port budget, +42.7 ps) and in the syndrome unit (``s1_exponent_q``,
+68.1 ps). No RTL was changed for the layout.

6. Equivalence
==============

``make equivalence`` proves each routed netlist (``6_final.v`` of its layout)
equal to the RTL of the same module. The reference is elaborated from the
sources of the default build with the parameters that ``tk_irs_top`` gives
the unit (``NUM_ENGINES = 3`` for ``tk_regs`` and ``tk_frame_tracker``), and
the SRAM macros are black boxes compared at their pins. Registers may be
merged, copied or moved. Each power-up state of the routed netlist must act
as some power-up state of the RTL (mode ``replace``), from a reset held for
two clocks, after which registers that no reset sets may hold any value, so
the proofs cover the reset sequence but not the values of unreset registers
before their first load, which rest on the simulations (Section 7.2). Only a
proof counts as a pass, and a difference, an open result or a run past its
one-hour budget fails. The results are listed in the next table, with the
time of each proof. The proofs ran on two threads, four at a time, except
that of ``tk_egress``, which ran alone on four threads.

====================  =======  ==========  ========
Layout                Exit     Result      Time (s)
====================  =======  ==========  ========
``tk_encoder``        0        equivalent  208
``tk_syndrome``       0        equivalent  132
``tk_error_eval``     0        equivalent  475
``tk_egress``         0        equivalent  20
``tk_synth_engine``   0        equivalent  14
``tk_frame_tracker``  0        equivalent  12
``tk_root_search``    0        equivalent  35
``tk_regs``           0        equivalent  16
``tk_stats``          0        equivalent  10
``tk_frame_store``    0        equivalent  4
``tk_ingress``        0        equivalent  6
``tk_ctx_store``      0        equivalent  2
``tk_gen_table``      0        equivalent  2
``tk_reset_sync``     0        equivalent  1
====================  =======  ==========  ========

All 14 routed netlists are proved equal to their RTL. The ``tk_egress`` row
was measured by ``make equivalence-tk_egress`` on the routed netlist of
Section 5.4, with the egress register changes, and the other 13 rows on the
layouts of the release RTL before them.

The first two checks of ``tk_egress``, on the RTL before the register
changes, ended with no answer after 2,972 s and, with the reset held for
eight clocks, after 2,732 s. Both found no partner for 504 registers of the
RTL, most of them registers without a reset that were constants or copies
only by their loads (the packer's ``same_row_q``, the reserved fields of
the stored status words and position and rank bits beyond a lane's need),
which the RTL no longer has.

7. Gate-Level Simulation
========================

The netlist of Section 2 (946,189 cells with the eight macros, units kept
as modules) is simulated
with the ASAP7 RVT cell models of the PDK platform and with the project's
own models of the three fakeram macros (``rtl/macros/``). Path delays and
timing checks are off, so the runs check function and reset, not timing.
Both runs are made outside CI, and the simulator commands are kept in
``tools/gls.mk``.

7.1 Top-level test
------------------

``make gls`` builds the C++ testbench of ``dv/tb`` around the netlist and
runs ``store_wrap``, one of the top-level tests of the RTL (``GLS_TEST``
selects another). Its 640 frames use 15 profiles of every depth, every
other one with erasures on, and include short, long and profile-error frames, with
gaps at the ingress and random stalls on the data and status outputs. The
expected values come from the reference model, as in the RTL runs, and the
registers start from random values. The netlist has neither the locator job
that the testbench probes nor ``tb_layout_pkg``, so the binding is compiled
with ``TB_NO_PROBE`` and the locator checks are left out. Every other check
of the scoreboard and the monitors runs.

The build of the netlist with the testbench took 213 s of wall time with
three compile jobs and 5.8 GB at its peak, and is made once per netlist.
Each run took 3.6 GB, of which loading the model takes about 8 s. The runs
are listed in the next table, each with seed 1. Only ``store_wrap`` is run
by ``make gls``, and the others were run with ``GLS_TEST``. The table is
from the netlist of 943,848 cells before the review changes of the store,
encoder, egress packer and ingress. On the netlist of Section 2,
``store_wrap`` was run again and passed with the same outcome counts in
45,452 cycles (103 s), and the other tests of the table were not run
again.

================  ===========================================  =======  =========  ======
Test              Frames by outcome                            Cycles   Wall time  Result
================  ===========================================  =======  =========  ======
``store_wrap``    640: 8 clean, 243 corrected, 196 failed,     45,452   152 s      pass
                  59 short, 76 long, 58 profile error
``outcomes``      36: 6 of each of the six outcomes            998      11 s       pass
``random``        300: 70 clean, 164 corrected, 47 failed,     19,933   68 s       pass
                  10 short, 9 long
``backpressure``  92: 8 clean, 80 corrected, 4 failed          77,898   221 s      pass
``policy``        60: 2 clean, 6 corrected, 52 failed          2,951    23 s       pass
``enc_codeword``  64 encoder frames on 16 profiles             3,441    21 s       pass
``enc_loopback``  60 encoder frames through the decoder        4,927    25 s       pass
================  ===========================================  =======  =========  ======

The netlist runs at 330 to 370 cycles per second against about 600 to 1,900
for the RTL, and every test gives the same frame counts and outcomes as on
the RTL.

7.2 Reset from X
----------------

``make reset-x`` runs ``dv/gls/tk_reset_x_tb.sv`` on the netlist in four
states, so every register and macro word starts unknown. ``rst_ni`` is
asserted before the first clock edge and held for 8 clocks, released between
edges, and the block is then left idle for 200 clocks with both egress
readies high, followed by one register read. The checks are listed below.

- Every control output (each ``tvalid``, ``tready`` and ``tlast``,
  ``apb_pready_o``, ``apb_pslverr_o`` and ``irq_o``) is known at every clock.
- In reset, the ready outputs, the ``tvalid`` outputs and ``irq_o`` are low.
- After reset, with no input, the ``tvalid`` outputs, ``irq_o`` and
  ``apb_pslverr_o`` stay low, both ingress readies rise, and the read
  completes with ``apb_pready_o`` high and known read data.

``make reset-x-rtl`` runs the same bench on the RTL. The results are listed
in the next table.

=======  =====================  =========  ======  ==========================================
Run      Clocks                 Wall time  Memory  Result
=======  =====================  =========  ======  ==========================================
netlist  8 in reset, 203 after  3 s        1.4 GB  pass
RTL      8 in reset, 203 after  2 s        0.1 GB  pass
=======  =====================  =========  ======  ==========================================

The wall times include the simulator's compile. Every control output is
known from the assertion of reset on and holds the values above, and both
ingress readies rise on the third clock after the release. The first run
of this bench found ``dec_out_tlast_o`` and ``enc_out_tlast_o`` unknown at
every clock, in the netlist and in the RTL alike, because both are read from
output storage that is not reset (the ``last`` field of ``out_mem_q`` in
``tk_egress_pack`` and the output FIFO of ``tk_encoder``). Both outputs are
now qualified by their ``tvalid``, and assertions check that they are
known outside reset.

7.3 Not run
-----------

No delay annotation or timing check was run, and no routed netlist has been
simulated. The locator checks of the testbench, which need the internal
probes, the top-level tests not in the table (the erasure, generator,
statistics and reset tests among them) and the three option builds were not
run on the netlist.

8. Header Frames
================

8.1 Synthesis
-------------

Sections 2 to 7 give the RTL of release 1.0. Release 1.1 (``BUILD.VERSION``
0x0101) adds the header decoder and the delay buffer to the ingress, whose
beat data sit in two ``fakeram_256x128`` macros, changes the egress, the
encoder, the register and statistics units, the syndrome unit and the error
evaluator, and replaces the root search by one that scans only the column
groups of the frame and holds two jobs. Its synthesis by ``make synth`` is
summarized in the next table.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           1,090,549
registers                       130,873
total area                      165,245.4 um²
macros                          10
worst negative slack (WNS)      0 ps (worst slack +67.2 ps)
total negative slack (TNS)      0 ps
slack by the layout estimate    +9 ps
==============================  ==========================================

The worst path of this run is in the error evaluator (``u_locator``, depth
19), and the ingress has +118.1 ps. The results of the tool vary between
runs by more than the margins of this section, also for a unit whose RTL did
not change. The ingress of the first header tree gave +18.4 ps in one run
and -60.8 ps in the next, after a change to the root search alone, and the
root search gave +83.6 ps and +17.4 ps for RTL that differed only in an
assertion. The worst paths were therefore shortened in the RTL rather than
run again. The delay buffer builds the next lane positions and the lane
outputs of a running frame apart from those of a starting frame and selects
them by the head entry, steps its counts by selection, and loads its frame
registers without the pop in their paths. The root search compares the
columns of a group with N one stage ahead of its root count, and the encoder
intake kills a vector tag in the clock after its generator entry changes, so
the generator banks are off its admission path. The runs of the RTL along
the way are listed in the next table.

==============================================  ===========  =================================
RTL                                             Worst slack  Worst path
==============================================  ===========  =================================
first header tree                               +18.4 ps     delay buffer, lane positions
root search of column groups                    -60.8 ps     delay buffer, lane positions
delay buffer positions and counts               +58.6 ps     delay buffer, lane positions
encoder header beats ahead of admission         +23.3 ps     delay buffer, lane outputs
delay buffer lane outputs                       +17.4 ps     root search, root count
root search masks a stage ahead                 +75.0 ps     delay buffer, lane outputs
encoder tags killed a clock later (release)     +67.2 ps     error evaluator
==============================================  ===========  =================================

8.2 Layout and Equivalence
--------------------------

Every unit whose RTL changed was laid out alone by ``make pnr-<unit>`` with
the settings of Section 5 and checked by ``make equivalence-<unit>``. The
ingress and the root search were laid out from the run with +75.0 ps, whose
RTL of both units is that of the release, and the encoder from the release
run. The egress, the syndrome unit, the error evaluator and the register
and statistics units were laid out from the run of the first header tree,
and their RTL has not changed since. The results are listed in the next
table in the columns of Sections 5.4 and 6.

====================  =======  ==========  ======  =============  ============  ===  ==================  ======  ===========
Layout                Cells    Area (um²)  Macros  Setup WC (ps)  Hold BC (ps)  DRC  Routed nets         Result  Equivalence
====================  =======  ==========  ======  =============  ============  ===  ==================  ======  ===========
``tk_encoder``        674,038  41,179.9    0       +179.6         +22.0         0    325,571 of 325,571  PASS    proved
``tk_syndrome``       413,145  25,480.1    0       +115.4         +19.5         0    201,938 of 201,938  PASS    proved
``tk_error_eval``     373,046  22,990.5    0       +599.8         +13.3         0    192,230 of 192,230  PASS    proved
``tk_ingress``        317,106  21,803.1    2       +481.6         +19.9         0    153,489 of 153,489  PASS    proved
``tk_egress``         237,492  19,275.5    0       +687.8         +19.6         0    163,255 of 163,255  PASS    proved
``tk_root_search``    89,252   5,562.9     0       +362.3         +17.1         0    46,846 of 46,846    PASS    proved
``tk_regs``           39,826   2,509.8     0       +613.2         +17.5         0    19,462 of 19,462    PASS    proved
``tk_stats``          26,065   1,720.4     0       +1,018.5       +31.5         0    12,425 of 12,425    PASS    proved
====================  =======  ==========  ======  =============  ============  ===  ==================  ======  ===========

Every changed unit passes its layout. The first layout of the encoder, from
the run with +75.0 ps, failed setup at WC by 7.0 ps, from the generator bank
input through the vector tag check of the intake to the profile register of
a new frame, a path that hold repair had also lengthened with five buffers.
With the tag killed a clock later (Section 8.1) the encoder's worst setup
slack is +179.6 ps, against +33.7 ps for the first header tree. The proof of
the error evaluator took 2,191 s, that of the ingress 757 s, that of the
encoder 114 s and that of the root search 92 s, on a loaded machine. The
units whose RTL did not change keep their layouts of Section 5.4.

8.3 Gate-Level Simulation
-------------------------

The netlist of the release run passed ``make reset-x`` (every control output
known from the assertion of reset, both ingress readies up on the third
clock after the release) and the top-level tests in the next table, with
the bench and the checks of Section 7. The header tests run on the netlist
as on the RTL, with the header decoder, the delay buffer and the egress
header beat in the gates.

==============  ================================================  =======  ======
Test            Frames                                            Cycles   Result
==============  ================================================  =======  ======
``store_wrap``  640: 7 clean, 219 corrected, 211 failed,          43,079   pass
                69 short, 66 long, 68 profile error
``hdr_random``  600 header frames of random codes: 72 clean,      39,658   pass
                335 corrected, 193 failed
``enc_header``  48 looped header frames, 24 short header frames   9,166    pass
                with a new profile on every frame
==============  ================================================  =======  ======

9. Changes After Release 1.1
============================

9.1 Encoder intake
------------------

The encoder intake takes a frame's first beat as soon as its holding
register is free and admits the frame once a vector buffer is unused, so
the header beats of a frame that waits for a buffer leave straight after the
frame ahead (Architecture, Section 8.4). The default build was synthesized
again and the encoder laid out and checked alone. The results are listed in
the next table.

=================================  ========================================================
Run                                Result
=================================  ========================================================
``make synth``                     met, worst slack +2.8 ps in the LFSR state loop of the
                                   encoder, which the change does not touch, +12 ps by the
                                   layout estimate
``make pnr-tk_encoder``            PASS, setup +141.7 ps at WC, hold +18.4 ps at BC, 0 DRC,
                                   327,033 of 327,033 nets routed, 675,227 cells,
                                   41,523.5 um²
``make equivalence-tk_encoder``    proved in 360 s
=================================  ========================================================

The worst setup path of the encoder layout starts at ``enc_in_tuser_i``
(700 ps of input delay and about 480 ps of hold repair buffers) and ends at
the intake's profile register. The release layout had +179.6 ps on the
same path. The synthesis slack of +2.8 ps is within the run-to-run spread of
the tool (Section 8.1) and below the +67.2 ps of the release run.

9.2 Trial selection unit
------------------------

``tk_trial_select`` was first laid out alone, before it was part of the top
level, by ``make pnr-tk_trial_select`` with the settings of Section 5: setup
+501.9 ps at WC and +1,100.9 ps at BC, hold +49.5 ps at WC and +15.5 ps at
BC, 0 DRC, 8,151.8 um² of cells. Section 10 gives its layout in the block.

9.3 Error evaluator Omega operands
----------------------------------

With the trial columns in the row metadata, the Omega array of the locator
missed the clock by 85.7 ps at depth 24, on 28 endpoints from the frame bit
of the split row (``split_meta_q``) to ``omega_half_q``. The frame bit passed
the take mux and the lambda mux of its frame before the multipliers. The
selects of the syndrome word and of Gamma or either frame's lambda are now
registered one-hot a clock ahead, from the next builder state and the next
take row, so the row latency and the trial budget (95 of 100 clocks at
l = 8, e_3 = 24, L = 7) are unchanged. The runs are listed in the next table.

=============================  ================  ===============  ==================================
RTL                            ``u_error_eval``  Omega endpoints  Worst slack of the block
=============================  ================  ===============  ==================================
trial columns in the rows      -85.7 ps          -85.7 ps         -87.8 ps, frame tracker job queue
registered operand selects     +75.8 ps          +147.8 ps        -46.4 ps, egress positions
=============================  ================  ===============  ==================================

The worst path of the evaluator now runs from ``split_frame_q`` to
``located_place_q`` at depth 32. The RTL of the frame tracker and the egress
is the same in both runs, yet their worst slack moved by +206.4 ps and
-42.6 ps, which is the run-to-run spread of the tool (Section 8.1).

10. Trial Erasures
==================

10.1 Synthesis
--------------

The selection unit is kept as its own unit (``g_trial_select.u_trial_select``)
and laid out like the others. ``make synth`` of the present RTL meets the
clock. Its figures are listed in the next table.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           1,269,201
registers                       151,029
total area                      193,320.8 um²
macros                          13
worst negative slack (WNS)      0 ps (worst slack +68.9 ps)
total negative slack (TNS)      0 ps
slack by the layout estimate    +4 ps
==============================  ==========================================

The worst path runs from the syndrome unit's queue head to the tracker's fit
flags (``fit_q``) at depth 26, and the worst path of the layout estimate is
in the encoder's LFSR state. The area is 17.0% above the 165,245.4 um² of
release 1.1.

A select that is decided late in its clock and fans out to hundreds of flops
takes its slack from the way synthesis buffers it, which changed by up to
830 ps between runs whose RTL of that unit did not change. The selects of
the wide loads in the next table therefore come from registers.

======================  ==================================================
Unit                    Wide load and its select
======================  ==================================================
header decoder          state of each locator unit, armed by beat 0 in a
                        register of the unit and loaded by the next staged
                        beat (Architecture, Section 9.1); beat-0 sums and
                        context at the staged first beat of a header frame
ingress                 store write data, at every staged beat
errata locator          operands of the trial column compare, both column
                        lists and their valid masks, registered in the
                        packing clock (Architecture, Section 10.5)
egress packer           each lane's row dimension, selected a stage ahead
                        of the keep count
root search             sum of the rows' left syndromes, added as a tree
======================  ==================================================

The runs of the default build on the way to the present RTL are listed in
the next table. The fourth run was repeated on the same RTL and gave the
same figures.

=====================================  ==================  ==================================================
Run                                    Worst slack         Worst paths
=====================================  ==================  ==================================================
first, integrated RTL                  -87.8 ps, TNS       ``u_syndrome/queue_head_q`` to the tracker's job
                                       -28,968 ps          queue, and -85.7 ps in the evaluator's Omega array
second, timing changes                 +25.9 ps, TNS 0     the ingress, the separate check of HDR_TRIAL
                                                           (``quotient_trial_ok_q``), depth 38
third, HDR_TRIAL by commit rules       -13.1 ps, TNS       the header decoder's Berlekamp-Massey state
                                       -169.0 ps,          (``g_unit[3].u_bm.state_q``) and -12.6 ps to the
                                       10 endpoints        tracker's fit flags (``fit_q``)
fourth, reset of ``list_hold_q``       -49.7 ps, TNS       ``u_ingress/stage_start_q`` to the state of header
                                       -834.6 ps,          unit 0 (``g_unit[0].u_bm.state_q``), depth 18,
                                       25 endpoints        through a load select of fan-out 517
fifth, locator units loaded from       -50.8 ps, TNS       the errata locator's place compare
registers                              -156.6 ps,          (``split_frame_q`` to ``located_place_q``) and
                                       5 endpoints         -37.4 ps to the egress packer's keep count. The
                                                           ingress +211.9 ps
sixth, keep count, left sum and        -46.7 ps, TNS       the decode of the found count into the compare's
compare operands                       -133.9 ps,          valid bits (``place_found_q`` to
                                       6 endpoints         ``located_place_q``), depth 21
seventh, valid masks registered        +68.9 ps, TNS 0     the tracker's fit flags, depth 26
(present RTL)
=====================================  ==================  ==================================================

The units that trial erasures added to or grew most are listed in the
next table, in um² of the second run.

====================  ===========  ==========================================================
Unit                  Area um²     Trial erasure logic
====================  ===========  ==========================================================
``tk_error_eval``     28,849.1     trial list packing, the places of the merged column list
``tk_ingress``        23,976.2     REL banks (two macros), HDR_TRIAL check of the header
``tk_frame_tracker``  12,317.7     outcome table (one macro), search and trial queues, trial job
``tk_trial_select``   7,656.8      score ring of 4,608 bits in flops, counts, pass
``tk_root_search``    4,522.7      radius of a trial
====================  ===========  ==========================================================

10.2 Layout and Equivalence
---------------------------

Every unit whose RTL changed for trial erasures or for the timing of
Section 10.1 was laid out with the settings of Section 5 and checked against
its RTL. The evaluator and the root search were laid out from the netlist of
the seventh run, the ingress and the egress from that of the sixth, the
syndrome unit from that of the fourth, the tracker from that of the second,
and the other units from that of the first. The RTL of each unit is the
same in its run and in the present tree. The equivalence check compares
each routed netlist with the present RTL. The results are listed in the
next table.

====================  =======  ==========  ======  =============  ============  ===  ===================  ===========
Unit                  Cells    Area um²    Macros  Setup WC ps    Hold BC ps    DRC  Nets routed          Equivalence
====================  =======  ==========  ======  =============  ============  ===  ===================  ===========
``tk_error_eval``     555,291  32,886.6    0       +589.1         +14.7         0    286,145 of 286,145   proved
``tk_syndrome``       432,238  26,941.6    0       +49.8          +21.3         0    218,177 of 218,177   proved
``tk_ingress``        340,110  25,934.3    4       +377.6         +22.9         0    164,114 of 164,114   proved
``tk_egress``         241,879  19,682.5    0       +517.9         +22.9         0    167,940 of 167,940   proved
``tk_frame_tracker``  173,016  15,183.7    1       +167.6         +25.1         0    98,985 of 98,985     undecided
``tk_trial_select``   131,018  8,207.6     0       +539.7         +16.4         0    65,656 of 65,656     proved
``tk_root_search``    85,540   5,163.1     0       +369.2         +14.5         0    43,265 of 43,265     proved
``tk_ctx_store``      63,379   6,110.9     2       +788.1         +12.2         0    4,812 of 4,812       proved
``tk_regs``           48,670   3,123.9     0       +662.9         +22.2         0    23,784 of 23,784     proved
``tk_stats``          26,910   1,790.3     0       +956.3         +37.5         0    12,941 of 12,941     proved
====================  =======  ==========  ======  =============  ============  ===  ===================  ===========

The check of the tracker ended undecided after 2,887 s of its 3,600 s
budget: 273 registers of the reference have no partner in the routed
netlist (79 constant, 2 merged, and 175 on which no output depends), and
the tool found no relation between the registers. Which RTL registers these
are was not traced. The other proofs took from 3 s (context store) to
848 s (evaluator), and 752 s for the ingress. The four layouts of the sixth
and seventh runs took from 14.7 minutes (root search) to 39.0 minutes
(egress) by the flow's steps, four at a time on the shared eight-core
machine, and the syndrome unit's layout 8.2 minutes. No layout needed an
ECO.

The encoder, the frame store, the engines, the generator table and the reset
synchronizer did not change and keep their layouts of Sections 5.4 and 9.1.

10.3 Gate-Level Simulation
--------------------------

The netlist of the seventh run passed the runs of the next table, with the
bench and checks of Section 7.

===================  ====================================================  ========  ======
Test                 Frames                                                Cycles    Result
===================  ====================================================  ========  ======
``trial_causes``     36 frames failing pass 0 on every cause that starts   2,035     pass
                     a trial, 9, 10 and 11 corrected by trials 1, 2, 3
``store_wrap``       640: clean, corrected, failed, short, long and        45,491    pass
                     profile error frames
``hdr_random``       600 header frames of random codes: 86 clean,          41,341    pass
                     311 corrected, 203 failed
===================  ====================================================  ========  ======

``make reset-x`` on the same netlist passed, with every control output known
from the first clock.
