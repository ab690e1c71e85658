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

The module size is checked with the lint by ``make lint-size``. It counts the
lines of logic of every RTL file as the mutant draw does, that is code lines
without comments, assertions, preprocessor lines and declarations, and fails
a file past 600 lines.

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
                                                        at seven profiles, galois cross-checks.
                                                        Trials: commit rules and radii, builds
                                                        without erasures, the ranking against a
                                                        plain sort, each cause of pass 0 that
                                                        starts a trial, a trial that does not
                                                        fit a row, too few candidates,
                                                        ``f_r + e_k = N - K_r``, the radius with
                                                        flags, fast-path and overflow frames,
                                                        the erasure enable off, heterogeneous
                                                        rows, HDR_TRIAL and each of its rules
                                                        broken, 14 generated sets with REL
                                                        against the generator's ranking and, at
                                                        l = 1, its reedsolo decode of every
                                                        pass, and the rates of
                                                        ``measure-model-trials`` at 200 frames
                                                        per t (1,000 at three t with
                                                        uninformative REL)
test-engine            tk_synth_engine                  2,000 random jobs against the model, l 1
                                                        to 8, lengths 0 to 32, two contexts, out
                                                        of order results, completion bound
test-eval              tk_error_eval                    3,000 jobs against the model, every
                                                        verdict field, bypass outcomes, frames
                                                        whose last pass is a trial, budgets
test-engine-smoke      tk_synth_engine                  designer test against a software copy of
                                                        the algorithm
test-ingress           tk_ingress, tk_ingress_delay,    steering of every lane, length errors,
                       tk_frame_store                   store writes, store close and
                                                        frame_event against the frame plan,
                                                        REL and the trial word of every beat,
                                                        every beat in the ring by the clock it
                                                        reaches the syndrome unit, a model of
                                                        the two accumulator sets that fails a
                                                        start without a free set, store
                                                        read-back, wrappers. The run must
                                                        reach held bank writes, waits for a
                                                        set and first beats refused for room.
test-syndrome          tk_syndrome, tk_ctx_store,       syndromes of every row at l 1 to 8, N 32,
                       tk_trial_select                  250, 255, against a direct evaluation,
                                                        trial lists against the model written to
                                                        CTX_TRIAL ahead of the descriptor, taken
                                                        counts, lists in close order, the
                                                        descriptor delay Y at l 8 and 1, and in
                                                        the random runs trials of 30% of the
                                                        frames after their descriptor, whose
                                                        CTX_MOD words are checked as written and
                                                        read back. The build without erasures
                                                        must never take a trial row.
test-root-search       tk_root_search                   roots, every cause, root beyond N,
                                                        offer within 16 clocks, 24 with an
                                                        outer pass
test-eval-smoke        tk_error_eval                    known error patterns
test-egress            tk_egress                        packing, fixes, policies, status order,
                                                        backpressure, release rule, TRIAL and
                                                        trial erasures in ERASURES
test-tracker           tk_frame_tracker                 order and dispatch with one and three
                                                        engines, backpressure on every port
test-stats             tk_stats                         every counter, clear against increment,
                                                        saturation, trial counter totals
test-regs              tk_regs, tk_gen_table            every refusal reason, the staging copy,
                                                        generator words against a software
                                                        expansion, the bank wait, no wait state,
                                                        trial rules a to e each broken and at
                                                        their edge, random trial words against
                                                        the model, trial registers, with and
                                                        without the encoder and erasures
test-encoder-smoke     tk_encoder                       frames against a software systematic
                                                        encoder, every l, heterogeneous K, full
                                                        rate at l = 1 and 3, wrong lengths, reset
test-hdr_decoder       tk_hdr_decoder                   headers against galois at every l and N,
                                                        up to and past 12 errors, miscorrected
                                                        headers, every check and cap, gaps
                                                        between beats, staged beats of other
                                                        frames and header frames that end on
                                                        beat 0 between headers, resets, the
                                                        fixed latency and start_ready_o,
                                                        HDR_TRIAL against the model's trial
                                                        rules, both erasure builds
test-trial_select      tk_trial_select                  trial lists against ``tkm::select_trials``
                                                        at every l and N, ties at each trial's
                                                        cut, flags with the erasure enable on
                                                        and off, too few candidates, TRIALS 0
                                                        to 3, full rate with no first beat held
                                                        (switches between the largest and
                                                        smallest frames included), backpressure,
                                                        short, long and profile-error closes,
                                                        resets in mid-frame. It prints the
                                                        close-to-list latency with the output
                                                        ready (15 clocks at N = 255, 8 at
                                                        l = 1, N = 32).
test-erasure           tk_erasure                       trial rows beside rows of the syndrome
                                                        unit, CTX_MOD against
                                                        ``tkm::modified_syndromes``, CTX_ERASED
                                                        of syndrome unit rows only, write order,
                                                        four entries kept free, no trial row
                                                        taken while a row waits or a job is
                                                        offered, done pulses, write port
                                                        refusals and stalls, resets. The run
                                                        must reach each of these cases.
test-ctx_store         tk_ctx_store                     every region on both read ports with
                                                        the modified flag clear and set, raw
                                                        reads on the tracker's port, CTX_TRIAL
                                                        rows 0 and 1, priority of the write,
                                                        evaluator and tracker, answers two
                                                        clocks after the request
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
commit_at_end        a second COMMIT swept over 61 clocks across the end of a
                     running commit: each is refused with reason 8 and leaves its
                     entry alone, or is taken as a commit of its own, and the
                     sweep must see both
commit_at_start      a COMMIT swept over 17 clocks across the first beat of a frame on
                     the same profile, whose K it changes: a frame whose first beat
                     is accepted at the switch or before takes the old entry, a
                     later one the new entry
parity_one           profiles whose rows all have ``N - K = 1`` (cap 0) at l = 1,
                     3, 5 and 8: clean frames, one error column, and with erasures
                     on one flag per row or two (overflow)
hdr_random           600 frames, half of them header frames of random codes with up
                     to 12 header errors, half of four committed profiles, errors up
                     to the cap plus 2, erasure flags, HDR_CFG changed every 50 frames,
                     also run in the builds without the encoder or erasures
hdr_correct          ten header frames at each header error count from 0 to 32:
                     corrected up to 12, detected or decoded to another header past
                     it as the model predicts (DR-23)
hdr_rules            a header failing each check of Interface 9.3 in turn at 0, 1, 6
                     and 12 header errors: outcome header with its cause, HDR_ERR
                     and ``irq_o``
hdr_short            ``tlast`` on header beat 0 and on beat 1, inside the data and
                     late, with good and bad headers
hdr_bad_then_good    bad headers, short, long and profile-error frames, each followed
                     at once by a good header frame
hdr_cfg_live         HDR_CFG written every few clocks while 400 header frames flow,
                     at least one write in the clock of a first beat
hdr_disabled         ENABLE 0 with and without the other fields: header frames are
                     profile errors with CAUSE 0, then taken after ENABLE
hdr_cap              HDR_CFG.CAP below, at and above ``t_max`` of the header's code,
                     errors around the applied cap (DR-26)
hdr_switch           header and committed frames in turn while commits switch the
                     committed frames' entry
hdr_slots            l = 1, N = 32 header frames back to back with the data stream
                     held until the ingress stops: at least 16 frames taken (DR-24)
hdr_reset            reset after header beat 0, after beat 1, between the header and
                     the data and after the data, with an HDR_CFG write and a header
                     frame in the first cycle after it
hdr_galois           generator frames with their header (up to 12 header errors),
                     rows against galois decodes
hdr_backpressure     300 header frames of random codes under long stalls on both
                     streams, one in ten cut short, the second half with a sink that
                     takes data only after the frame's record
enc_header           HEADER on encoder frames of the 16 profiles in turn at N = 255
                     with no empty output clock, the output looped into the decoder
                     with every frame clean, then wrong lengths with HEADER, also run
                     in the build without erasures
hdr_cfg_mid          one HDR_CFG write swept from ahead of a header frame's first
                     beat to past its last, with gaps after both header beats, for
                     ENABLE both ways, CAP, POLICY to drop and to 3 and ERASURE_EN
                     both ways: the frame keeps the value of its first beat, and the
                     sweep must land in every beat and gap of the frame, in every
                     build
hdr_priority         frames that meet two or more rows of the outcome table of
                     Interface 9.4 (ENABLE 0, tlast on a header beat, each header
                     check, short or long data, up to 300 beats past the frame): the
                     first row's outcome and cause, no data, its interrupt bit, good
                     frames right behind, in every build
hdr_header_flags     ERASE flags on the header beats on the symbols in error, on all
                     of them, on none and on the others, with ERASURE_EN 0 and 1:
                     up to 12 header errors corrected, 13 to 24 flagged errors never
                     taken as erasures, in every build
hdr_egress_gapless   every egress header beat followed at once by a data beat under
                     random backpressure, and bursts from a held data stream in which
                     a frame whose record left three clocks before the last beat
                     ahead starts on the next clock, with and without headers, in
                     every build
hdr_ingress_b2b      runs of 12 frames back to back: a first beat waits at most one
                     clock behind a 4-beat header frame or a 2-beat committed frame,
                     and none behind a header frame of 5 beats or more, in every
                     build
hdr_ring_full        l = 8, N = 255 header frames with the data stream held: exactly
                     the eight frames that fit in the ring, ``dec_in_tready_o`` back
                     within the frame's egress beats and 16 clocks of the release,
                     in every build
hdr_reset_wait       reset at each clock from header beat 1 to past the header result
                     while the data beats wait for it, and at the egress header beat,
                     held or just taken, with an HDR_CFG access and a header frame in
                     the first cycle after it, in every build
hdr_irq              HDR_ERR under four IRQ_ENABLE patterns and its write one to
                     clear, FRAMES_HEADER cleared by STATS_CLEAR, in every build
hdr_beat_gaps        ``dec_in_tvalid_i`` low for 0, 1, 2, 3 and 7 clocks between
                     header beats 0 and 1 and between beat 1 and the data, in all
                     25 pairs, header frames ending on beat 0 or 1 behind a header
                     in its decode and followed at once by header and committed
                     frames, runs of up to five ending on beat 0, the shortest
                     header frames at full rate with good, correctable,
                     uncorrectable and spare-bit headers and with four headers in
                     the locator window at once, ENABLE turned on and off and
                     HDR_CFG and HDR_TRIAL rewritten while frames go in, and reset
                     between header beats 0 and 1 with header frames after it, in
                     every build
hdr_enc_corner       short encoder header frames, a new profile on every frame or one
                     profile: header beats straight after the last beat ahead and data
                     straight after the header as Architecture 8.4 and 8.5 give them,
                     l = 1 frames of N = 255, 32 and 64 in turn, where a frame also
                     waits for a vector buffer: header beats straight after the last
                     beat ahead and data within the frame period,
                     the same rotation with the sink stalling (content only),
                     HEADER on later beats ignored, HEADER on an uncommitted profile
                     without output, a commit to the profile of a header frame in
                     flight, also run in the build without erasures
enc_hdr_wait         encoder header frames on every frame, each deriving its vectors
                     into the buffer that the frame two ahead releases, behind
                     frames of two to four beats: (1,255), (1,32) and (1,64) in both
                     rotations and 240 frames over ten random codes, header beats
                     straight after the last beat ahead and data no later than
                     Architecture 8.4 gives, every frame against the model and its
                     codes, then the sink stalling (content only), also run in the
                     build without erasures
===================  ===========================================================

The builds without the encoder or without erasure support run build_options,
commit_live, random and store_wrap, and the build without erasures also
enc_loopback and enc_length (``test-top-<build>-<test>``).

4. Targets
==========

The stated targets are measured by the make targets in the next table.

==========================================================  ================================
Target                                                      Make target
==========================================================  ================================
last ingress beat to last egress beat, l = 8, RS(255,223),  measure-latency
no backpressure, at most 1,000 cycles
no ingress stall at l = 8 and l = 1, RS(255,223), 28        test-measure-rate-l8,
column errors, 2,000 frames, egress always ready            test-measure-rate-l1
l = 4, RS(255,223), cap 25: at least 99% decoded for t      measure-decode (reduced),
from 17 to 25, 1,000 frames per t                           measure-decode-full
same profile: fewer than one miscorrection in 20,000        measure-decode (reduced),
frames for t from 26 to 32                                  measure-decode-full
no ingress stall with header frames at l = 8 and l = 1,     test-measure-hdr-rate-l8,
RS(255,223), 28 column errors, header symbols in error at   test-measure-hdr-rate-l1,
28/255, 2,000 frames (500 at l = 8 in ``make test``),       measure-hdr-rate
egress always ready, latency at most 1,000 cycles
header frame period within 10% of the formula of the        test-measure-hdr-period-random,
architecture specification (Sections 6 and 9.3), 400        test-measure-hdr-period-l1_n32,
frames of a random code each, or of l = 1 at N = 32 and 64  test-measure-hdr-period-l1_n64
with random K
==========================================================  ================================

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

