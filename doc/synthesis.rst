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
will add.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           453,866
registers                       62,851
total area                      71,603.1 um²
macro area                      8,943.6 um²
standard-cell area              62,659.5 um²
sequential area                 18,838.4 um² (26.3 %)
worst negative slack (WNS)      -333.3 ps
total negative slack (TNS)      -22,390.6 ps
failing endpoints               165 of 69,723
slack by the layout estimate    +17 ps
==============================  ==========================================

The layout estimate counts a clock tree of about 244 ps and buffers at the
ports. It calls the clock met, while the netlist timing above does not. The
netlist figures are the ones to close, since they hold the full port budget
against an ideal clock.

The failing endpoints are grouped by unit in the next table.

===================  ==========  =================
Unit                 Endpoints   TNS (ps)
===================  ==========  =================
``u_ingress``        112         -19,407.0
``u_error_eval``     32          -1,804.3
``u_regs``           7           -851.5
``u_syndrome``       14          -327.7
===================  ==========  =================

2.1 Worst paths
---------------

The ten worst endpoints are listed in the next table. Depth counts the cells
between the start and the end flop or port. All ten start at the input port
``dec_in_tuser_i[17]``, carry the full 700 ps input delay, and end in the
beat position registers of the ingress (``pos_q``).

====  ===========  =====  ==============  ======================================
Rank  Slack (ps)   Depth  Unit            Start, end
====  ===========  =====  ==============  ======================================
1     -333.3       27     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[104]``
2     -323.5       28     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[164]``
3     -304.0       27     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[103]``
4     -302.2       26     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[44]``
5     -297.6       29     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[116]``
6     -287.3       29     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[115]``
7     -286.9       27     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[163]``
8     -286.0       27     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[18]``
9     -285.8       26     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[20]``
10    -284.0       28     ``u_ingress``   ``dec_in_tuser_i[17]``, ``pos_q[32]``
====  ===========  =====  ==============  ======================================

Because the ten worst all fall in one unit, the worst path that ends in each
unit is listed in the next table. A start in another unit is named with its
instance. The three engines are identical and show the same path.

===================  ==========  =====  ================================================================
Unit                 Slack (ps)  Depth  Start, end
===================  ==========  =====  ================================================================
``u_ingress``        -333.3      27     ``dec_in_tuser_i[17]``, ``pos_q[104]``
``u_regs``           -122.1      38     ``check_prof_q[3]``, ``max_dim_q[0]``
``u_error_eval``     -114.6      34     ``active_exponent_q[2]``, ``a_exponent_q[13]``
``u_syndrome``       -54.1       46     ``u_ingress/beat_valid_q``, ``s1_twiddle_q[0][2]``
``u_synth_engine``   +20.1       32     ``u_frame_tracker/load_job_q[6]``, ``row_q[1][0]``
``u_egress``         +81.1       23     ``u_pack.win_row_q[5]``, ``u_pack.fixed_pos_q[63]``
``u_root_search``    +147.5      26     ``job_q[36]``, ``count_q[8]``
``u_stats``          +358.8      12     ``apb_paddr_i[5]``, ``bump_q[26]``
``u_frame_tracker``  +484.2      24     ``u_syndrome/queue_head_q[1]``, ``u_job_queue.count_q[3]``
``u_ctx_store``      +496.2      25     ``u_syndrome/queue_head_q[1]``, ``wdata_q[29]``
``u_frame_store``    +739.0      19     ``u_syndrome/queue_head_q[1]``, ``busy_q[5]``
``u_reset_sync``     +2,164.9    1      ``sync_q[0]``, ``sync_q[1]``
===================  ==========  =====  ================================================================

The APB read path from ``apb_paddr_i`` to ``apb_pready_o`` is combinational
through ``u_regs`` (6 cells) and meets its budget with 512.7 ps.

2.2 Cells and area by unit
--------------------------

The cells, registers and area of each top-level instance are listed in the
next table. The engine row is one of three identical instances.

==========================  =========  =========  ============  ======
Instance                    Cells      Registers  Area (um²)    Macros
==========================  =========  =========  ============  ======
``u_syndrome``              93,071     5,617      12,076.5      0
``u_error_eval``            76,863     5,253      9,624.6       0
``u_egress``                63,622     10,607     9,068.9       0
``u_frame_store``           8,020      1,976      7,341.7       4
``u_synth_engine`` (each)   47,449     9,491      6,898.5       0
``u_root_search``           26,599     1,282      3,656.2       0
``u_ctx_store``             1,074      266        2,893.4       1
``u_frame_tracker``         19,664     5,000      2,881.2       0
``u_stats``                 10,850     1,818      1,539.5       0
``u_regs``                  7,175      1,882      1,177.5       0
``u_ingress``               4,444      675        637.4         0
``u_reset_sync``            5          2          0.9           0
top-level glue              132        0          9.6           0
**total**                   453,866    62,851     71,603.1      5
==========================  =========  =========  ============  ======

The three engines together hold 142,347 cells and 20,695.5 um², the largest
share of the block.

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
context arrays of each engine (``aux_q`` and ``window_q``, 2 x 2,048 bits) and
the syndrome accumulators (``acc_q``, 2 x 2,048 bits).

3. Findings of the run
======================

No latch, combinational loop or multiply driven net was reported, and both
macro names resolved to their Liberty cells. The run reported the following.

- Three reads can pass the end of their array, where the netlist may return
  any value: ``lambda_q`` and ``fifo_head`` in ``rtl/tk_error_eval.sv``
  (lines 333 and 335) and ``buffer_q`` in ``rtl/tk_egress.sv`` (line 483).
- 681 register bits are constant and were removed (for example
  ``cap_product_q[10]`` in ``u_regs``).
- 2,956 nets exceed the slew limit and 307 the capacitance limit before
  buffering. The worst is the synchronized reset, which fans out to every
  unit and is buffered during layout.
- The check of the synthesis steps against the source was simulated but not
  proved for 339 word-level and 122 gate-level steps. An equivalence check of
  the netlist against the RTL is still to be run.

4. Open timing
==============

The failing paths are in the RTL and are not covered by any exception. The
ingress decodes ``dec_in_tuser_i`` into the beat positions in the clock of
arrival, so 27 to 29 cells follow a 700 ps input budget. Registering the
ingress inputs first, or a smaller input budget agreed with the integrator,
would close these 112 endpoints. The profile check in ``u_regs`` (38 cells),
the exponent update in ``u_error_eval`` (34 cells) and the twiddle step in
``u_syndrome`` (46 cells) fail between registers and need an extra stage.
