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
100 C) by ``make synth``. The three ``fakeram7_256x256`` and two
``fakeram7_256x32`` macros are black boxes timed by their Liberty models.
The units stay as modules, each timed in place with the whole design, so
that cells and area can be given per top-level instance. Every figure in
this document was printed by ``make synth`` on the design named in Section 2,
and the reports are kept in ``build/synth/``.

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
five macros. Slack is timed on the netlist with an ideal clock, wires
estimated by fan-out and no buffering of high-fan-out nets, which the layout
will add. The first run missed the clock by 333 ps at the ingress inputs and
by up to 122 ps in the register, evaluator and syndrome units, and the second
by 62 ps on the engine load. The figures below are from the third run, after
the engine took its job into a register of its own and the egress gained the
erasure values. The erasure front end, the errata evaluator and the
pipelined encoder were not yet part of the design in that run. With them,
``make synth`` stops before timing, because the generator table of the
encoder (``fakeram_256x128``, 32,768 bits) is not among the macros the flow
takes as black boxes and is refused as a flop array.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           475,629
registers                       66,218
total area                      74,372.5 um²
worst negative slack (WNS)      -85.7 ps
total negative slack (TNS)      -2,099.3 ps
failing endpoints               93, of which 85 in ``u_syndrome`` and 8 in
                                ``u_error_eval``
slack by the layout estimate    +2 ps
run time, memory                167 s of CPU, 1.1 GB
==============================  ==========================================

The layout estimate counts a clock tree and buffers at the ports. It calls
the clock met, while the netlist timing above does not, so the netlist
figures are the ones to close.

2.1 Worst paths
---------------

The ten worst endpoints are listed in the next table. Depth counts the cells
between the start and the end flop or port.

====  ===========  =====  ========================  ==========================================
Rank  Slack (ps)   Depth  Unit                      Start, end
====  ===========  =====  ========================  ==========================================
1     -85.7        24     ``u_syndrome``            ``s1_exponent_q[4][5]``, ``s2_slot_q[0][11][4]``
2     -81.6        25     ``u_syndrome``            ``s1_exponent_q[4][5]``, ``s2_slot_q[0][14][5]``
3     -65.2        25     ``u_syndrome``            ``s1_exponent_q[4][5]``, ``s2_slot_q[0][1][5]``
4     -57.7        23     ``u_syndrome``            ``s1_exponent_q[4][5]``, ``s2_slot_q[0][12][4]``
5     -50.8        23     ``u_syndrome``            ``s1_exponent_q[8][5]``, ``s2_slot_q[0][2][4]``
6     -50.5        21     ``u_error_eval``          ``issue_group_q[0]``, ``a_part_q[190]``
7     -50.1        23     ``u_syndrome``            ``s1_exponent_q[4][5]``, ``s2_slot_q[0][1][4]``
8     -47.0        22     ``u_syndrome``            ``s1_exponent_q[4][5]``, ``s2_slot_q[6][0][4]``
9     -43.9        24     ``u_syndrome``            ``s1_exponent_q[4][5]``, ``s2_slot_q[0][13][5]``
10    -43.0        23     ``u_syndrome``            ``s1_exponent_q[4][5]``, ``s2_slot_q[0][10][4]``
====  ===========  =====  ========================  ==========================================

The worst path that ends in each unit is listed in the next table.

===================  ==========  =====  ================================================================
Unit                 Slack (ps)  Depth  Start, end
===================  ==========  =====  ================================================================
``u_syndrome``       -85.7       24     ``s1_exponent_q[4][5]``, ``s2_slot_q[0][11][4]``
``u_error_eval``     -50.5       21     ``issue_group_q[0]``, ``a_part_q[190]``
``u_egress``         +30.4       33     ``u_pack.row0_q[2]``, ``u_pack.seen_q[29]``
``u_root_search``    +111.5      32     ``job_q[433]``, ``equation_fail_q``
engines (each)       +111.5      25     ``phase_q``, ``step_q[12]``
``u_ingress``        +117.2      29     ``stage_q[18]``, ``discard_q``
``u_regs``           +220.0      12     ``apb_penable_i``, ``rdata_q[18]``
``u_stats``          +359.6      35     ``count_q[224]``, ``count_q[224]``
``u_frame_tracker``  +442.0      21     ``u_syndrome/queue_head_q[0]``, ``u_job_queue.mem_q[12]``
top level            +552.9      6      ``apb_paddr_i[7]``, ``apb_pready_o``
``u_ctx_store``      +675.9      24     ``u_syndrome/queue_head_q[0]``, ``wdata_q[178]``
``u_frame_store``    +1,253.7    14     ``req_slot_q[2]``, flag macro ``ce_in``
``u_reset_sync``     +2,164.9    1      ``sync_q[0]``, ``sync_q[1]``
===================  ==========  =====  ================================================================