The trial decode rates of the model are measured by
``measure-model-trials``, outside CI because it runs for several minutes.
The frames carry no flags. With ideal reliability (REL 0 or 1 on the error
symbols, 2 to 7 elsewhere) it decodes 1,000 frames per t, at l = 1,
RS(255,223), cap 16 with the trials (8, 8), (16, 4), (24, 0) for t from 17
to 24, and at l = 4, RS(255,223), cap 25 with the trials (8, 19), (16, 12),
(24, 6) for t from 26 to 30. At every t at least 99% must be decoded and
none miscorrected. With uninformative reliability (REL drawn from 0 to 7) it
decodes 20,000 frames per t from 25 to 32 at l = 1 and from 26 to 32 at
l = 4, and none may be miscorrected. ``test-model`` runs the same checks
with fewer frames (Section 3.1).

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
COMMIT written in the clock at which a commit ends      commit_at_end
every row of a profile with ``N - K = 1``               parity_one
======================================================  ===========================

The rows on failure causes, policies, depths and lengths are also bins of
the covergroups of Section 8, and the ``TK_COVER`` points of the RTL are
listed in Section 8.5, each with the tests that reach it.

6. Mutants
==========

6.1 Table and Draw
------------------

The mutant table (``dv/mutants/table.csv``) holds one-line RTL faults, each
with its old text, new text and the make target that must catch it. These
are deliberate test bugs. ``make mutants`` applies each to its own copy of
the tree under ``build/mutants`` and runs its test there, and the product is
never changed by them. A failing test kills the mutant. A copy that does not
build, a wall-clock time-out and a test on the known-issue list are no kill.
At most two rows carry a waiver with its reason.

``dv/mutants/draw.py`` draws the rows. It takes the seed and a list of
units, each as ``FILE:TEST[:COUNT]``, on its command line. The candidates of
a unit are its lines of logic on which an operator of the fixed list
applies. ``shuf``, seeded from the seed and the file name, orders the control
lines (valid, ready, state, counters, conditions) and the datapath lines, and
half of each unit's share is taken from control lines. The operator is the
first applicable one in a rotation of the list that starts at the row's id.
New rows are appended with the next ids, existing rows are never changed,
and the new rows are committed before any of them is run. A row leaves the
table only if it does not build or its line is gone.

A unit given without a count gets one row per started 300 lines of logic.
Lines of logic are counted as the draw filters its candidates, before it
looks for an operator. Blank lines, comment-only lines, preprocessor lines,
assertions with every line they span, and lines that begin with
``module``, ``import``, ``parameter``, ``localparam``, ``input``,
``output``, ``logic``, ``typedef`` or ``for`` are not counted.

6.2 First Draw
--------------

Thirty rows (1 to 31) were drawn across the units that existed before the
erasure path, the encoder and the generator table, with counts given by
hand.

