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
this document was printed by ``make synth`` on the tree as it stands, and the
reports are kept in ``build/synth/``.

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
by up to 122 ps in the register, evaluator and syndrome units. Those four
units were then pipelined, and the figures below are from the second run.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           457,756
registers                       63,435
total area                      72,013.1 um²
worst negative slack (WNS)      -62.0 ps
total negative slack (TNS)      -363.3 ps
failing endpoints               6, two in each engine
slack by the layout estimate    +15 ps
run time, memory                181 s of CPU, 1.1 GB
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
1     -62.0        32     engine 1                  ``u_frame_tracker/load_job_q[6]``, ``row_q[1][0]``
2     -62.0        32     engine 2                  ``u_frame_tracker/load_job_q[6]``, ``row_q[1][0]``
3     -62.0        32     engine 0                  ``u_frame_tracker/load_job_q[6]``, ``row_q[1][0]``
4     -59.1        32     engine 1                  ``u_frame_tracker/load_job_q[6]``, ``row_q[0][0]``
5     -59.1        32     engine 2                  ``u_frame_tracker/load_job_q[6]``, ``row_q[0][0]``
6     -59.1        32     engine 0                  ``u_frame_tracker/load_job_q[6]``, ``row_q[0][0]``
7     +16.7        23     ``u_error_eval``          ``issue_group_q[1]``, ``a_part_q[220]``
8     +17.2        21     ``u_error_eval``          ``issue_group_q[1]``, ``a_part_q[210]``
9     +20.7        24     ``u_error_eval``          ``issue_group_q[1]``, ``a_part_q[218]``
10    +27.6        30     engine 1                  ``u_frame_tracker/load_job_q[6]``, ``row_q[0][2]``
====  ===========  =====  ========================  ==========================================

The worst path that ends in each unit is listed in the next table.

===================  ==========  =====  ================================================================
Unit                 Slack (ps)  Depth  Start, end
===================  ==========  =====  ================================================================
engines (each)       -62.0       32     ``u_frame_tracker/load_job_q[6]``, ``row_q[1][0]``
``u_error_eval``     +16.7       23     ``issue_group_q[1]``, ``a_part_q[220]``
``u_syndrome``       +30.9       26     ``s1_exponent_q[7][6]``, ``s2_slot_q[0][11][5]``
``u_egress``         +93.9       24     ``u_pack.win_row_q[5]``, ``u_pack.fixed_pos_q[55]``
``u_root_search``    +108.9      33     ``job_q[433]``, ``equation_fail_q``
``u_ingress``        +190.9      30     ``stage_q[18]``, ``discard_q``
``u_stats``          +375.3      34     ``count_q[192]``, ``count_q[192]``
``u_regs``           +409.0      10     ``apb_paddr_i[5]``, ``check_prof_q[0]``
top level            +528.9      6      ``apb_paddr_i[5]``, ``apb_pready_o``
``u_ctx_store``      +563.7      25     ``u_syndrome/queue_head_q[0]``, ``wdata_q[146]``
``u_frame_tracker``  +735.2      13     ``u_syndrome/queue_head_q[0]``, ``u_job_queue.mem_q[3][50]``
``u_frame_store``    +1,180.5    15     ``req_slot_q[2]``, flag macro ``ce_in``
``u_reset_sync``     +2,164.9    1      ``sync_q[0]``, ``sync_q[1]``
===================  ==========  =====  ================================================================

2.2 Cells and area by unit
--------------------------

The cells and area of each top-level instance are listed in the next table.
The engine row is one of three identical instances.

==========================  =========  ============  ======
Instance                    Cells      Area (um²)    Macros
==========================  =========  ============  ======
``u_syndrome``              95,229     12,262.2      0
``u_error_eval``            78,654     9,880.6       0
``u_egress``                64,306     9,094.0       0
``u_frame_store``           8,014      7,340.8       4
``u_synth_engine`` (each)   47,348     6,899.6       0
``u_root_search``           26,195     3,583.8       0
``u_ctx_store``             1,076      2,893.6       1
``u_frame_tracker``         19,630     2,880.0       0
``u_stats``                 10,913     1,543.3       0
``u_regs``                  6,852      1,138.8       0
``u_ingress``               4,706      686.6         0
``u_reset_sync``            5          0.9           0
top-level glue              132        9.6           0
**total**                   457,756    72,013.1      5
==========================  =========  ============  ======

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
the syndrome accumulators (``acc_q``, 2 x 2,048 bits) and the egress
read-ahead buffer (24 x 144 bits).

3. Findings of the run
======================

No latch, combinational loop or multiply driven net was reported, and both
macro names resolved to their Liberty cells. The run reported the following.

- One read can pass the end of its array, where the netlist may return any
  value: ``buffer_q`` in ``rtl/tk_egress.sv`` (line 483), whose pointer wraps
  at 24 entries in the RTL.
- 3,331 nets exceed the slew limit and 315 the capacitance limit before
  buffering. The worst is the synchronized reset, which fans out to every
  unit and is buffered during layout.
- The check of the synthesis steps against the source was simulated but not
  proved for 336 word-level and 138 gate-level steps. An equivalence check of
  the netlist against the RTL has not been run.

4. Open timing
==============

After two runs the design misses 425 MHz at the slow corner by 62 ps, on
one path only. The engine takes a job from the tracker's register
``load_job_q`` and computes each context's first row and offsets from the
sequence lengths in the same clock (32 cells). Registering the job inside
the engine before that computation would close it, at one more clock per
load. No timing exception is used and the clock was not relaxed. The
evaluator (+16.7 ps) and syndrome (+30.9 ps) margins are thin, and runs of
equivalent code moved by up to 100 ps.
