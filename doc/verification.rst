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
                                        to the root search (frames with erasures
                                        inside the radius of every row, against
                                        the modified syndromes)
probe field positions                   harness start-up, positions found in the
                                        shared package at elaboration
decoding inside the radius              harness: with ``t`` columns holding an
                                        error not erased in its row, a frame with
                                        ``2t + e_r <= N - K_r`` in every row and
                                        ``t <= cap`` is decoded, T = t
ERASURES and overflow                   harness: flags taken, at most ``N - K_r``
                                        per row, cause 9 beyond that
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
test-regs              tk_regs, tk_gen_table            every refusal reason, the staging copy,
                                                        generator words against a software
                                                        expansion, the bank wait, no wait state
test-encoder-smoke     tk_encoder                       frames against a software systematic
                                                        encoder, every l, heterogeneous K, full
                                                        rate at l = 1 and 3, wrong lengths, reset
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
galois_hetero        generator frames whose rows differ in redundancy (2 to 32, 1
                     beside 32) at l = 2, 3, 5, 6, 7, 8, rows against galois
galois_erasures      generator frames with erasures, rows against reedsolo
                     errors-and-erasures decodes
beyond_root          a locator root beyond a shortened N must fail
beyond_tg            collaborative decoding, t_g < t <= cap (l = 8, 28 columns)
reorder              l = 8 frames each followed by four l = 1 frames, whose synthesis
                     ends first, leave in arrival order with their status records
contention           l = 4 frames back to back with more frames in flight than the six
                     engine contexts (the test checks that peak)
above_cap            t above cap must fail
proportional         proportional error vectors in two rows beyond t_g must fail
ambiguous            l = 2, N - K = 3, cap 2, two shared error columns with row 1 a
                     multiple of row 0, 300 frames, every one fails with cause 10
consistent           l = 2, N - K = 4, cap 2: row 0 erases c, e, f with an unflagged
                     error at d, row 1 has one error at c, cause 11
bad_frames           short, long and uncommitted-profile frames among good ones
policy               forward raw, forward marked and drop
backpressure         long stalls on the data and status streams
backpressure_l1      decodable l = 1 frames with the data stream ready 40 % of the
                     time, every frame checked
status_held          status stream held until its FIFO is full
status_first         a sink that takes a frame's data only after its status record,
                     runs of more than 16 frames without data
switch               frames switching l and K around a profile write
switch_inflight      a commit to the profile of frames in flight
stats                statistics counters and histogram
erasures             errors and erasures at every l, rows at their erasure limit, a
                     fully erased row beside a row with one error (DR-2), a column
                     erased in one row and in error in another (DR-1), flags with
                     erasures off and in padding lanes
erasure_overflow     more erasures than N - K in one row, cause 9, every policy
random_erasures      random profiles and traffic, most with erasures on
hetero               every l, rows of redundancy 1 and 32 in one frame
hetero_erasures      the same with erasures on
reset_mid            reset in mid-traffic, ports quiet in reset, profiles lost
reset_first_cycle    an access on every port in the first cycle after reset
encoder              encoder streams
enc_selfcheck        the harness's expected encoder frames against the model
enc_codeword         16 heterogeneous profiles, N - K from 1 to 32 in one frame, every
                     output row a codeword
enc_loopback         encoder output into the decoder ingress, clean and unchanged
enc_rate             16 output symbols per clock at l = 1, l = 3 and l = 8 (DR-4)
enc_backpressure     random gaps and stalls on both encoder streams
enc_length           early and late tlast and an uncommitted profile at the encoder
enc_reset            reset in mid-frame at the encoder
regs_fields          access type and reset value of every register
regs_refuse          refusal reasons 1 to 7, K of 0 in every row (DR-8)
regs_staging         staging writes after a COMMIT do not reach the committed entry
commit_live          commits to the profile in use at both ingresses, reason 8 (DR-3)
stats_model          counters and the t histogram against the model, causes 10 and 11
stats_clear          a clear swept across an increment
irq_all              every reachable interrupt event under each enable pattern
build_options        BUILD bits, idle encoder ports, flags ignored without erasures
random_s1 to s3      random profiles, errors and traffic on three seeds
store_wrap           640 frames of l = 1 to 8 and N = 32 to 255 with odd and even beat
                     counts, one in ten short, long or uncommitted, flags in every
                     frame, backpressure on both streams, at least 10 turns of the
                     store ring