2.2 Cells and area by unit
--------------------------

The cells and area of each top-level instance are listed in the next table.
The engine row is one of three identical instances.

==========================  =========  ============  ======
Instance                    Cells      Area (um²)    Macros
==========================  =========  ============  ======
``u_syndrome``              94,807     12,249.2      0
``u_egress``                80,356     11,284.2      0
``u_error_eval``            80,012     9,926.3       0
``u_frame_store``           8,004      7,340.3       4
``u_synth_engine`` (each)   47,630     6,947.9       0
``u_root_search``           25,985     3,562.0       0
``u_ctx_store``             1,085      2,894.7       1
``u_frame_tracker``         19,719     2,879.4       0
``u_stats``                 10,885     1,544.0       0
``u_regs``                  7,067      1,154.4       0
``u_ingress``               4,661      682.2         0
``u_reset_sync``            5          0.9           0
top-level glue              153        11.1          0
**total**                   475,629    74,372.5      5
==========================  =========  ============  ======

The egress grew by 2,190 um² with the erasure values. It holds the values
of the frame being emitted (2,048 bits) and the window stage of the next
values of every row (46 symbols).

2.3 Macros
----------

The macros of the netlist are listed in the next table.

====================  =====  ==============  ======================================
Macro                 Count  Area (um²)      Instance
====================  =====  ==============  ======================================
``fakeram7_256x256``  2      5,503.8         ``u_frame_store`` (data)
``fakeram7_256x32``   2      688.0           ``u_frame_store`` (erasure flags)
``fakeram7_256x256``  1      2,751.9         ``u_ctx_store`` (syndromes)
====================  =====  ==============  ======================================

Arrays of up to 4,096 bits are built from flops. The largest are the two
context arrays of each engine (``aux_q`` and ``window_q``, 2 x 2,048 bits),
the syndrome accumulators (``acc_q``, 2 x 2,048 bits), the egress
read-ahead buffer (24 x 144 bits) and the egress erasure values
(8 x 32 x 8 bits).

3. Findings of the run
======================

No latch, combinational loop or multiply driven net was reported, and both
macro names resolved to their Liberty cells. The run reported the following.

- One read can pass the end of its array, where the netlist may return any
  value: ``buffer_q`` in ``rtl/tk_egress.sv`` (line 494). The warning
  follows from the 5-bit pointer of a 24-entry buffer and does not describe
  a reachable state. Both pointers are reset to 0 and wrap from 23 to 0, and
  assertions check that every read and write index stays below 24 and that
  both pointers wrap there. The RTL was left as it is, because a
  32-entry buffer would cost 1,152 flops.
- 3,383 nets exceed the slew limit and 294 the capacitance limit before
  buffering. The worst is the synchronized reset, which fans out to every
  unit and is buffered during layout.
- The check of the synthesis steps against the source was simulated but not
  proved for 336 word-level and 109 gate-level steps. An equivalence check of
  the netlist against the RTL has not been run.

4. Open timing
==============

After three runs the design misses 425 MHz at the slow corner by 85.7 ps, in
the syndrome and evaluator units only. The engine load path of the second
run is closed: the engine registers the job and picks the longest row by
pairwise compares, and its worst path is now in the discrepancy stage at
+111.5 ps. An earlier run of the same tree, with the first form of the
egress erasure counts, missed by 79.4 ps from the egress geometry table
through the rank counts. Registering, per frame, which lanes of a beat share
a row closed it (+30.4 ps). That earlier run gave the syndrome unit -4.6 ps
and the evaluator +57.6 ps, against -85.7 ps and -50.5 ps here and +30.9 ps
and +16.7 ps in the second run, with no change to their source. Their
margins therefore move by about 100 ps from run to run, and they need
pipelining of their own. No timing exception is used and the clock was not
relaxed.