The first run killed 26 of 30. Two survivors got new checks: mutant 24 (the
tracker's input ready) is caught by the tracker unit test, because at the top
level the slot count keeps that queue from filling, and mutant 28 (APB access
decoded in the setup phase) is caught by a check that a commit with none
running takes no wait state. Mutant 3 changes the reset value of a register
that every job load writes before it is read, so no input sequence can
observe it. Mutant 12 widens the syndrome unit's frame-queue bound, which
the queue never reaches because it has one entry per decode slot and a frame
keeps its slot until its descriptor is taken. They are the two waived rows,
with the reason in the table. No equivalence proof was run for mutant 12.
The check from reset of Section 6.5 finds mutant 3 different, because the
engine's result fields show the capacity flag in the first clock after a
reset, while ``result_valid_o`` is low, and the check compares every output
on every clock.

Later RTL changes moved some of the drawn lines. The run follows a row's old
text to its nearest occurrence in the file. The line of mutant 15 (the
ingress accept) is gone since the ingress registers its inputs, so the row
left the table, and mutant 31 was drawn in its place from the same unit.
Where a line was rewritten for the same job, the row moved to the new text
with the same operator: the evaluator and root search rows when those units
were restructured, mutant 18 to the slot list of the store ring, mutant 20
to the egress's verdict-ready term with the hold register, and mutant 26 to
the realigned line of the tracker. With the two job entries of the root
search, rows 8, 9 and 10 kept their text and moved to lines 493, 196 and
271 of ``tk_root_search.sv``.

6.3 Erasure and Generator Units
-------------------------------

Rows 32 to 37 were drawn on the erasure units, the errata locator and the
generator units with the seed ``later-units`` and counts from the lines of
logic:

.. code-block:: text

   python3 dv/mutants/draw.py --table dv/mutants/table.csv --seed later-units \
     --unit rtl/tk_erasure.sv:test-syndrome \
     --unit rtl/tk_erasure_capture.sv:test-syndrome \
     --unit rtl/tk_errata_locator.sv:test-eval \
     --unit rtl/tk_gen_expand.sv:test-regs \
     --unit rtl/tk_gen_table.sv:test-regs

The counts of this draw are listed in the next table. The errata locator
also keeps row 5 of the first draw.

=========================  ==============  ==========  ====
Unit                       Lines of logic  Candidates  Rows
=========================  ==============  ==========  ====
tk_erasure                 211             62          1
tk_erasure_capture         92              24          1
tk_errata_locator          426             123         2
tk_gen_expand              140             26          1
tk_gen_table               43              12          1
=========================  ==============  ==========  ====

The outcome of each row is listed in the next table. Every row is killed by
its unit test, and no row is waived, so the table keeps its two waivers.

==  ============================  ================  ==============  =============================
Id  Line                          Operator          Test            Outcome
==  ============================  ================  ==============  =============================
32  tk_erasure.sv:216             zero-to-one       test-syndrome   killed by the reset check
                                                                    (write without a frame)
33  tk_erasure_capture.sv:132     zero-to-one       test-syndrome   killed (CountNeverDrops_A)
34  tk_errata_locator.sv:177      negate-condition  test-eval       killed (values, ReqOffer_A)
35  tk_errata_locator.sv:676      zero-to-one       test-eval       killed (SplitFollowsRequest_A)
36  tk_gen_expand.sv:65           negate-condition  test-regs       killed (ExpandInCommit_A)
37  tk_gen_table.sv:49            negate-condition  test-regs       killed (generator word
                                                                    mismatch)
==  ============================  ================  ==============  =============================

Mutant 32 sets the reset value of the first valid flag of the erasure
pipeline. The stage-1 registers keep the tag of the last group issued before
a reset, which is the last group of a row, so one phantom row reaches the
writer after every reset that follows erasure traffic. The syndrome test
first let it survive, because it reset the unit only once, from random
initial state. The test now resets the unit after drained traffic and at 40
random points in traffic, and checks that the frames in flight are lost
without a write, descriptor or response and that the frames sent from the
first clock after each reset come out as before. Mutant 33 changes a term
that feeds only the capture unit's own assertion, which fails on the first
beat. The kills of 34 to 37 are assertion failures or mismatches against the
software expansion and the model, none a build failure or a time-out. The
unit tests of all six rows pass on the unchanged tree, and each row ran in
8 to 129 s with three rows in parallel.

6.4 Encoder Units
-----------------

Rows 38 to 43 were drawn on the encoder units once their rework was
finished, with the same seed and counts from their lines of logic at that
time. The table was committed alone before any of the new rows was run:

.. code-block:: text

   python3 dv/mutants/draw.py --table dv/mutants/table.csv --seed later-units \
     --unit rtl/tk_encoder.sv:test-encoder-smoke \
     --unit rtl/tk_enc_intake.sv:test-encoder-smoke \
     --unit rtl/tk_enc_lookahead.sv:test-encoder-smoke \
     --unit rtl/tk_enc_plan.sv:test-encoder-smoke \
     --unit rtl/tk_enc_lfsr.sv:test-encoder-smoke \
     --unit rtl/tk_enc_pkg.sv:test-encoder-smoke

The counts of this draw are listed in the next table.

=========================  ==============  ==========  ====
Unit                       Lines of logic  Candidates  Rows
=========================  ==============  ==========  ====
tk_encoder                 132             7           1
tk_enc_intake              186             82          1
tk_enc_lookahead           152             46          1
tk_enc_plan                121             35          1
tk_enc_lfsr                196             51          1
tk_enc_pkg                 63              12          1
=========================  ==============  ==========  ====

The outcome of each row is listed in the next table. Every row is killed by
the encoder unit test on its first run, and no row is waived, so the table
keeps its two waivers.

==  ============================  ================  ==================  ===========================
Id  Line                          Operator          Test                Outcome
==  ============================  ================  ==================  ===========================
38  tk_encoder.sv:209             and-to-or         test-encoder-smoke  killed (frame_done pulse
                                                                        count)
39  tk_enc_intake.sv:128          and-to-or         test-encoder-smoke  killed (ParityInRange_A)
40  tk_enc_lookahead.sv:74        plus-to-minus     test-encoder-smoke  killed (ParityInRange_A)
41  tk_enc_plan.sv:192            negate-condition  test-encoder-smoke  killed (BeatInFrame_A)
42  tk_enc_lfsr.sv:175            negate-condition  test-encoder-smoke  killed (output symbol
                                                                        mismatch)
43  tk_enc_pkg.sv:91              ge-to-gt          test-encoder-smoke  killed (PhaseInRange_A)
==  ============================  ================  ==================  ===========================

Mutant 38 makes the frame-done pulse follow every output beat, and the test
counts those pulses against the frames it checked. Mutants 39 and 40 make
the lookahead unit read a generator row that does not belong to a frame, the
first by starting a derivation whenever no buffer tag matches, with no frame
admitted, and the second by reading past the last row of the profile, so a
parity count out of range reaches the read port. Mutant 41 moves the plan's
cursor on the clocks without a step and holds it on a step, which the LFSR
unit sees as a beat outside its frame. Mutant 42 drops the information
symbols from the LFSR lanes, and every output symbol of an information lane
is compared with the software encoder. Mutant 43 changes the quotient table
that the package builds at elaboration. Every multiple of l then gets a
quotient one short and a remainder of l, so the plan's phase leaves its
range. The kills are assertion failures or mismatches, none a build failure
or a time-out. The unit test passes on the unchanged tree in 32 s, and each
row ran in 106 to 255 s, build included, with three rows in parallel.
6.5 Rows Proved Equivalent
--------------------------

A row whose fault no test can observe is proved equivalent instead of
waived. Its test column names ``mutant-equiv-<module>``, which runs
``dv/mutants/prove_equiv.sh`` in the mutant's copy. The script elaborates
the module from the copy and from the unchanged tree with the assertions
compiled out (``TK_NO_SVA``, as in the proofs), the SRAM macros as black
boxes and the arrays mapped to flops. Where the two elaborated netlists,
written without source locations, are the same text, they are equal and
the row is handled at once. Otherwise eqy proves the two equal. Only a
passing proof handles the row. A difference, an undecided partition, an
error, a missing tool or a run past ``MUTANT_EQUIV_TIMEOUT`` leaves it
unhandled, and ``make mutants`` fails.

Mutant 54 sets ``match`` to 1 in ``rows_by_distance`` of
``tk_egress_pack``, a function that only the assertion
``SameRowByDistance_A`` calls. With the assertions compiled out the two
netlists are the same text, so the row is handled by that comparison,
about two minutes of elaboration on a loaded machine, where the eqy proof
took 548 s to 20 minutes.

A row that changes only a reset value names ``mutant-reset-equiv-<module>``
instead. eqy matches the registers of the two netlists and proves their
next-state functions equal, so it reports every changed reset value as a
difference, whether an output can show it or not. The target runs
``dv/mutants/prove_reset_equiv.sh``, which proves that the outputs of the
two copies are equal on every clock of every input sequence that follows a
reset. Each copy is elaborated as for the syndrome proofs, with the
assertions compiled out, and flattened. Every register with an asynchronous
reset starts at its reset value, so the first clock is the one after a
reset. On later clocks the reset input stays free and acts as a
synchronous input. Both copies are written as AIGs, and the sequential
equivalence check of ABC (``dsec``, induction over matched registers)
proves them equal. Only its line ``Networks are equivalent.`` handles the
row. A difference, an undecided run, a register without an initial value,
an error, a missing tool or a run past ``MUTANT_EQUIV_TIMEOUT`` leaves it
unhandled.

The proof rests on the following conditions, which hold alike in both
copies.

- Registers without a reset, which the datapath uses by design, start at
  zero. A power-up value of these registers that differs between the copies
  is not covered.
- Undefined values of the elaboration, such as a read past the end of an
  array, are zero.
- Every register is clocked by the rising edge of ``clk_i``, and the unit
  holds no SRAM macro. A second clock or a black box fails the run.
- A unit listed in ``dv/mutants/mutants.mk`` as
  ``RESET_EQUIV_SIZES_<module>`` is read with the reduced package of its
  proofs (Section 7.2). The syndrome unit is read with pkg_syndrome. At
  full size its two netlists alone took 698 s, with 750,382 AND gates and
  19,709 flop bits each against 195,628 and 3,941 in pkg_syndrome, and
  the check was stopped without a verdict after another 800 s.

The check was run on copies outside the table to show that it finds a
difference. It found the reset value of the syndrome unit's list word flag
(``list_word_q``) set to 1 different in 333 s and mutant 74 in 470 s, and it
proved an unchanged copy equal in 83 s. Both changed copies also fail
``test-syndrome``.

6.6 Header Frame Units
----------------------

Rows 44 to 66 were drawn with the seed ``header-units`` on the units that
header frames added or changed, once their RTL was complete, with counts
from their lines of logic. The table was committed before any of the rows
was run. Rows 44 to 48 cover the header decoder and the commit rules,
rows 49 to 66 the ingress and its delay buffer, the egress, the encoder, the
register and statistics units, the error evaluator and the syndrome unit.
Units whose header paths the unit tests do not reach are run with a
top-level test (``mutant-top-hdr_random``, ``mutant-top-enc_header``).

Two rows of earlier draws followed their lines. The line of mutant 17 (the
depth index of the lane positions) moved unchanged from ``tk_ingress`` into
``tk_ingress_delay``, and the line of mutant 31 (the ready of the decoder
ingress) gained the terms of the header path, so the row moved to the new
text with the same operator. Both are killed by ``test-ingress``. The line
of mutant 17 later changed again, when the delay buffer came to build the
positions of a running frame apart from those of a starting one for timing.
The row moved to the depth index of the running frame, with the same
operator.

The first run killed 21 of the 23 new rows. Mutant 57 changes the choice of
a free lookahead-vector buffer in the encoder intake, so that a frame
derives into buffer 0 whenever both are unused and evicts the tag of the
other profile. Every output stays correct and only the rate suffers, so the
encoder tests passed. The new test ``enc_reuse`` sends two profiles in turn
and requires every frame after the first two to start at the latency of a
tag hit (8 clocks against 15 to 17 for a frame that derives), and it kills
the row, whose test column now names it. Mutant 54 sits in a function that
only an assertion calls and is proved equivalent (Section 6.5).

6.7 Root Search of Column Groups
--------------------------------

The root search was rewritten to scan only the column groups of the frame
and to hold two jobs. Rows 8 to 10 followed their text to the new lines.
Rows 67 and 68 were drawn with the seed ``root-search-groups`` on the new
RTL (398 lines of logic, two rows) and committed before their run. Both are
killed by ``test-root-search``, as are rows 8 to 10. The changes of the delay
buffer and of the encoder intake kept the text of every row on their lines,
and rows 17, 41 to 43, 49, 56 and 59 were run again on them and killed.

6.8 Trial Erasure Units
-----------------------

Rows 69 to 95 were drawn with the seed ``trial-units`` on the units that
trial erasures added or changed, with counts from their lines of logic, in
two draws. Each draw was committed before any of its rows was run. The
first took the units whose RTL was complete, the second the tracker, the
trial job and the evaluator once their timing changes were in:

.. code-block:: text

   python3 dv/mutants/draw.py --table dv/mutants/table.csv --seed trial-units \
     --unit rtl/tk_trial_select.sv:test-trial_select \
     --unit rtl/tk_root_search.sv:test-root-search \
     --unit rtl/tk_erasure.sv:test-erasure \
     --unit rtl/tk_syndrome.sv:test-syndrome \
     --unit rtl/tk_ctx_store.sv:test-ctx_store \
     --unit rtl/tk_ingress.sv:test-ingress \
     --unit rtl/tk_ingress_delay.sv:test-ingress \
     --unit rtl/tk_hdr_profile.sv:test-hdr_decoder \
     --unit rtl/tk_hdr_correct.sv:test-hdr_decoder \
     --unit rtl/tk_hdr_decoder.sv:test-hdr_decoder \
     --unit rtl/tk_regs.sv:test-regs \
     --unit rtl/tk_profile_check.sv:test-regs \
     --unit rtl/tk_egress.sv:test-egress \
     --unit rtl/tk_stats.sv:test-stats
   python3 dv/mutants/draw.py --table dv/mutants/table.csv --seed trial-units \
     --unit rtl/tk_frame_tracker.sv:test-tracker \
     --unit rtl/tk_trial_job.sv:test-tracker \
     --unit rtl/tk_errata_locator.sv:test-eval \
     --unit rtl/tk_errata_values.sv:test-eval \
     --unit rtl/tk_error_eval.sv:test-eval

The counts of the two draws are listed in the next table. The error
evaluator's wrapper has no line on which an operator applies, so it gave no
row.

=========================  ==============  ==========  ====
Unit                       Lines of logic  Candidates  Rows
=========================  ==============  ==========  ====
tk_trial_select            526             125         2
tk_root_search             424             110         2
tk_erasure                 232             70          1
tk_syndrome                523             154         2
tk_ctx_store               131             35          1
tk_ingress                 293             70          1
tk_ingress_delay           341             93          2
tk_hdr_profile             152             25          1
tk_hdr_correct             144             20          1
tk_hdr_decoder             152             23          1
tk_regs                    355             78          2
tk_profile_check           122             35          1
tk_egress                  423             121         2
tk_stats                   101             30          1
tk_frame_tracker           562             145         2
tk_trial_job               263             49          1
tk_errata_locator          577             176         2
tk_errata_values           478             102         2
tk_error_eval              42              0           0
=========================  ==============  ==========  ====

The first run of the new rows killed 25 of 27 with their unit tests. The
two survivors were handled as follows.

- Mutant 80 changes a bound in ``cap_fits`` of ``tk_hdr_profile``, a
  function that only assertions call. Its test column names
  ``mutant-equiv-tk_hdr_profile``, and the elaborated netlists with the
  assertions compiled out are the same text (Section 6.5).
- Mutant 75 sets the reset value of the syndrome unit's hold flag of a
  CTX_TRIAL write (``list_hold_q``) to 1. The flag is loaded on every clock
  and only gates the drain of a finished set, and no set is finished in the
  clock after a reset, so no input sequence observes it. Its test column
  names ``mutant-reset-equiv-tk_syndrome``, which proves the unit equal to
  the unchanged one from reset (Section 6.5) in 316 s, 64 s of it for the
  two netlists.


7. Formal Proofs
================

7.1 Approach
------------

The decoder is proved unit by unit with SymbiYosys, Yosys reading the RTL
through read_slang. Each proof binds a checker module (``dv/formal``) into
one unit. The checker keeps a shadow of what the unit has accepted (held
slots, the frames in the ring with their beat counts, the arrival order of
slot tags, the jobs in an engine) and compares the unit's outputs with it.
The behaviour of each neighbour is given as assumptions, and every such
assumption is proved as an assertion on the neighbour that provides it, or
is listed in Section 7.5 where it is not.

Yosys proves only immediate assertions and clocked assertions of one
expression, so each property is written once through the macros of
``tk_fv.svh``. In a proof an implication ``a |-> b`` becomes the expression
``!a || b``, and in the simulator it stays a concurrent implication under
``TK_SVA_ON``. In the simulator the neighbour assumptions are checked as
assertions too. Restrictions of scope, such as the reduced profiles, bind no
neighbour and are left out of the simulator.

A proof starts in reset and has no later reset. A proof is unbounded where
PDR or k-induction closes it. A k-induction proves the invariants of its
checker (the ``_I`` properties) together with the properties, and its depth
is the induction length. A bounded run states its depth, and a cover task
of the same checker shows that the depth reaches the wrap of the pointers
named in Section 7.3. A failed, undecided or timed-out task fails ``make formal``.

7.2 Sizes and Cuts
------------------

The RTL is read unchanged. ``reduce_pkg.py`` copies ``tk_pkg`` with the
sizes of the next table into ``build/formal`` and stops when a named
constant is missing, so a renamed constant cannot leave a proof at full size.
A constant that the table does not name keeps its shipped value.

==============  =====  ======  ===========  =======  =========  ===================  ==============================================
Package         SLOTS  SLOT_W  STORE_BEATS  STORE_W  MAX_BEATS  Other                Used by
==============  =====  ======  ===========  =======  =========  ===================  ==============================================
pkg             4      2       32           5        8                               store slots, tracker bounded run, selection unit
pkg_two         2      1       32           5        8                               root search, selection unit bound
pkg_ring        4      2       8            3        4                               store ring
pkg_syndrome    2      1       32           5        4          MAX_PARITY = 4       syndrome unit
pkg_two_rows    2      1       8            3        4          MAX_ROWS = 2         ingress (``DELAY_SPARE`` = 0 and 1), error evaluator, tracker
pkg_three_rows  2      1       8            3        6          MAX_ROWS = 3         ingress wide run (``DELAY_SPARE`` = 0)
pkg_egress      2      1       8            3        4          STATUS_DEPTH = 4     egress, egress packer
shipped         16     4       1,024        10       128                             engine
==============  =====  ======  ===========  =======  =========  ===================  ==============================================

The ring proof and its cover run the store with a base queue of four entries
(parameter ``QUEUE_DEPTH``, 32 as shipped). Four frames of ``MAX_BEATS`` = 4
can claim twice the ring, so the room limit and not the base queue bounds the
claim, as at the shipped size. The engine keeps every width,
because they are local to the module. The tracker runs with three
engines (``NUM_ENGINES = 3``, as shipped), and at two slots with one or two
rows (pkg_two_rows), because a bounded run at eight rows reached only 16
clocks in about 10 minutes. The engine runs at the shipped
size with jobs restricted to l <= 2 and N - K <= 4 (at most 8 steps), and
its checker counters are 4 and 5 bits wide in the proof.

The selection unit keeps every size of its own and frames of up to 255
columns. At four slots three frames of 255 columns fill its ring of 24
groups, so ``start_ready_o`` falls with a slot still free (RingFull_C) and
the ring gating is in the proof. A frame may take any number of beats,
whatever its length, and its profile and trial word keep the commit checks and the trial rules a to c of the architecture
specification, Section 10.3 (StartSaneProfile_M, StartTrialRules_M).

``MAX_PARITY = 4`` limits every row of the syndrome proofs to N - K <= 4 and
takes the elaboration of the unit from about a minute to two seconds. The
syndrome unit does not read ``MAX_BEATS``, so its frames have any length.
A frame that writes syndromes, one with beats that passed the ingress, has
one or two rows (RowsInScope_R). Every other close keeps any profile, so
header error and short-header frames, whose profile is all zero, are in the
syndrome proofs (HeaderErrorLeaves_C).
The ingress proofs limit every committed profile to ``MAX_BEATS`` beats
(ProfileInScope_R), which gives one or two rows, and up to three in the wide
run, where the rows of a three-row frame wrap between beats. At one or two
rows no row wraps, so the wide run is the one that checks the wrap. The
profile of a header is limited in the same way (ResultInScope_R). Header
frames are in every ingress task, proofs and covers alike. The header
decoder is read as a black box whose outputs are held to its contract
(Section 7.4). The decoder answers exactly ``HDR_LATENCY`` clocks after
beat 1, but the proofs let a result come at any clock from one to
``HDR_LATENCY`` clocks after it, so they do not rest on the exact figure.
The ingress proofs set the parameter ``DELAY_SPARE`` of ``tk_ingress`` to
0 (42 as shipped), which sizes the delay buffer for one frame and the end
of the frame ahead, so a frame is taken only while the buffer is empty.
formal-ingress-spare sets it to 1, the smallest value that lets a frame be
taken behind another (a room limit of two entries). Frames that wait in the
delay buffer for an accumulator set are in every ingress task.

The ingress proofs are k-inductions of depth 3. Their invariants tie the
delay buffer to the checker's queue of takes. Every take not yet closed
towards the syndrome unit is in exactly one place, oldest first: the
buffer's output frame (its first entry has left, its close has not), the
frame queue, or the ingress before its first push (TakesInFlight_I,
FirstsQueued_I). The output frame, each queued frame and the ingress's
newest frame carry the slot, base and number of their take
(OutFrameOfTake_I, QueuedFrameOfTake_I, IngressFrameOfTake_I), and the
live entries follow their frame's first entry (EntryChain_I,
TailBeforePush_I). The beats of each take, sent by the buffer or live in
it, stay within its claim and equal the beats the ingress pushed
(BeatsInClaim_I, IngressBeatsKept_I), and the pointers of the entries,
frame queue and result FIFO follow their counts (WriteAfterLive_I,
FrameWriteAfterLive_I, ResultWriteAfterLive_I). Further invariants hold
the ingress stage, the header beats and the store view to the source
frame. The relations of the entries, frame queue and result FIFO to the
frames taken and the headers sent (DelayReadInRange_I, FramesReserved_I,
ReserveBounded_I, HeadersReserved_I, HeadersOwned_I, FirstPushSound_I,
FirstEntrySound_I) are among them. PDR runs with header frames in did not
finish within the time-out of 1,200 s, so the ingress is proved by
induction.

