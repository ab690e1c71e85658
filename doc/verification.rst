.. ============================================================================
.. verification.rst : test plan, cover points and target measurements
.. ============================================================================

=======================
Verification Plan
=======================

1. Approach
===========

One C++ transaction-level model (``dv/model``) is written from the interface
and architecture specifications, without reference to the RTL. It takes a
profile and an ingress frame and returns the egress beats, their tuser and
the status record. Its synthesis follows Section 5.2 of the architecture
specification, and its self-test compares it with an exact solver that finds
the shortest common shift register by Gaussian elimination for every length
in turn. Where the model and the RTL disagree, the specification decides
which is fixed.

A Python generator (``dv/gen/tk_gen.py``) uses galois to encode rows of any
profile, to add error patterns and to decode single rows. Its output is text,
read by the model's self-test and by the top-level harness.

The top-level harness (``dv/tb``) drives the Verilated ``tk_irs_top`` with
random valid gaps on the ingress and random backpressure on both egress
streams, programs it through the register header ``sw/tk_irs_regs.h``, and
compares every frame with the model. It starts every run from a random
initial state, runs with assertions on, stops a test that makes no progress
within its cycle watchdog, and prints its simulated cycles per second.

2. Checks
=========

The checks applied to every frame of the top-level tests are listed in the
next table.

======================================  =================================================
Check                                   Where
======================================  =================================================
egress beats, tuser, tlast, status      scoreboard against the model, frame for frame
order and count of frames               scoreboard, status sequence numbers
rows below t_g equal to galois          harness, with the generator's single-row decodes
declared success is near the input      harness: each row, re-encoded from its output
                                        information, differs from the received row in
                                        at most cap columns
Lambda generates every sequence         engine unit testbench, model self-test, and
                                        the harness on every decoded frame, through
                                        a read-only probe of the tracker's hand-over
                                        to the root search
engine finishes within 2 steps + 8      engine assertion, engine unit testbench
handshake stability, FIFO bounds        concurrent assertions in every module
======================================  =================================================

3. Tests
========

3.1 Unit tests
--------------

The unit tests are listed in the next table. Each prints one verdict line.

=====================  ===============================  =========================================
Make target            Unit                             Content
=====================  ===============================  =========================================
test-model             model                            synthesis against the exact solver on
                                                        1,100 sequence sets (every row order),
                                                        encode and syndrome round trips, frames
                                                        at seven profiles, galois cross-checks
test-engine            tk_synth_engine                  2,000 random jobs against the model, l 1
                                                        to 8, lengths 0 to 32, two contexts, out
                                                        of order results, completion bound
test-eval              tk_error_eval                    3,000 jobs against the model, every
                                                        verdict field, bypass outcomes, budget
test-engine-smoke      tk_synth_engine                  designer test against a software copy of
                                                        the algorithm
test-ingress           tk_ingress, tk_frame_store       steering of every lane, length errors,
                                                        store read-back, wrappers
test-syndrome          tk_syndrome, tk_ctx_store        syndromes of every row at l 1 to 8, N 32,
                                                        250, 255, against a direct evaluation
test-root-search       tk_root_search                   roots, every cause, root beyond N
test-eval-smoke        tk_error_eval                    known error patterns
test-egress            tk_egress                        packing, fixes, policies, status order,
                                                        backpressure, release rule
test-tracker           tk_frame_tracker                 order and dispatch with one and three
                                                        engines, backpressure on every port
test-stats             tk_stats                         every counter, clear against increment,
                                                        saturation
=====================  ===============================  =========================================

3.2 Top-level tests
-------------------

``make test-top`` runs the top-level tests listed in the next table, each on
a fixed seed.

===================  ===========================================================
Test                 Content
===================  ===========================================================
regs_reset           reset values of every register
regs_rw              read and write of every writable field
regs_commit          every refusal reason, K of 0 in any row, read-back
irq                  interrupt status, enable, write one to clear
clean                clean frames at every l, fast path
below_tg             t up to t_g at several profiles
galois               generator frames, rows compared with galois decodes
beyond_root          a locator root beyond a shortened N must fail
beyond_tg            collaborative decoding, t_g < t <= cap (l = 8, 28 columns)
reorder              l = 8 frames each followed by four l = 1 frames, whose synthesis
                     ends first, leave in arrival order with their status records
contention           l = 4 frames back to back with more frames in flight than the six
                     engine contexts (the test checks that peak)