slot_pressure        l = 1, N = 32 frames with the data stream held until the ingress
                     stops: at least 16 frames taken, ``dec_in_tready_o`` back within
                     16 clocks of the release, then 400 frames under long stalls
deep_then_shallow    six l = 8 frames of 20 to 28 error columns and 24 l = 1 frames
                     with the data stream held: exactly the frames that the store's
                     room rule admits, the next one within 128 clocks of the release
ring_full            l = 8, N = 255 frames with the data stream held and a gap before
                     every frame: exactly the eight frames of 128 beats that fit in
                     the ring (DR-18)
egress_held          l = 4, N = 192, K = 160 frames with the data stream held from
                     the first data beat until at least 18 frames are in, more than
                     the 16 entries of the egress frame queue (DR-20)
===================  ===========================================================

The builds without the encoder or without erasure support run build_options,
commit_live, random and store_wrap, and the build without erasures also
enc_loopback and enc_length (``test-top-<build>-<test>``).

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

The ingress stall runs also print the worst and mean latency over all their
frames, which must stay at most 1,000 cycles at l = 8 and l = 1. Further runs
cover what the review found: every row at its erasure limit of 32
(``test-measure-rate-l8_era`` with 500 frames, ``-l1_era`` with 1,000, DR-7,
no stall), the latency at l = 8 with 16 erasures per row
(``test-measure-latency-era``), and N = 255 with l drawn from 1 to 8 for
every frame or alternating between 8 and 1 (``test-measure-depths-random``,
``-l8_l1``, ``-l1_l8``). A depth sequence whose beat count is at least its
engine, slot and store terms of the frame-period formula must not stall.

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
every l from 1 to 8, depths 3, 5, 6, 7 straddle beats   random_s1 to s3, galois, hetero
rows of redundancy 1 and 32 in one frame                hetero, hetero_erasures
l changing between frames at full ingress rate          test-measure-depths-*
erasures at a row's limit, overflow, flags ignored      erasures, erasure_overflow
N not a multiple of 16, N = 32 and N = 255              galois, random
clean frame on the fast path                            clean
t = 0 to t_g                                            below_tg, galois
t_g < t <= cap                                          beyond_tg, measure-decode
t > cap                                                 above_cap
each failure cause 1 to 8                               test-root-search, test-eval
causes 9, 10 and 11 at the ports                        erasure_overflow, ambiguous,
                                                        consistent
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
level the slot count keeps that queue from filling, and mutant 28 (APB access
decoded in the setup phase) is caught by a check that a commit with none
running takes no wait state. Mutant 3 changes the reset value of a register
that every job load writes before it is read, so no input sequence can
observe it. Mutant 12 widens the syndrome unit's frame-queue bound, which
the queue never reaches because it has one entry per decode slot and a frame
keeps its slot until its descriptor is taken. They are the two waived rows,
with the reason in the table. No equivalence proof was run for them.

Later RTL changes moved some of the drawn lines. The run follows a row's old
text to its nearest occurrence in the file. The line of mutant 15 (the
ingress accept) is gone since the ingress registers its inputs, so the row
left the table, and mutant 31 was drawn in its place from the same unit.
Where a line was rewritten for the same job, the row moved to the new text
with the same operator: the evaluator and root search rows when those units
were restructured, mutant 18 to the slot list of the store ring, mutant 20
to the egress's verdict-ready term with the hold register, and mutant 26 to
the realigned line of the tracker.