The egress proofs restrict frames to one or two rows,
N - K <= 4 and at most ``MAX_BEATS`` beats (ProfileInScope_R), and reduce
the status FIFO to four entries, which they fill (StatusFull_C). The egress keeps ``MAX_ROWS = 8``,
because its intake reads fixed row indices past the second. Header frames
are in the egress proofs, header error frames included. The packer proof
(formal-egress-header) has no restriction of its own on the profile given
at a start, and only the egress assumptions of Section 7.4 constrain its
inputs.

Datapaths that no property reads are cut to free inputs or left without a
load, so Yosys removes them. The cuts are listed in the next table.

=================  ===================================================================
Unit               Cut
=================  ===================================================================
tk_frame_store     read data and flags (``rsp_data_o``, ``rsp_flags_o``) cut to free
                   values, which leaves the macro wrappers and the data registers
                   without a load
tk_synth_engine    the discrepancy register ``disc_q`` cut to a free value on every
                   clock, which removes Lambda, the auxiliaries and the windows
tk_frame_tracker   syndrome words, Lambda, the descriptor fields and the job fields
                   other than slot, rows, pass and decode flag left without a load,
                   and the trial rows other than slot, row and last. The read data
                   of the located-column macro (``fakeram7_256x256``) is cut to
                   free values, because it reaches only ``eval_o.cols``
tk_trial_select    the list (``list_o``) left without a load, which removes the
                   scores, the counts, the thresholds and the list entries, so the
                   beats may carry any lane map, flags and REL
tk_syndrome        context word, row and kind and the descriptor fields other than
                   the slot left without a load, which removes the syndrome
                   datapath, the result fields and the erasure products. In the
                   erasure build the next row counts of the capture (``count_d``)
                   and the job length of the erasure unit (``issue_count``) are cut
                   to free values on every clock, which removes the flag sort and
                   the lists of erased columns, so a frame may flag any row and a
                   job may take any number of factor groups
tk_ingress         write and beat data, flags and lane map and the frame event left
                   without a load, which removes the data path and the positions of
                   every lane but lane 0. The header decoder and the two data banks
                   of the delay buffer are read as black boxes, so their outputs are
                   free values. The decoder's outputs are then held to its contract
                   by assumptions (Section 7.4)
tk_root_search     the column flags (``zero_q``) cut to free values on every clock,
                   which removes the Chien registers and the column evaluation.
                   The outcome other than slot, pass and cause is left without a
                   load, which removes the column lists. The
                   counts and the checks stay, because they decide whether a job
                   takes an outer pass
tk_error_eval      the verdict other than its slot and the request's slot, row and
                   kind left without a load. The locator's FIFO, root, pair,
                   quad, gamma and Omega registers and the value unit's located
                   erasure flags are cut to free values. The rows task also cuts
                   the value unit's row ready, which removes the value unit, and
                   the verdict task cuts the row handshake's valid and payload,
                   which removes the locator
tk_egress          data, the event record, every status field but the sequence
                   number, HEADER and HDR_FIXED, and every tuser bit but HEADER
                   left without a load, which removes the buffer contents, fixes,
                   erasure values and the symbol path of the packer.
                   formal-egress cuts the packer's beat ready to a free value,
                   which removes the packer, and formal-egress-data cuts the
                   buffer fill count, so a beat can leave the buffer at any time
tk_egress_pack     formal-egress-header proves the packer alone, its inputs free
                   under the egress assumptions (Section 7.4). The window
                   stage's fixes (``win_fix_q``) and the erasure values and ranks
                   of ``u_erasure`` (``win_values_q``, ``win_rank_q``) are cut to
                   free values, so a data beat may take any fix
=================  ===================================================================

Cutting ``disc_q`` lets the solver choose any discrepancy at any step, so the
engine bound holds for every sequence of length changes, the real ones among
them.

7.3 Proofs
----------

The proofs are listed in the next table. Times are wall times of one
``make -j8 formal`` from an empty ``build/formal`` on the eight-core build
machine at a load average of 10 to 18 from other jobs. The whole run took
403 s with the four simulator runs of Section 7.6, and was set by the
engine proof and the evaluator's rows proof (289 s each). That run had
neither formal-egress-header nor formal-egress-header-cover, and the whole
run has not been measured with them. The ingress rows and formal-hdr-decoder
are from a later run of those tasks alone with ``make -j3``, header frames
in every ingress task, at a load average of about 17. In that run
formal-ingress-cover took 160 s, formal-ingress-wide-cover 191 s,
formal-ingress-spare-cover 84 s and formal-hdr-decoder-cover 8 s. The
egress rows are from a later run of the egress tasks, with header frames in
the proofs. In that run formal-egress-cover took 130 s and
formal-egress-header-cover 74 s. The syndrome rows are from the whole run.
After the change to RowsInScope_R (Section 7.2) formal-syndrome,
formal-syndrome-era0, formal-syndrome-bound and formal-syndrome-cover
passed in 6 to 9 s each. The root search rows give the checker of the unit
with two job entries (architecture specification, Section 3.4). In the CI
run of release 1.1 the proof took 86 s and the cover task 21 s.

The rows of the selection unit, the tracker and the root search are from
runs of those tasks with the decode loop of release 1.2, three or four at a
time, at a load average of 15 to 22 from other jobs, so their wall times
are up to twice their process times. formal-trial-select is from a later
run at a load average of about 9, with a process time of 160 s, and took
485 s at 20. The process times were 36 s for formal-trial-select-bound, 76 s for
formal-root-search, 68 s for formal-tracker-bounded and 147 s for
formal-tracker-one.
formal-trial-select-cover took 155 s, most of it in elaboration,
formal-tracker-cover 36 s and formal-root-search-cover 40 s.

=========================  ==================================================  ===============  ========
Target                     Properties                                          Kind             Time
=========================  ==================================================  ===============  ========
formal-store-slots         a slot is offered and taken only while free, and    unbounded (PDR)  6 s
                           only below SLOTS (OfferFreeSlot_A,
                           TakeFreeSlot_A, OfferSlotRange_A)
formal-store-ring          no live beat of the ring is overwritten             k-induction,     96 s
                           (WriteOutsideLive_A), a frame's base follows the    depth 6
                           last beat written (BaseAfterLastWrite_A), at most
                           QUEUE_DEPTH frames in the ring (FramesBounded_A),
                           an offer stays until taken (OfferHeld_A), the
                           claim inside the ring (ClaimInRing_I) and over
                           every written beat (ClaimCoversWrites_I)
formal-ingress             closes in the order of takes, each once, with the   k-induction,     94 s
                           slot of the take (CloseInTakeOrder_A,               depth 3
                           FirstBeatOfTake_A, BeatOfTake_A), numbered from
                           reset (CloseNumbered_A), the store close two
                           clocks after the last beat and inside the open
                           claim (StoreCloseAfterLastBeat_A,
                           StoreCloseOpenFrame_A), each close to the
                           syndrome unit at or after its store close, with
                           no more frames between the two than taken
                           (CloseAfterStoreClose_A, StoreAheadOfTakes_A),
                           the claim of each take (ClaimOfProfile_A) and
                           the writes of each frame (WritesOfFrame_A), no
                           beat from a frame without writes
                           (QuietFrameSendsNothing_A) or from a header
                           error frame (HeaderErrorSendsNothing_A), a
                           profile error exactly for a take without claim
                           (ProfileErrorUnclaimed_A), no overflow of the
                           delay buffer's entries, frame queue and result
                           FIFO (DelayEntryRoom_A, DelayFrameRoom_A,
                           DelayResultRoom_A), header beats as the header
                           decoder assumes them (HeaderStartWhenReady_A,
                           HeaderFirstWhenClosed_A, HeaderSecondWhenOpen_A)
                           with at most ``SLOTS`` awaiting a result
                           (HeadersBounded_A), and what the store and the
                           syndrome unit assume of the ingress
                           (Section 7.4), at one or two rows, header frames
                           included
formal-ingress-wide        the properties of formal-ingress at up to three     k-induction,     192 s
                           rows                                                depth 3
formal-ingress-spare       the properties of formal-ingress with               k-induction,     152 s
                           ``DELAY_SPARE`` = 1, where a frame can be taken     depth 3
                           behind another
formal-hdr-decoder         ``start_ready`` of the header decoder stays high    unbounded (PDR)  7 s
                           until a beat 0 (StartReadyHeld_A)
formal-syndrome            every context write, raw or from the erasure        k-induction,     51 s
                           unit, names a slot held by a frame in the unit      depth 4
                           (WriteOwnSlot_A) and closed there
                           (WriteClosedFrame_A), or the slot of a trial job
                           from its first row to its done pulse, whose writes
                           come from trial rows alone (TrialWriteSlot_A),
                           one done pulse per trial job after its last row
                           (TrialDoneOfJob_A), descriptors in close order
                           and never more than the closes
                           (DescInCloseOrder_A), with trial rows on slots
                           past their descriptor, CTX_TRIAL words only of the
                           list at the head (TrialWriteOfList_A), and a
                           frame with trials in use offered after its list
                           (DescAfterList_A)
formal-syndrome-era0       the same in the build without erasures              unbounded (PDR)  23 s
formal-syndrome-bound      with the store and tracker always ready, the head   unbounded (PDR)  22 s
                           descriptor leaves within 5 clocks
                           (DescWithinBound_A), build without erasures
formal-engine              each context offers its result within               unbounded (PDR)  289 s
                           2 * steps + 8 clocks of its last syndrome word,
                           with both contexts in use (ResultInBudget_A), a
                           result only for a loaded job (ResultOwnJob_A,
                           ResultKnownSlot_A), no load into two busy
                           contexts (LoadWithRoom_A)
formal-tracker-bounded     order port and evaluator port in arrival order      bounded,         124 s
                           (OrderInArrival_A, EvalInArrival_A), decode flag    17 clocks
                           kept (EvalDecodeFlag_A), a decoded frame released
                           only after the outcome of its last pass, with
                           that pass (EvalFinal_A, EvalPass_A), engine jobs
                           once per pass, only for a tracked frame in its
                           dispatch stage and to one engine at a time
                           (LoadTracked_A, LoadOnce_A, LoadOneEngine_A), with
                           the rows past l at length 0 (LoadRowsQuiet_A), a
                           search job only after the engine result of its
                           pass, with that pass (LocateAfterResult_A,
                           LocatePass_A), trial rows and the trial job's
                           reads only after a failed outcome whose next
                           trial fits, up to the last row (RowInTrial_A,
                           TrialReadInTrial_A), rows in order with the last
                           at row l - 1, one trial job at a time
                           (RowInOrder_A, RowsOneJob_A), CTX_MOD reads only
                           in the dispatch or engine stage of the slot's pass
                           (LoadReadInPass_A), queues bounded, engine results
                           always taken (ResultAlwaysTaken_A), at two slots
                           and one or two rows
formal-tracker-one         the same with one frame in the tracker at a time    bounded,         159 s
                           (OneFrame_R), which reaches the rows of a first     28 clocks
                           trial
formal-tracker-bmc         the same at four slots and up to eight rows         bounded,         33 s
                                                                               10 clocks
formal-tracker-pdr         the same at two slots and one or two rows, by PDR,  undecided        time-out
                           which proves OrderInArrival_A, OrderBounded_A,
                           EvalBounded_A, LoadOneEngine_A and
                           ResultAlwaysTaken_A and leaves the others open
                           after 21 minutes. It runs outside CI (a known
                           issue)
formal-trial-select        one list per close, in close order, with the slot   unbounded (PDR)  176 s
                           of the close, and no list without a close
                           (ListInCloseOrder_A), a list held until taken
                           (ListHeld_A), ``start_pair_ready_o`` only with
                           ``start_ready_o`` (PairReadyWithReady_A), at most
                           ``SLOTS`` frames in the unit (FramesBounded_A), at
                           four slots
formal-trial-select-bound  the oldest close gets its list within 15 clocks of  bounded,         68 s
                           its close or of the list ahead being taken, clocks  30 clocks
                           with a list offered not counted (ListInBudget_A),
                           at two slots
formal-root-search         each job's outcome leaves once, in acceptance       unbounded (PDR)  132 s
                           order, with its slot and pass (LeaveInOrder_A,
                           LeavePass_A), against a shadow of four jobs, the
                           cause of a decoded job one of the engine and
                           search causes (LeaveCause_A), at most two jobs
                           held (TwoJobsHeld_A), offered within 21 clocks of
                           its acceptance or of the leave of the job ahead
                           (OfferInBudget_A)
