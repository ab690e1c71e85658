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
100 C) by ``make synth``. The three ``fakeram7_256x256``, two
``fakeram7_256x32`` and two ``fakeram_256x128`` macros are black boxes timed
by their Liberty models.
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
seven macros. Slack is timed on the netlist with an ideal clock, wires
estimated by fan-out and no buffering of high-fan-out nets, which the layout
will add. Earlier runs missed the clock by 333 ps at the ingress inputs, by
62 ps on the engine load and, once the erasure front end, the errata
evaluator and the encoder were in, by up to 263 ps in the encoder planner,
86 to 267 ps in the syndrome and erasure unit and 13 to 183 ps in the
evaluator. Each of these paths was pipelined or moved to registered operands,
and the figures below are from the run on the design as it stands.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
cells                           899,529
registers                       107,491
total area                      133,370.3 um²
worst negative slack (WNS)      0 ps (worst slack +81.1 ps)
total negative slack (TNS)      0 ps
failing endpoints               none
slack by the layout estimate    +4 ps
run time, memory                377 s of CPU, 2.2 GB
==============================  ==========================================

The layout estimate counts a clock tree and buffers at the ports. Its
latest path runs in the evaluator's Omega stage (``u_locator.quad_valid_q``
to ``u_locator.omega_half_q``), so that stage is the first to watch once a
layout is run.

2.1 Worst path by unit
----------------------

The worst path that ends in each unit is listed in the next table. Depth
counts the cells between the start and the end flop or port.

==========================  ==========  =====  ================================================================
Unit                        Slack (ps)  Depth  Start, end
==========================  ==========  =====  ================================================================
encoder                     +81.1       30     ``u_intake.frame_prof_q[3]``, ``u_lfsr.window_end_q[3]``
``u_ingress``               +108.2      26     ``stage_q[19]``, ``pos_q[186]``
``u_error_eval``            +116.0      21     ``u_locator.split_row_q[0]``, ``u_locator.root_q[72]``
``u_egress``                +135.8      30     ``u_pack.row0_q[2]``, ``u_pack.seen_q[35]``
``u_syndrome``              +172.4      25     ``s1_log_q[1][0]``, ``s2_slot_q[7][1][4]``
engines (each)              +227.0      19     ``disc_q[7]``, ``aux_q[0][1940]``
``u_root_search``           +252.4      30     ``job_q[31]``, ``count_q[7]``
``u_stats``                 +290.8      35     ``count_q[192]``, ``count_q[202]``
``u_frame_tracker``         +336.1      14     ``u_syndrome/queue_head_q[1]``, ``u_job_queue.mem_q[0][49]``
top level                   +446.0      13     encoder ``u_intake.frame_prof_q[2]``, ``enc_in_tready_o``
``u_regs``                  +572.5      10     ``apb_penable_i``, ``rdata_q[21]``
``u_ctx_store``             +900.2      14     ``u_syndrome/drain_row_q[0]``, ``modified_q[24]``
generator table             +1,078.5    11     ``u_regs/check_id_q[0]``, bank 0 macro ``addr_in[7]``
``u_frame_store``           +1,150.6    15     ``req_slot_q[2]``, flag macro ``ce_in``
``u_reset_sync``            +2,164.0    1      ``sync_q[0]``, ``sync_q[1]``
==========================  ==========  =====  ================================================================

2.2 Cells and area by unit
--------------------------

The cells and area of each unit are listed in the next table. The engine row
is one of three identical instances.

==========================  =========  ============  ======
Unit                        Cells      Area (um²)    Macros
==========================  =========  ============  ======
encoder                     263,250    35,087.6      0
``u_syndrome``              167,196    22,202.0      0
``u_error_eval``            159,487    20,080.4      0
``u_egress``                77,364     10,956.7      0
``u_frame_store``           8,038      7,343.5       4
``u_synth_engine`` (each)   48,056     6,973.2       0
``u_root_search``           26,126     3,579.3       0
``u_ctx_store``             1,913      2,984.7       1
``u_frame_tracker``         19,703     2,874.9       0
generator table             169        2,771.2       2
``u_regs``                  16,093     2,277.8       0
``u_stats``                 11,330     1,603.2       0
``u_ingress``               4,685      688.4         0
``u_reset_sync``            5          0.9           0
**total**                   899,529    133,370.3     7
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
``fakeram7_256x256``  1      ``u_ctx_store`` (syndromes, modified
                             syndromes, erased columns)
``fakeram_256x128``   2      generator table (two banks)
====================  =====  ======================================

Arrays of up to 4,096 bits are built from flops. The largest are the two
context arrays of each engine (``aux_q`` and ``window_q``, 2 x 2,048 bits),
the syndrome accumulators and the erased-column lists (2 x 2,048 bits
each), the erasure job queue (2 x 8 x 256 bits) and the egress read-ahead
buffer (24 x 144 bits).

3. Findings of the run
======================

No latch, combinational loop or multiply driven net was reported, and every
macro name resolved to its Liberty cell. The run reported the following.

- One read can pass the end of its array, where the netlist may return any
  value: ``buffer_q`` in ``rtl/tk_egress.sv``. The warning follows from the
  5-bit pointer of a 24-entry buffer and does not describe a reachable
  state. Both pointers are reset to 0 and wrap from 23 to 0, and assertions
  check that every read and write index stays below 24 and that both
  pointers wrap there. The RTL was left as it is, because a 32-entry buffer
  would cost 1,152 flops.
- 9,137 nets exceed the slew limit and 234 the capacitance limit before
  buffering. The worst is the synchronized reset, which fans out to every
  unit and is buffered during layout.
- An equivalence check of the netlist against the RTL has not been run, and
  no layout has been made.

4. Timing
=========

The design meets 425 MHz at the slow corner after synthesis, with +81.1 ps
of worst slack and no failing endpoint, and the layout estimate meets it with
+4 ps. No timing exception is used and the clock was not relaxed. Margins of
the same source moved by up to 100 ps between earlier runs, so the thin
paths (the evaluator's Omega stage by the layout estimate, the encoder
intake and the ingress) are the ones to watch in the layout.