above_cap            t above cap must fail
proportional         proportional error vectors in two rows beyond t_g must fail
bad_frames           short, long and uncommitted-profile frames among good ones
policy               forward raw, forward marked and drop
backpressure         long stalls on the data and status streams
status_held          status stream held until its FIFO is full
switch               frames switching l and K around a profile write
switch_inflight      a commit to the profile of frames in flight
stats                statistics counters and histogram
erasures             erasure decoding
reset_mid            reset in mid-traffic, ports quiet in reset, profiles lost
reset_first_cycle    an access on every port in the first cycle after reset
encoder              encoder streams
random_s1 to s3      random profiles, errors and traffic on three seeds
===================  ===========================================================

4. Targets
==========

The stated targets are measured by the make targets in the next table.

==========================================================  ==========================
Target                                                      Make target
==========================================================  ==========================
last ingress beat to last egress beat, l = 8, RS(255,223),  measure-latency
no backpressure, at most 1,000 cycles
no ingress stall at l = 8 and l = 1, RS(255,223), 28        test-measure-rate-l8,
column errors, 2,000 frames, egress always ready            test-measure-rate-l1
l = 4, RS(255,223), cap 25: at least 99% decoded for t      measure-decode (reduced),
from 17 to 25, 1,000 frames per t                           measure-decode-full
same profile: fewer than one miscorrection in 20,000        measure-decode (reduced),
frames for t from 26 to 32                                  measure-decode-full
==========================================================  ==========================

``make test`` runs the latency and ingress stall measurements in full, and
the decode measurement with 500 frames per t (``test-measure-decode``, two
shards of 250). At that count the miscorrection target cannot be shown, so
the summary says so for every t. ``measure-decode-full`` runs 1,000 frames
per t from 17 to 25 and 20,000 per t from 26 to 32, as the targets require,
outside CI. The measured figures are in the README.

The rate tests also cover the budgets of the design review: l = 1 with 1 to
16 errors per frame (``test-measure-rate-l1_dec``), l = 8 and l = 3 at
N = 250 (``test-measure-rate-l8_n250``, ``test-measure-rate-l3_n250``), and
the frame period of shorter frames against the formula of the architecture
specification, within 10%, at four profiles (``test-measure-rate-l8_n128``,
``-l4_n128``, ``-l1_n64``, ``-l2_n64``).

5. Cover Points
===============

The cover points of the test plan are listed in the next table. The tests
that reach each one are named.

======================================================  ===========================
Cover point                                             Reached by
======================================================  ===========================
every l from 1 to 8, depths 3, 5, 6, 7 straddle beats   random_s1 to s3, galois
N not a multiple of 16, N = 32 and N = 255              galois, random
clean frame on the fast path                            clean
t = 0 to t_g                                            below_tg, galois
t_g < t <= cap                                          beyond_tg, measure-decode
t > cap                                                 above_cap
each failure cause 1 to 8                               test-root-search, test-eval
proportional rows                                       proportional
root beyond a shortened N                               beyond_root
short, long, profile-error frames back to back          bad_frames
each failure policy                                     policy
status FIFO full, data stream held                      status_held, backpressure
profile commit with frames in flight                    switch_inflight
reset in mid-traffic and first cycle after reset        reset_mid, reset_first_cycle
both engine contexts busy, results out of order         test-engine
======================================================  ===========================

6. Mutants
==========

Thirty one-line faults are drawn across the units by ``dv/mutants/draw.py``
and kept in ``dv/mutants/table.csv`` (old text, new text, the test that must
catch it). These are deliberate test bugs. ``make mutants`` applies each to
its own copy of the tree under ``build/mutants`` and runs its test there, and
the product is never changed by them. The draw takes lines with ``shuf`` from
a fixed seed, skips assertions, and takes half of each unit's share from
control lines (valid, ready, state, counters, conditions).

The first run killed 26 of 30. Two survivors got new checks: mutant 24 (the
tracker's input ready) is caught by the tracker unit test, because at the top
level the slot limit keeps that queue from filling, and mutant 28 (APB access
decoded in the setup phase) is caught by a check that a commit with none
running takes no wait state. Mutants 3 and 5 change the reset value of a
register that every frame load writes before it is read, so no input sequence
can observe them. They are the two waived rows, with the reason in the table.
No equivalence proof was run for them.

Later RTL changes moved some of the drawn lines. The run follows a row's old
text to its nearest occurrence in the file. The line of mutant 15 (the
ingress accept) is gone since the ingress registers its inputs, so the row
left the table, and mutant 31 was drawn in its place from the same unit.