formal-error-eval-rows     every row item belongs to the oldest unfinished     unbounded (PDR)  289 s
                           frame, with its slot (RowInOrder_A), at most two
                           frames in the locator (LocatorBounded_A), first
                           and skip rows well formed (RowFirstOpens_A,
                           RowSkipAlone_A)
formal-error-eval-verdict  each verdict carries the slot of its frame's first  unbounded (PDR)  38 s
                           row, one frame at a time (VerdictInOrder_A,
                           ValuesBounded_A)
formal-egress              one status record per frame of the order port,      k-induction,     35 s
                           header error frames included, in arrival order      depth 4
                           (VerdictForFrame_A, StatusPending_A,
                           StatusInOrder_A), with HEADER and HDR_FIXED of
                           the frame's descriptor (RecordHeader_A), store
                           reads of each frame in order (ReadInOrder_A), one
                           release per frame in order after its reads and
                           verdict (ReleaseInOrder_A), one slot release per
                           verdict while held (SlotReleaseHeld_A,
                           SlotReleaseInOrder_A), at most SLOTS frames
                           queued (OrderWithRoom_A)
formal-egress-data         data frames in verdict order (DataFrameAhead_A),    k-induction,     151 s
                           each of ``ceil(sum K_r / 16)`` beats, after one     depth 2
                           header beat for a header frame, with tlast on the
                           last (DataBeatCount_A), HEADER on the first beat
                           of a header frame and on no other beat
                           (HeaderBeatFirst_A), at the header beat the
                           profile given at the packer's last start is the
                           frame's (HeaderWordSent_A), the packer's input
                           assumptions (StartClosed_A, HeaderAlone_A,
                           HeaderAfterLast_A, HeaderProfileClear_A,
                           InputWithRoom_A, HeaderBeforeBeats_A), the
                           properties of formal-egress with the packer in
formal-egress-header       each header beat leaves the packer once, in         k-induction,     102 s
                           order, with the PROF_CFG, PROF_DIM0 and PROF_DIM1   depth 2
                           layout of the profile of the packer's last start,
                           K at 0 past l, ERASE at 0 and no tlast
                           (HeaderWord_A), MARK kept over a frame
                           (MarkKept_A), under the packer's input
                           assumptions (StartClosed_M, HeaderAlone_M,
                           HeaderAfterLast_M, HeaderProfileClear_M,
                           InputWithRoom_M, HeaderBeforeBeats_M)
=========================  ==================================================  ===============  ========

The cover tasks (``formal-store-cover``, ``formal-ingress-cover``,
``formal-ingress-wide-cover``, ``formal-ingress-spare-cover``,
``formal-hdr-decoder-cover``, ``formal-syndrome-cover``,
``formal-engine-cover``, ``formal-tracker-cover``, ``formal-trial-select-cover``,
``formal-root-search-cover``, ``formal-error-eval-cover``,
``formal-egress-cover`` and ``formal-egress-header-cover``) must reach
every cover point of their checker, so a vacuous assumption fails the run.
Their results are listed in the next table, with the step at which each
point was reached (ingress steps at one or two rows, then at three).
formal-ingress-spare-cover reaches every ingress point of one or two rows
as well, at the same steps except FrameWriteSecondTurn_C (10) and
FrameReadSecondTurn_C (11), and TakeBehindFrame_C, which only a buffer
with a spare entry can reach.

==========================  ==================================================  =======
Cover point                 Meaning                                             Step
==========================  ==================================================  =======
ShortClaimReturned_C        a close that gives back unwritten beats (store)     4
WriteBeyondRoom_C           a write past the room limit of an offer             9
AllSlotsHeld_C              every slot of the store held (pkg_ring)             10
QueueWrap_C                 a take at the base queue's first entry again        11
RingWrap_C                  a write at the last ring position                   11
ProfileErrorClosed_C        a profile-error frame closed by the ingress         5, 5
OneBeatFrame_C              first beat and close in one clock                   5, 5
ShortClaimClosed_C          an ingress close that gives back unwritten beats    5, 5
CloseWithTake_C             last write, close and next take in one clock        6, 6
CloseHeldBack_C             a close to the syndrome unit later than two clocks  6, 6
                            after the last beat
StartHeldBack_C             a first beat to the syndrome unit later than two    6, 6
                            clocks after its accept
LongFrameClosed_C           a long frame closed                                 7, 7
FullFrameClosed_C           a frame of ``MAX_BEATS`` beats                      8, 10
TwoRowsClosed_C             a two-row frame closed                              8, 8
RowWrapClosed_C             a three-row frame, rows wrapping between beats      10
SecondTurn_C (ingress)      the take queue wraps twice                          11, 11
RingWrap_C (ingress)        a write at the last ring position                   12, 12
HeaderDisabledClosed_C      a header frame closed as a profile error while      5, 5
                            HDR_CFG.ENABLE is 0
ShortHeaderClosed_C         a header frame ended on a header beat, closed with  5, 5
                            its whole claim returned
HeaderClaimReturned_C       a header frame's store close giving back the part   7, 7
                            of its claim it did not write
HeaderErrorClosed_C         a header error frame closed                         8, 8
HeaderHeldBack_C            a header frame's close held in the delay buffer     8, 8
                            past its store close
TwoHeadersPending_C         two headers awaiting their results                  8, 8
HeaderFrameClosed_C         a header frame closed with its beats sent           9, 9
RingSecondTurn_C (ingress)  a second write at the last ring position            20, 20
EntryWriteSecondTurn_C      a second write at the delay buffer's last entry     19, 23
EntryReadSecondTurn_C       a second read of the delay buffer's last entry      20, 24
FrameWriteSecondTurn_C      a second write at the frame queue's last place      12, 12
FrameReadSecondTurn_C       a second read of the frame queue's last place       14, 14
ResultWriteSecondTurn_C     a second header result at the FIFO's last place     14, 14
ResultReadSecondTurn_C      a second header result read from the FIFO's last    15, 15
                            place
TakeBehindFrame_C           a frame taken while the delay buffer holds another  5
                            (``DELAY_SPARE`` = 1)
ReadyDrops_C                the header decoder's ``start_ready`` falls after a  3
                            beat 0
ReadyKept_C                 ``start_ready`` held over a clock without a beat 0  3
ReadyReturns_C              ``start_ready`` back after the gap of a beat 0      6
AllSlotsOwned_C             both slots held by frames in the syndrome unit      4
HeaderErrorLeaves_C         a header error frame with zero profile leaves the   4
                            syndrome unit
WriteAfterReuse_C           a context write after the close queue wraps         6
DescWaitsOnErasure_C        a drained head frame held back by erasure writes    6
BothContexts_C              both engine contexts past their last word           6
BothLongest_C               the same with 8 steps in each                       8
OutOfOrder_C                the later job's result taken first                  6
AllSlotsTracked_C           every slot in the tracker (pkg_two_rows)            4
TagWrap_C                   the arrival queue wraps                             5
SecondTurn_C                the arrival queue wraps a second time               8
FailedFinal_C               a decoded frame released after a failed pass that   14
                            starts no trial
TrialRead_C                 the first CTX_TRIAL read of a trial job             15
TrialRowHeld_C              a trial row held by the erasure unit                23
TrialRowsSent_C             the last row of a trial job taken                   23
TrialLoaded_C               the engine job of a trial loaded                    27
PairStart_C                 first beats in two clocks in a row (selection)      4
AllSlotsHeld_C (selection)  every slot held by a frame in the selection unit    6
RingFull_C                  ``start_ready_o`` low with a slot free, the ring    6
                            full with three frames of 255 columns
HeldList_C                  a list held under backpressure                      7
BareList_C                  the list of a close without beats taken             7
FullList_C                  the list of a frame of 255 columns taken            8
ListsBackToBack_C           lists taken in two clocks in a row                  8
SecondTurn_C (selection)    a list leaves at the end of the close queue's       16
                            second turn
LongestWait_C (selection)   a close waiting 14 clocks for its list              18
HeldOffer_C                 a root search offer held under backpressure         3
BypassLeaves_C              a bypassed job leaves the root search               3
TrialLeaves_C               the outcome of a trial pass leaves the root search  3
SecondTurn_C (root)         a job leaves at the end of the checker queue's      10
                            second turn
DecodeLeaves_C              a decoded job leaves the root search                6
LongestWait_C               a root search job waiting 20 clocks for its offer   23
LocatorFull_C               two frames in the evaluator's locator               4
HeldVerdict_C               a verdict held under backpressure                   8
SkipLeaves_C                a skipped frame leaves the evaluator                8
FactorGroups_C              a row with more than 4 erasures, two factor groups  11
DecodedLeaves_C             a decoded two-row frame leaves the evaluator        13
SecondTurn_C (eval)         a verdict leaves at the end of the checker queue's  29
                            second turn
QueueFull_C                 SLOTS frames between order and release (egress)     5
ShortFrameRecord_C          verdict of a short, long or profile frame           7
RecordWithoutData_C         verdict of an accepted frame without data (drop)    7
HeaderErrorRecord_C         verdict of a header error frame at the egress       7
HeaderWithoutData_C         verdict of a decoded header frame without data      7
                            (drop)
ReleaseBeforeData_C         store release while data frames still wait          9
RingSecondTurn_C            second read at the last ring position               10
HeaderBeatOut_C             a header beat leaves the egress                     12
TwoDataFrames_C             a data frame ends with another one behind it        15
QueueWrap_C (egress)        fourth release, the queue pointers wrap             16
TagWrap_C (egress)          eighth response, the read tags wrap                 16
HeaderThenCommitted_C       a committed frame's first beat right after a        16
                            header frame's last
CommittedThenHeader_C       a header beat right after a committed frame's last  16
                            beat
StatusFull_C                data held off while the status FIFO is full         18
OutputWrap_C                eighth output beat, the output FIFO wraps           21
TwoHeadersWaiting_C         two header beats in the packer                      5
HeaderWordOut_C             a header beat leaves the packer                     7
HeaderAfterLast_C           a header beat right after a frame's tlast           7
==========================  ==================================================  =======

Every proof but formal-tracker-bounded, formal-tracker-one,
formal-tracker-bmc and formal-trial-select-bound is unbounded, so each
holds over
every turn of the slots, queues and pointers of its size. The covers show
that the assumptions let them wrap. The k-induction proofs close through
invariants (the ``_I`` properties) that tie a shadow of the checker to the
unit's own pointers and queues: in the ring proof the beats written per
frame and the newest frame's claim, in the syndrome proof the frame queue,
drain pointer, row counter, accumulator sets and erasure job queue, in the
ingress proofs the delay buffer's entries, frame queue, result FIFO and
output frame, the ingress stage and the store view (Section 7.2), and in
the egress proofs the order queue, read tags, status FIFO and output FIFO.
The egress checker takes the header beat of a header frame as beat 0 of the
frame, ahead of its data beats. HeaderDue_I, HeldHeader_I and
OutFifoHeader_I, with the header terms of the stage and merge invariants,
tie ``header_due_q``, ``held_start_q.header`` and the header flag of the
window, fix and compaction stages and of the output FIFO to this model, and
PackFresh_I backs HeaderBeforeBeats_A. In the packer proof the invariants
tie the header words, in order, to the window, fix and compaction stages
and the output FIFO, the carry to the end of a frame and MARK to the beats
in flight, and Fresh_I holds the packer's column index at 0 from a start to
the frame's first data beat, the packer's side of HeaderBeforeBeats_M. The
egress checker forms its products by l from shifts and sums at one or two
rows, so no multiplier enters the solver. The restrictions that kept header
frames out of the egress proofs (OrderCommitted_R, VerdictCommitted_R) and
the invariants that held the packer free of header beats (NoHeaderDue_I,
HeldNoHeader_I) are removed.
A PDR run of the whole egress was still open at frame 45 after 265 s and a
bounded run reached step 17 in 90 s, which is why the egress is proved by
induction. The evaluator is proved in two parts joined at its row handshake,
because one PDR run of the whole unit was open at frame 17 after 210 s. The
content of the header beat is proved in two parts in the same way, joined
at the packer's input (Section 7.4).

The first trial of a frame reads CTX_TRIAL at clock 15 at the earliest
(TrialRead_C), sends its last row at clock 23 (TrialRowsSent_C) and loads
an engine at clock 27 (TrialLoaded_C). formal-tracker-bounded therefore
checks pass 0 of every frame, the decision after its outcome and the first
reads of a trial job with two frames in the tracker, and
formal-tracker-one the rows of the first trial and its engine load with one
frame. No bounded run reaches the outcome of a trial. PDR on the tracker's
properties at two slots and two rows was still open after 21 minutes (task
``prove``, formal-tracker-pdr, outside CI), and with one frame at a time after 15 minutes
(task ``passes``). Each further clock of the bounded runs takes about
twice as long as the clock before at two slots, and one and a half times
with one frame. The selection unit's bound runs bounded, because PDR was
still open after 15 minutes at two and at four slots. Its cover reaches
the longest wait of 14 clocks at clock 18, within the 30 clocks of the run.

7.4 Composition
---------------

Frame order and count are proved link by link from the decoder ingress to
the egress, each link at its reduced size and each assumption of a link
either proved on the neighbour that provides it or listed in Section 7.5.
The chain is listed in the next table, in the order a frame passes it.

==================  ===================================================  =========================
Link                What the proof gives the next link                   Proof
==================  ===================================================  =========================
store slots         a slot is offered and taken only while free          formal-store-slots
ingress             closes leave in the order of takes, each exactly     formal-ingress,
                    once, with the slot of the take and numbered from    formal-ingress-wide,
                    reset, header frames included. The store close       formal-ingress-spare
                    comes two clocks after the last beat, and the close
                    to the syndrome unit in that clock or later. Writes
                    stay inside the claim from its base, and beats to
                    the syndrome unit inside the claim of their take
store ring          no live beat is overwritten, a frame's base follows  formal-store-ring
                    the last beat written
syndrome unit       descriptors leave in close order, never more than    formal-syndrome,
                    the closes; context writes only for a frame closed   formal-syndrome-era0,
                    in the unit; without erasures every close leaves     formal-syndrome-bound
                    within 5 clocks once the tracker is ready
selection unit      one list per close, in close order, with the slot    formal-trial-select,
                    of the close, never a list without a close, held     formal-trial-select-bound
                    until taken; the oldest close's list within 15
                    clocks of its close or of the list ahead being
                    taken
tracker             order port and evaluator port in arrival order,      formal-tracker-bounded,
                    each frame once; one pass at a time per slot,        formal-tracker-one,
                    engine jobs once per pass, search jobs after the     formal-tracker-bmc
                    engine result of their pass, trial rows only in the
                    slot's trial stage, the release after the final
                    outcome, the pass carried to the root search and
                    the evaluator
engines             each result within its bound, only for a loaded job  formal-engine
root search         each job's outcome once, in acceptance order, with   formal-root-search
                    its slot and pass and a cause of the engine or the
                    search, within 21 clocks of its acceptance or of
                    the leave of the job ahead
error evaluator     each verdict once, in acceptance order, with the     formal-error-eval-rows,
                    slot of its frame                                    formal-error-eval-verdict
egress              one status record per frame of the order port, in    formal-egress,
                    arrival order, header frames included, with HEADER   formal-egress-data,
                    and HDR_FIXED of the frame; data frames in the same  formal-egress-header
                    order with their beat counts, the header beat of a
                    header frame first and in the layout of its
                    profile; reads, store release and slot release once
                    per frame, in order
==================  ===================================================  =========================

The ingress numbers its closes from reset (CloseNumbered_A) in take order
(CloseInTakeOrder_A). The syndrome unit keeps close order
(DescInCloseOrder_A), and the selection unit gives one list per close in the
same order (ListInCloseOrder_A). The tracker keeps arrival order on the
order port (OrderInArrival_A) and on the evaluator port (EvalInArrival_A),
and releases a decoded frame only after the outcome of its last pass
(EvalFinal_A). Inside the loop the root search answers each job once, in
acceptance order, with its slot and pass (LeaveInOrder_A, LeavePass_A). The
evaluator keeps acceptance order (VerdictInOrder_A). The egress therefore
receives on its order port the frames in ingress order, which it assumes as
OrderInArrival_M, and its verdicts in the same order, which it assumes as
VerdictInOrder_M. From these it proves one status record per frame, in
order, and the data frames in the same order with ``ceil(sum K_r / 16)``
beats each. Order and count therefore hold from ingress to egress at the
sizes of Section 7.2 (two slots, frames of at most four beats, one or two
rows, N - K <= 4), for safety: what leaves is an in-order prefix of what
entered, with nothing lost or duplicated in between. Because the tracker's
link is bounded with the decode loop, the chain past the syndrome unit holds
only within the tracker's bounds. That every frame eventually leaves is not
proved for the whole chain (Section 7.5).

Header frames are in every link of the chain. The ingress proofs take
them with the rest, header error, short-header and disabled-header frames
included, so their takes, writes, starts, beats and closes towards the
syndrome unit are in take order like those of committed-profile frames.
The syndrome proofs take every frame with beats at one or two rows,
whatever its header flag, and header error and short-header frames, whose
profile is all zero (Section 7.2). The tracker, root search and evaluator proofs put no
restriction on the header flag, which they leave without a load. At the
egress, header frames are proved with the rest.

Every link but the tracker is proved unbounded at its reduced size, by PDR
or by k-induction (Section 7.3): the store, the ingress at one or two rows,
at three rows and with one spare entry, the syndrome unit, the selection
unit's order, the engines, the root search, the evaluator and the egress.
The tracker is proved bounded, for 17 clocks at two slots, 27 with one
frame at a time and 10 at four slots, and the selection unit's list bound
for 30 clocks at two slots.

The content of the header beat is proved in two parts joined at the packer's input, as the
evaluator is joined at its row handshake. formal-egress-data proves that at
each header beat the profile given at the packer's last start is the
frame's (HeaderWordSent_A), and formal-egress-header that the packer sends
the header word of that profile (HeaderWord_A). What the packer's proof
assumes of the egress (StartClosed_M, HeaderAlone_M, HeaderAfterLast_M,
HeaderProfileClear_M, InputWithRoom_M, HeaderBeforeBeats_M),
formal-egress-data proves under the same names ending in ``_A``.

The neighbour assumptions of each link are proved as follows.

- The ingress proves, under the same names ending in ``_A``, what the store
  assumes of it (TakeOffered_M, WriteConsecutive_M, ClaimAtMostFrame_M,
  WriteOpenFrame_M, WriteInsideClaim_M) and what the syndrome unit assumes of
  it (StartWhenReady_M, StartWhenClosed_M, BeatInFrame_M, CloseOwnSlot_M,
  CloseFirstSlot_M, CloseSaneProfile_M). It assumes of the store that an
  offer stays until it is taken (OfferHeld_M, proved as OfferHeld_A in
  formal-store-ring) and that the base is the position after the last write
  (BaseAtNextWrite_M, proved as BaseAfterLastWrite_A). It assumes of the
  syndrome unit that ``start_pair_ready`` comes only with ``start_ready``
  (PairReadyWithReady_M, proved as PairReadyWithReady_A in formal-syndrome).
  The delay buffer can hold several frames between their take and their
  close to the syndrome unit. A slot is offered only while fewer than
  ``SLOTS`` frames are in that span (SlotHeldToClose_M), which follows from
  OfferFreeSlot_A in the store and the slot release after the verdict
  (SlotReleaseHeld_A in formal-egress).
- The header decoder is a black box in the ingress proofs, and the ingress
  assumes its contract (architecture specification, Section 9.1):
  ``start_ready`` stays high until a beat 0 (HeaderReadyHeld_M), a result
  comes only while a header is awaiting one, one per beat 1 and in order
  (ResultForHeader_M), the oldest header gets its result within
  ``HDR_LATENCY`` clocks of its beat 1 (ResultInLatency_M), and a result of
  cause 0 carries a profile that passes the commit checks
  (ResultProfileSane_M). HeaderReadyHeld_M is proved as StartReadyHeld_A
  in formal-hdr-decoder. Its checker keeps the same register as the
  ingress checker (``start_ready`` high and no beat 0 in the clock before)
  and asserts ``start_ready`` in the clock after, and StartReadyHeld_A of
  ``tk_hdr_decoder`` checks the same in every simulation. The proof reads
  the decoder with its locator units, correction and profile stage cut to
  free values, because ``start_ready`` rests on the gap counter alone. No
  proof gives the other three. test-hdr_decoder checks every result in
  order at exactly ``HDR_LATENCY`` clocks and ``start_ready`` high from
  ``HDR_GAP`` clocks after each beat 0, and FixedLatency_A of
  ``tk_hdr_decoder`` checks the latency in every simulation. The profile
  of each good header is compared with the model there, and its rows,
  length and dimensions pass the checks of ``tk_profile_check``. In turn the ingress proves what the decoder
  assumes of its beats (StartWhenReady_A, FirstWhenClosed_A and
  SecondWhenOpen_A of ``tk_hdr_decoder``) as HeaderStartWhenReady_A,
  HeaderFirstWhenClosed_A and HeaderSecondWhenOpen_A.
- The store's StartFreeSlot_M and CloseFreeSlot_M of the syndrome unit follow
  from FirstBeatOfTake_A and CloseInTakeOrder_A in the ingress, TakeFreeSlot_A
  in the store, and the slot staying held until the egress releases it after
  the frame's verdict (SlotReleaseHeld_A in formal-egress).
- The selection unit takes the beats and closes of the syndrome unit and
  assumes the same of them as the syndrome unit does (StartWhenClosed_M,
  BeatInFrame_M, CloseOwnSlot_M, CloseFirstSlot_M), which the ingress
  proves. Its start contract (StartWhenReady_M), a first beat only in the
  clock after ``start_ready_o``, or after ``start_pair_ready_o`` when that
  clock carried a first beat, is kept by the ingress, which grants a first
  beat only when both units are ready, and no proof gives it. A slot is
  taken again only once its list has been taken (StartFreeSlot_M,
  CloseFreeSlot_M), because the syndrome unit takes the list before it
  offers the frame's descriptor and the slot comes back only after the
  verdict (SlotReleaseHeld_A). The syndrome unit's side is open. The
  profile at a first beat passes the commit checks (StartSaneProfile_M), as
  ProfileSane_M of the ingress, and the trial word keeps the trial rules
  (StartTrialRules_M), which the register unit and the header decoder
  enforce and no proof gives (Section 7.5).
- The tracker assumes distinct tags (DescSlotFree_M), which the store's slot
  proof and the egress's slot release give, and a decoded frame with a
  sane profile and no more flags in a row than its redundancy
  (DescSane_M), the profile from CloseSaneProfile_A and the flag count
  open. The engines receive only jobs of tracked frames in their dispatch
  stage, once per pass, with the rows past l at length 0 (LoadRowsQuiet_A,
  assumed as JobUnusedRows_M), and get their results taken on every clock
  (ResultAlwaysTaken_A, assumed as ResultAlwaysTaken_M). Each engine
  returns each result within its bound and only for a job it holds, after
  the job's last syndrome word, which the tracker assumes
  (ResultLoaded_M). The root search answers only a job it holds, with its
  pass (OutcomeSearched_M, from LeaveInOrder_A and LeavePass_A, which give
  acceptance order as well) and a cause of the engine or the search
  (OutcomeCause_M, from LeaveCause_A). The erasure unit reports a trial
  only after its last row (DoneAfterRows_M), which no proof gives.
- The evaluator's rows task gives the verdict task its inputs
  (RowFirstOpens_A and RowSkipAlone_A, assumed as RowFirstOpens_M and
  RowSkipAlone_M). A decoded job has 1 to ``MAX_ROWS`` rows
  (DecodeRows_M), which follows from CloseSaneProfile_A in the ingress with
  the decode flag carried by the tracker to the evaluator port
  (EvalDecodeFlag_A).
- The egress releases a frame's store beats once, in order, after its reads
  and its verdict (ReleaseInOrder_A), returns each slot once while it is
  held (SlotReleaseHeld_A, SlotReleaseInOrder_A), which the store assumes
  as ReleaseHasFrame_M and SlotReleaseHeld_M, and holds at most ``SLOTS``
  frames from order to release (OrderWithRoom_A), the egress side of the
  store's FramesPerSlot_M.
- The egress assumes frames on its order port in arrival order with free
  slots (OrderInArrival_M, OrderSlotFree_M). VerdictInOrder_M takes its
  order from the tracker's EvalInArrival_A and the evaluator's
  VerdictInOrder_A. The descriptor fields that it compares with the order
  port, the base, ingress verdict, l and K of each row, and now also the
  header flag, HDR_FIXED, N, cap, erasure enable and policy, are carried
  unchanged to the verdict, which no proof gives (Section 7.5). The outcome
  following the ingress verdict (VerdictOutcome_M), ING_HEADER to
  OUT_HEADER included, is open and checked in simulation. K = 0 at and past
  l in a header frame's profile (HeaderRowsClear_M) is given by
  ``tk_hdr_profile`` and checked only in simulation. OrderProfileLegal_M and
  ResponseRequested_M are open (Section 7.5).

A write or a close in the clock of a take belongs to the frame before.

7.5 Open Items
--------------

The following are not proved and are checked only in simulation, where
every property of the checkers runs as an assertion (Section 7.6):

* the register unit's profiles passing the commit checks (ProfileSane_M of
  the ingress and OrderProfileLegal_M of the egress);
* the selection unit's start contract kept by the ingress
  (StartWhenReady_M), its trial words keeping the trial rules
  (StartTrialRules_M), and every list taken before its slot is used again,
  the syndrome unit's side of StartFreeSlot_M and CloseFreeSlot_M;
* the content of the selection unit's lists, empty lists included, which
  test-trial_select compares with the model, and the list bound beyond 30
  clocks from reset (formal-trial-select-bound is bounded);
* the tracker's properties past 17 clocks at two slots, 27 with one frame
  in the tracker and 10 at four slots, which leaves every pass after the
  engine load of a frame's first trial unchecked by a proof
  (formal-tracker-pdr is undecided, Section 7.3);
* the erasure unit reporting a trial only after its last row
  (DoneAfterRows_M of the tracker), the engine's result following the
  job's last syndrome word (ResultLoaded_M) and a decoded frame's flag
  count within the redundancy of every row (DescSane_M);
* the syndrome unit keeping ``start_ready`` high until a frame starts, and
  after a start when ``start_pair_ready`` was high (StartReadyKept_M of the
  ingress), which holds because only a start takes an accumulator set and
  every frame in the unit holds a decode slot, and its room for a close
  without beats (CloseOnlyRoom_M of the syndrome unit);
* the ingress at the shipped ``DELAY_SPARE`` of 42, where up to
  ``FRAME_DEPTH`` (8) frames can wait in the delay buffer. The proofs run
  ``DELAY_SPARE`` = 0 and 1 with two slots, so at most two frames are in the
  buffer at once;
* the header decoder's results (ResultForHeader_M, ResultInLatency_M,
  ResultProfileSane_M), checked by test-hdr_decoder (Section 7.4);
* the context store answering only requests (ResponseRequested_M of the
  tracker and the evaluator), the store answering each read once and in
  order (ResponseRequested_M of the egress), and the outcome of a verdict
  following the ingress verdict, header error frames included
  (VerdictOutcome_M of the egress);
* the descriptor fields of a verdict besides its order and slot carried
  unchanged from the order port, which VerdictInOrder_M of the egress
  compares: the base, ingress verdict, l and K of each row, and the header
  flag, HDR_FIXED, N, cap, erasure enable and policy;
* K = 0 at and past l in the profile of a header frame, given by
  ``tk_hdr_profile`` (HeaderRowsClear_M of the egress);
* the content of the header beat and the MARK of every beat at the egress
  output, each as one property (HeaderBeatContent_A, FrameMark_A of the
  egress checker). The proofs take the header beat's content in two parts
  joined at the packer's input (HeaderWordSent_A, HeaderWord_A) and MARK
  only as kept over a frame (MarkKept_A);
* progress: that every frame leaves the syndrome unit in the erasure build
  (a PDR run of the 24-clock bound did not close in about 15 minutes, and a
  bounded run showed a frame at the head waiting more than 12 clocks behind
  erasure jobs), that every evaluator job leaves, which rests on the latency
  of the context store, and that every frame announced to the egress gets
  its record and data. The engine bound is proved, the root search bound
  is stated in its proof (Section 7.3), and the scoreboard checks that
  every frame leaves;
* the ring with the shipped base queue of 32 entries, where k-induction at
  depth 6 with the same invariants was still undecided after 300 s (the
  base case passed, the induction step did not return);
* the data invariants of formal-egress-data take lane k of a beat to belong
  to row k mod l, which holds only at one or two rows, so they run in the
  proof only. The simulator runs the other egress properties and the order
  invariants at full size.

7.6 Simulation of the Properties
--------------------------------

The checkers are bound into the default build of the top level and run as
concurrent SVA under the simulator on the tests contention, store_wrap,
reorder, slot_pressure and hdr_random (``formal-sva-<test>``, part of
``make formal``).
A failed assertion stops the test. Each checker prints at the end of the run
how many slot takes, ring writes, context writes, results, verdicts, status
records, header beats and frames it checked, and a run without these lines
fails. Properties that read a unit's internal registers through
hierarchical names (the erasure job queue of the syndrome unit, the data
invariants of the egress, the invariants of the packer) are compiled in the
proofs only. The tool commands are in ``tools/``. In the run of Section 7.3 the tests took 9 s (contention,
60 frames), 7 s (reorder), 41 s (slot_pressure, 688 frames) and 69 s
(store_wrap, 640 frames, 20,131 ring writes, 3,310 context writes and
15,218 egress store reads checked). With the header checks in, the four
tests passed in 2 s (contention), 19 s (store_wrap), 1 s (reorder) and
9 s (slot_pressure) in a later run. Those four tests send no header
frames. hdr_random sends 600 header frames with random codes, so the header
properties of the egress checkers and the header decoder's contract as the
ingress checker assumes it run on the top level. It passed with 600 slot
takes and closes checked at the ingress and 284 header beats at the egress.
The header decoder's checker is bound there too, and a later run of
hdr_random checked StartReadyHeld_A over 327 headers in 169 s.
Before it was added, 14 header tests of the top level were run once with
the egress checkers bound, outside the make targets, and passed with 3 to
270 header beats checked per test. With the decode loop in the top level,
formal-sva-contention passed with the tracker's pass properties and the
root search's outcome properties bound, over 60 frames without trials. The
selection unit's checker binds once the unit is in the top level.

Faults were planted in copies of the RTL, outside ``rtl/``, to show that
the proofs catch them. They are listed in the next table and are not part of
the mutant table.

=====================================================  ==========================================  ======
Planted fault                                          Caught by                                   Step
=====================================================  ==========================================  ======
store offers a held slot                               OfferFreeSlot_A (formal-store-slots, and    4
                                                       formal-sva-contention at cycle 116)
store room limit one beat higher                       OfferInsideRoom_I (induction step), a
                                                       bounded run overwrote a live beat
                                                       (WriteOutsideLive_A)                        12
ingress start bubble of two clocks removed             StartWhenReady_A                            7
ingress write position not reloaded from the base      FirstBeatAtBase_A, WriteConsecutive_A       5
ingress slot inverted                                  CloseInTakeOrder_A, FirstBeatOfTake_A       5
ingress sequence number off by one                     CloseNumbered_A                             5
ingress lane rows not wrapped between beats            WriteInsideClaim_A (wide run only)          11
ingress sequence number not stepped for header         IngressNumber_I, CloseNumbered_A (bounded   5
frames                                                 run without the invariants, step 7)
delay buffer sends a decoded header frame's first      HeadersOwned_I, HeadersReserved_I,          6
entry without its result                               CloseSaneProfile_A (bounded run without
                                                       the invariants, step 7)
syndrome descriptor before its words are written       WriteOwnSlot_A, WriteClosedFrame_A          5
syndrome descriptor from the newest entry              DescInCloseOrder_A                          4
syndrome descriptor ignoring pending erasure writes    JobOfFrame_I (induction), a bounded run
                                                       failed WriteClosedFrame_A                   10
root search job passed through from its input          LeaveInOrder_A                              3
evaluator frame read from the wrong register           RowInOrder_A                                8
evaluator frame register freed at the first row        LocatorBounded_A                            10
evaluator descriptor copied on every row               VerdictInOrder_A                            6
evaluator verdict dropped without ready                ValuesBounded_A                             7
egress packer spills a beat one lane early             DataBeatCount_A (bounded run)               13
egress header beat not shielded from the fix window    HeaderWord_A (formal-egress-header,         7
                                                       bounded run without invariants),
                                                       WinHeader_I (induction)
egress header beat owed on every frame start, so a     HeaderBeatFirst_A (bounded run),            12
dropped header frame sends one                         HeaderDue_I (induction)
egress header beat given MARK 0                        MarkKept_A (bounded run)                    8
=====================================================  ==========================================  ======

With ``MAX_BEATS`` = 2 the store's room fault passed the ring proof,
because four frames could not claim more than the ring, and the lane-row
fault of the ingress passes at one or two rows, because those rows divide
the 16 lanes. The ring and wide ingress runs use the larger frames for this
reason. The ingress faults were planted before the change to the delay
buffer, while FirstBeatAtBase_A was still in the proof.

8. Coverage
===========

8.1 Flow
--------

``make coverage`` measures line, branch and cover point coverage of ``rtl/``
with Verilator. It builds every model of the test list once more with
``--coverage-line --coverage-user``, keeping the options of the tests
(``--assert``, the ``-O`` levels and the random initial state), and runs
every target of ``make test`` on it except ``test-model``, which simulates
no RTL, and ``test-measure-decode``, left out to save its 32 shards (its
profile, l = 4, RS(255,223), cap 25, also runs in above_cap). This takes the four source lists of the top level
(``rtl/tk_irs.f`` and the three option builds) and every unit testbench.
The instrumented builds and their verdicts are kept under
``build/coverage``, apart from the plain test objects.

A small module, ``tk_cov_probe``, is bound into the top module of every
build and names one coverage file per model and run, so runs in parallel
never share a file. The files of all runs are merged by
``verilator_coverage``, which also writes the annotated sources to
``build/coverage/annotate``. ``dv/coverage/coverage_report.py`` reads the
merged file and every per-run file, fails on any line it cannot parse, and
writes ``build/coverage/report.txt`` with the figures of Section 8.3, the
tests that reach each cover point and covergroup bin, and every point not
reached.

8.2 Figures and Verdicts
------------------------

The figures are counted over the coverage points in the next table. Points
are merged over instances and builds by source position, so a point counts
as reached when any instance in any build reaches it. Continuous
assignments carry no line point in Verilator, only the arms of their
conditional operators.

================  ==============================================================
Figure            Points
================  ==============================================================
lines             Verilator's line points: every statement block, and every arm
                  of ``if`` and ``case``
branches          every arm of ``if`` and ``case``, and both arms of every
                  conditional operator
cover points      every ``TK_COVER`` of ``rtl/``, reached when its count is
                  nonzero
covergroup bins   the bins of ``tk_cov_top`` (``dv/coverage``), which is bound
                  into ``tk_irs_top`` and samples the profile of every frame at
                  its first ingress beat and the outcome and cause of every
                  status record
================  ==============================================================

``make coverage`` leaves the verdicts in the next table. The targets of 90%
are the block's figures over all units. A run that fails, a run without a
coverage file, a source of ``rtl/`` with procedural code but no point in
the data, and an exclusion that matches no point fail ``coverage-tests``. A
coverage line that cannot be parsed stops the report, so no verdict is left
and the summary counts all four as failed. The cover points are taken from
the ``TK_COVER`` lines of the sources, so one that no build contains counts
as not reached.

====================  ======================================================
Verdict               Passes when
====================  ======================================================
coverage-tests        every run passes and writes its coverage file
coverage-lines        at least 90% of the line points are reached
coverage-branches     at least 90% of the branch points are reached
coverage-points       every cover point and covergroup bin is reached
====================  ======================================================

8.3 Results
-----------

The figures of ``make coverage`` on this tree are listed per unit in the
next table, after the exclusions of Section 8.4. Each unit is one file of
``rtl/``. The macro models and ``tk_pkg.sv``, whose points are excluded or
were not reached, have no row.

=====================  ==============  ================  ============
Unit                   Lines           Branches          Cover points
=====================  ==============  ================  ============
tk_ctx_store.sv        12 of 12        30 of 30          9 of 9
tk_egress.sv           40 of 40        98 of 98          5 of 5
tk_egress_erasure.sv   27 of 27        18 of 18          0 of 0
tk_egress_pack.sv      60 of 60        67 of 67          2 of 2
tk_enc_intake.sv       19 of 19        53 of 53          0 of 0
tk_enc_lfsr.sv         36 of 36        60 of 60          4 of 4
tk_enc_lookahead.sv    16 of 16        51 of 51          2 of 2
tk_enc_pkg.sv          11 of 11        0 of 0            0 of 0
tk_enc_plan.sv         24 of 24        23 of 23          0 of 0
tk_encoder.sv          1 of 1          2 of 2            0 of 0
tk_erasure.sv          33 of 33        59 of 59          7 of 7
tk_erasure_capture.sv  23 of 23        21 of 21          2 of 2
tk_errata_locator.sv   93 of 93        137 of 137        3 of 3
tk_errata_values.sv    80 of 80        93 of 93          2 of 2
tk_fifo.sv             5 of 5          17 of 17          0 of 0
tk_frame_store.sv      39 of 39        89 of 89          6 of 6
tk_frame_tracker.sv    58 of 58        116 of 116        8 of 8
tk_gen_expand.sv       20 of 20        43 of 43          2 of 2
tk_gen_table.sv        2 of 2          6 of 6            1 of 1
tk_gf_pkg.sv           7 of 7          4 of 4            0 of 0
tk_hdr_bm.sv           17 of 17        16 of 16          2 of 2
tk_hdr_correct.sv      22 of 22        14 of 14          2 of 2
tk_hdr_decoder.sv      17 of 17        17 of 17          3 of 3
tk_hdr_profile.sv      27 of 27        35 of 35          7 of 7
tk_ingress.sv          19 of 19        73 of 73          1 of 1
tk_ingress_delay.sv    22 of 22        112 of 112        5 of 5
tk_irs_top.sv          1 of 1          10 of 10          0 of 0
tk_profile_check.sv    26 of 26        23 of 23          5 of 5
tk_ram_1p.sv           1 of 1          4 of 4            0 of 0
tk_regs.sv             62 of 62        87 of 87          3 of 3
tk_reset_sync.sv       1 of 1          2 of 2            0 of 0
tk_root_search.sv      54 of 54        69 of 69          2 of 2
tk_stats.sv            14 of 14        20 of 20          0 of 0
tk_syndrome.sv         50 of 50        115 of 115        9 of 9
tk_synth_engine.sv     49 of 49        88 of 88          4 of 4
tk_trial_job.sv        43 of 43        77 of 77          2 of 2
tk_trial_select.sv     106 of 106      153 of 153        4 of 4
block                  1,137 of 1,137  1,902 of 1,902    102 of 102
=====================  ==============  ================  ============

The figures are from the ``.ci/run`` of this tree: every line and branch
point outside the exclusions of Section 8.4 is reached (targets 90% each),
with all 102 cover points and all 80 covergroup bins. An earlier run, before
the last change of the header decoder, reported 1,138 of 1,141 line points
(99.7%) and 1,903 of 1,914 branch points (99.4%). The 3 line and 10 branch
points not reached in it were those of
``trial_rules_ok`` in ``tk_pkg`` (row left out above), whose call in the
header decoder a later change replaced by the commit rules of
``tk_profile_check``, so that only an assertion of the delay buffer calls
it. The one other branch point not reached was the hold arm of the tracker's
registered first job, which cannot occur. Both are now excluded (Section
8.4). In release 1.1 all 899 line points and all 1,527 branch points
outside the exclusions were reached, with all 74 cover points. The first
run of that RTL missed one cover point, a header beat of the encoder queued
ahead of its frame's admission that issues after an empty output clock
(HeaderAhead_C). The test hdr_enc_corner now sends its profile rotation a
second time with the sink stalling and reaches it. In release 1.0 the
figures were 761 of 761 lines and 1,260 of 1,260 branches, after the
egress registers were reduced to real state bits and its erasure values
moved into
``tk_egress_erasure``. An earlier run found one branch
never taken, in the ingress, where a commit that switched the entry of a
profile in the clock that accepts the first beat of a frame on that profile
was forwarded to the frame. The test commit_at_start written for it found
that the frame took the new entry, against the interface specification
(Section 7.5), and the ingress now takes the entry of the accepting clock
without a forwarding branch. With only the macro models excluded, the block
reached 745 of 791 line points (94.2%) and 1,235 of 1,242 branch points
(99.4%) in a run before the review changes. Note that the line figure counts
Verilator's blocks, not source lines, and that continuous assignments carry
no line point.

8.4 Exclusions
--------------

The points in the next table are left out of the figures, each for the
reason given. They are listed in ``dv/coverage/exclusions.txt`` as a file, a
pattern on the source line and the reason. A pattern on a function header
takes the whole function. Every rule must still match a point, so a rule
left behind by an RTL change fails ``coverage-tests``.

=====================  ===============================  ============================================
File                   Code                             Reason
=====================  ===============================  ============================================
macros/\*.sv           every line                       simulation models of the SRAM macros, outside
                                                        the block
every unit             functions ``build_*``            evaluated at elaboration only, to build a
                                                        localparam table
tk_egress_erasure.sv   function ``rank_in_window``      called only by an assertion
tk_egress_pack.sv      function ``rows_by_distance``    called only by an assertion
tk_pkg.sv              function ``frame_beats``         inlined into a continuous assignment of
                                                        ``tk_enc_intake``, where Verilator counts no
                                                        line point, and used by an assertion. The
                                                        encoder tests depend on its result.
tk_errata_locator.sv   ``default`` of the build case    all four states of a 2-bit enum are listed
tk_gen_expand.sv       ``default`` of the state case    all eight states of a 3-bit enum are listed
tk_errata_values.sv    ``default`` of the state case    the state register only takes its five named
                                                        states
tk_root_search.sv      root count saturated at 63       the tracker sets Lambda_0 to 1, so the
                                                        locator is a nonzero polynomial of degree at
                                                        most 32, with at most 32 roots
tk_synth_engine.sv     job of no rows                   the tracker queues jobs for decoded frames
                                                        only, whose committed profile has 1 to 8 rows
tk_pkg.sv              function ``trial_rules_ok``      called only by an assertion of the delay
                                                        buffer, since the header decoder checks
                                                        HDR_TRIAL with ``tk_profile_check``
tk_trial_job.sv        ``default`` of the state case    the state register only takes its five named
                                                        states
tk_trial_select.sv     range guard of ``ring_read``     the read pointer is reset to 0 and only set by
                                                        ``ring_step``, which wraps below 24 groups
tk_frame_tracker.sv    hold of the registered first     the engine-job queue holds at most one job
                       job                              per decode slot, so it always takes the job
=====================  ===============================  ============================================

The cause covergroup has no bin for causes 1 (capacity) and 8 (zero). The
shortest common shift register of the rows is never longer than the longest
sequence, which is at most 32, and a located column whose value is zero in
every row where it is not erased would leave a shorter register that also
generates every sequence. Neither check can therefore fail at the ports.
The model's synthesis on 420,000 random and 400,000 sparse sequence sets
never set the capacity flag, and the model on 60,000 random frames with
errors and erasures at l = 1 to 4 gave no cause 8. Both checks are reached in the unit tests of the root search and the
evaluator (``test-root-search``, ``test-eval``), which drive their inputs
directly.

8.5 Cover Points of the RTL
---------------------------

Every ``TK_COVER`` of the RTL is listed in the next table with a test that
reaches it, a unit test first where one does, read from the per-run coverage
files. The full list of tests per point is in ``build/coverage/report.txt``.

=====================  =====================  ====================================
Unit                   Cover point            Reached by
=====================  =====================  ====================================
tk_ctx_store.sv        ErasedRead_C           test-syndrome, consistent
tk_ctx_store.sv        ErasedZero_C           test-syndrome
tk_ctx_store.sv        EvalBlocksLoad_C       test-syndrome, backpressure
tk_ctx_store.sv        ModifiedLoad_C         test-syndrome, consistent
tk_ctx_store.sv        RawLoad_C              test-ctx_store
tk_ctx_store.sv        TrialEval_C            test-ctx_store
tk_ctx_store.sv        TrialLoad_C            test-ctx_store
tk_ctx_store.sv        TrialWrite_C           test-ctx_store
tk_ctx_store.sv        WriteBlocksEval_C      test-syndrome, backpressure
tk_egress.sv           BufferWrap_C           test-egress, above_cap
tk_egress.sv           HeaderBackToBack_C     enc_header
tk_egress.sv           OrderQueueFull_C       test-egress, above_cap
tk_egress.sv           ReadRingEnd_C          test-egress, ambiguous
tk_egress.sv           VerdictHeld_C          test-egress, above_cap
tk_egress_pack.sv      ErasureApplied_C       test-egress, erasures
tk_egress_pack.sv      HeaderBeat_C           enc_header
tk_enc_lfsr.sv         HeaderAhead_C          hdr_enc_corner
tk_enc_lfsr.sv         HeaderBeforeVectors_C  enc_header
tk_enc_lfsr.sv         ShortFrameZeros_C      test-encoder-smoke, enc_header
tk_enc_lfsr.sv         TwoPops_C              test-encoder-smoke, enc_backpressure
tk_enc_lookahead.sv    ReadStalled_C          test-encoder-smoke
tk_enc_lookahead.sv    RowInOneClock_C        test-encoder-smoke, commit_live
tk_erasure.sv          FullRow_C              test-syndrome, erasures
tk_erasure.sv          QueueFull_C            test-syndrome, erasures
tk_erasure.sv          TrialAtRoomLimit_C     test-erasure
tk_erasure.sv          TrialBehindJob_C       test-erasure
tk_erasure.sv          TrialBesideJob_C       test-erasure
tk_erasure.sv          TrialDone_C            test-erasure
tk_erasure.sv          WriterStall_C          test-syndrome, erasure_overflow
tk_erasure_capture.sv  FullBeatOneRow_C       test-syndrome
tk_erasure_capture.sv  Overflow_C             test-syndrome, erasure_overflow
tk_errata_locator.sv   ErasedRowOut_C         test-eval, consistent
tk_errata_locator.sv   TwoFramesHeld_C        test-eval, above_cap
tk_errata_values.sv    ConsistencyFail_C      test-eval, consistent
tk_errata_values.sv    ErrataFail_C           test-eval, erasures
tk_frame_store.sv      FullRing_C             backpressure
tk_frame_store.sv      HoldPairedWhileRead_C  test-ingress
tk_frame_store.sv      ReadFromBuffer_C       test-ingress, above_cap
tk_frame_store.sv      ReadFromHold_C         test-ingress, clean
tk_frame_store.sv      ReadFromWord_C         test-ingress
tk_frame_store.sv      ShortClaimReturned_C   test-ingress, bad_back_to_back
tk_frame_tracker.sv    AllSlotsQueued_C       test-tracker, contention
tk_frame_tracker.sv    HeadBypass_C           test-tracker, above_cap
tk_frame_tracker.sv    HeadFromQueue_C        test-tracker, above_cap
tk_gen_expand.sv       BankWait_C             test-regs
tk_gen_expand.sv       WriteStall_C           test-regs
tk_gen_table.sv        WriteBlocked_C         test-regs
tk_hdr_bm.sv           LoadAfterResult_C      test-hdr_decoder
tk_hdr_bm.sv           Long_C                 test-hdr_decoder, hdr_correct
tk_hdr_correct.sv      Corrected_C            test-hdr_decoder, hdr_backpressure
tk_hdr_correct.sv      Uncorrectable_C        test-hdr_decoder, hdr_bad_then_good
tk_hdr_decoder.sv      FullRate_C             test-hdr_decoder
tk_hdr_decoder.sv      SecondBeatsClose_C     test-hdr_decoder
tk_hdr_decoder.sv      UnitReusedAtOnce_C     test-hdr_decoder
tk_hdr_profile.sv      CapFromRate_C          test-hdr_decoder, enc_header
tk_hdr_profile.sv      Dim_C                  test-hdr_decoder, hdr_priority
tk_hdr_profile.sv      Good_C                 test-hdr_decoder, enc_header
tk_hdr_profile.sv      Length_C               test-hdr_decoder, hdr_irq
tk_hdr_profile.sv      Policy_C               test-hdr_decoder, hdr_cfg_live
tk_hdr_profile.sv      Spare_C                test-hdr_decoder, hdr_bad_then_good
tk_ingress.sv          WaitForDelayRoom_C     test-ingress
tk_ingress_delay.sv    BufferDeep_C           test-ingress, bad_back_to_back
tk_ingress_delay.sv    HeaderWaits_C          test-ingress, backpressure
tk_ingress_delay.sv    HoldWrite_C            test-ingress, backpressure
tk_ingress_delay.sv    NoRoom_C               test-ingress
tk_ingress_delay.sv    WaitForSet_C           test-ingress, backpressure
tk_profile_check.sv    Accepted_C             test-hdr_decoder, above_cap
tk_profile_check.sv    HeadroomRefused_C      test-regs, regs_commit
tk_profile_check.sv    RateRefused_C          test-regs, regs_commit
tk_regs.sv             CollideAtEnd_C         commit_at_end
tk_regs.sv             CommitCollide_C        test-regs, commit_at_end
tk_root_search.sv      BackToBackPasses_C     test-root-search, above_cap
tk_root_search.sv      OuterPass_C            test-root-search, above_cap
tk_syndrome.sv         BackToBack_C           test-syndrome, above_cap
tk_syndrome.sv         DrainAheadOfDesc_C     test-syndrome, erasures
tk_syndrome.sv         ErasureWriteWaits_C    test-syndrome, erasure_overflow
tk_syndrome.sv         Overflow_C             test-syndrome, erasure_overflow
tk_syndrome.sv         SetReuse_C             test-syndrome, backpressure_l1
tk_synth_engine.sv     Ambiguous_C            test-engine, above_cap
tk_synth_engine.sv     BothDone_C             test-engine
tk_synth_engine.sv     BothRunning_C          test-engine, above_cap
tk_synth_engine.sv     ResultHeld_C           test-engine
=====================  =====================  ====================================

8.6 Run Time
------------

``make -j4 coverage`` was timed twice on a shared machine of 8 cores with a
load average of 13 to 20. From a cold compiler cache it took 40 minutes
(60 minutes of processor time), in an earlier order that compiled the
option builds last. With the unit models cached and the top-level models
compiled again it took 14 minutes (29 minutes of processor time), and with
every model cached 12 minutes (25 minutes), with the same figures. The
longest run is ``test-measure-rate-l8`` (6 to 11 minutes under that load).
CI runs ``make -k -j8 coverage`` after ``make test lint elab formal``,
beside ``make mutants``, and prints its time.
