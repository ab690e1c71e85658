.. ============================================================================
.. design_review.rst : findings of the architecture review
.. ============================================================================

=====================
Design Review
=====================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had no part
in it, working concrete cases through it (DR-1 to DR-9). A second reading of
the plan against the requirements added DR-10 to DR-14, and reviews of the
decode path as built added DR-15 to DR-17. A review of the complete block, in
which frame sequences were worked through the specification and then through
the RTL, added DR-18 to DR-22, and the in-band profile headers added DR-23
to DR-26. Each finding, its fix and the test or run that covers it are listed
in the next table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - l = 2, RS(255,223). Row 0 flags and corrupts columns 0 to 19, row 1
       has unflagged errors at columns 0 to 13. L = 14 is unique, but counting
       L plus the 20 erasures of row 0 against 32 declares a failure, although
       each row decodes alone.
     - medium
     - Per row, erasures plus located columns not erased in that row are
       checked against N - K after the root search (errata check).
     - test-top-erasures (this case, which must be corrected) and
       test-top-random_erasures, with the model's directed case in
       test-model.
   * - DR-2
     - Row 0 fully erased (length 0), row 1 with one error. The equation count
       L <= floor(sum len / (l+1)) counts row 0 as negative and rejects a
       decodable frame.
     - medium
     - The equation check is sum over rows of max(0, len - L) >= L.
     - The equation check with unequal lengths in test-model and
       test-root-search, and the fully erased row in test-top-erasures (row
       1's error on a column that row 0 erased is corrected, elsewhere the
       errata check fails the frame).
   * - DR-3
     - A commit to a profile that the encoder is streaming rewrites the
       generator under a frame in flight.
     - high
     - Two generator banks per profile with a bank bit captured per encoder
       frame. The next commit waits while a frame uses the bank it would
       overwrite.
     - test-regs (the switch waits while the idle bank is read) and
       test-top-commit_live (commits to the profile in use at the decoder
       and the encoder, every frame checked against the profile it captured).
   * - DR-4
     - The encoder LFSR at 16 symbols of one row per clock chains 15 general
       multiplies in a one-clock loop.
     - medium
     - Lookahead coefficients derived per frame, so the loop holds one
       multiply and one XOR tree.
     - test-encoder-smoke and test-top-enc_rate (16 output symbols per clock
       at l = 1 and l = 3, N = 255), and make synth for the loop.
   * - DR-5
     - At l = 1 the slot budget leaves no room for the evaluator on decodable
       frames.
     - high
     - The egress reads frames ahead of their verdict and releases each slot
       once its beats are read and its verdict is taken.
     - test-egress checks the release rule. test-measure-rate-l1_dec (l = 1,
       1 to 16 errors, 2,000 frames, no stall) and the frame period of
       shorter frames against the formula (test-measure-rate-l1_n64 and
       others).
   * - DR-6
     - A syndrome datapath that takes one row's group of 16 columns per clock
       needs 128 clocks for 125 beats at l = 8, N = 250.
     - medium
     - The syndrome unit takes one beat per clock for every profile.
     - test-syndrome at l = 1 to 8 with N = 250 and 255, and
       test-measure-rate-l8_n250 and test-measure-rate-l3_n250 at the top
       level (no stall).
   * - DR-7
     - The erasure path, built as a chain of factor steps, fills a whole frame
       time with 32 erasures at l = 1.
     - medium
     - Psi at two or more factors per clock during ingress, overlapped with
       the next frame.
     - test-measure-rate-l8_era and test-measure-rate-l1_era (every row at
       32 erasures, no ingress stall), test-measure-latency-era.
   * - DR-8
     - A profile with K = 0 is legal by the limits but has no information
       symbols.
     - low
     - The commit refuses any K of 0.
     - test-top-regs_commit (K of 0 in each row refused with reason 3) and
       test-top-irq.
   * - DR-9
     - The statistical targets need about 150,000 frames, 5 to 16 minutes on
       one core.
     - medium
     - Parallel shards by t and seed on one build, outside the coverage and
       mutant runs. Every run prints its simulated cycles per second.
     - test-measure-decode in CI (500 frames per t) and measure-decode-full
       outside it (149,000 frames in 10 minutes on 5 cores at about 3,700
       cycles per second, slower than the estimate).
   * - DR-10
     - l = 2, N - K = 4, cap 2. Row 0 has columns c, e and f erased and an
       unflagged error at d, row 1 one error at c. L = 1, and every check
       passes, but the least common multiple frees one equation of row 0 that
       nothing tests, so row 0 leaves uncorrected as "corrected".
     - high
     - Consistency check: in every row the coefficients from the degree of
       the errata locator to N - K - 1 of its product with the raw syndromes
       must be zero (cause 11).
     - test-top-consistent, the directed case in test-model and
       test-eval-smoke, and erasure jobs in test-eval.
   * - DR-11
     - l = 2, N = 255, N - K = 3, cap 2. Both rows have errors in the same
       two columns, row 1 a multiple of row 0. One independent equation
       remains for two unknowns, and about half of such frames were
       "corrected" to a wrong codeword.
     - high
     - The engine flags a locator that is not the only one of its length, by
       the rule of the architecture specification (Section 5.2), and the frame
       fails with cause 10.
     - test-top-ambiguous (every such frame fails), test-engine (flag against
       the model) and test-model (rule against the rank of the stacked
       equations on 100,050 sets).
   * - DR-12
     - l = 1, N = 255. A slot released when its data has been read ahead,
       before the verdict, can be reused while its frame is still in an
       engine, so the frame is evaluated with another frame's syndromes.
     - high
     - The slot is released only once its beats are read and its verdict is
       taken, which the slot budget allows with the read-ahead.
     - Assertions in tk_irs_top that no slot in decode is allocated or
       written, run in every top-level test, and test-top-backpressure_l1.
   * - DR-13
     - A sink that takes a frame's data before its status record waits
       forever once 16 frames without data (dropped, short, long, profile
       error) have filled the status FIFO.
     - medium
     - The interface specification (Section 3.4) requires the sink to accept
       status records without waiting for data.
     - test-top-status_first (a sink that holds data until the record has
       arrived, with more than 16 dropped frames in a row).
   * - DR-14
     - A commit that waits for an encoder frame while software stages the
       next profile could take the new staging values, which were never
       validated.
     - medium
     - The COMMIT write copies the staging registers, STATUS.COMMIT_BUSY shows
       the commit, and a COMMIT written while it is set is refused with
       reason 8, so no access waits.
     - test-regs, test-top-regs_commit and test-top-regs_staging.
   * - DR-15
     - The engine load path (tracker job register to the engine's row and
       length selection) missed 425 MHz by 62 ps.
     - medium
     - The engine registers the job before the selection. The completion
       bound of 2 * steps + 8 clocks and its assertion are unchanged.
     - make synth, test-engine and test-engine-smoke.
   * - DR-16
     - A frame that followed a deeper frame waited for the syndrome writes of
       the earlier one, so the ingress stalled between frames of different l.
     - medium
     - The syndrome unit drains a frame's syndromes without waiting for its
       descriptor, so at N = 255 start_ready stays high for any mix of depths.
       The stall that remained at the slots is DR-17.
     - test-syndrome (start_ready never low at full rate over mixed depths).
   * - DR-17
     - Frames leave in order, so a shallow frame kept its frame-store slot,
       which was also its decode context, while a deeper frame ahead of it
       decoded and left. At l alternating 8 and 1 the ingress stalled 64
       clocks before every l = 8 frame.
     - high
     - Decode slots (16) are separate from the store's space. The store is a
       ring of 1,024 beats shared by beats, and a frame's slot returns when
       its verdict is taken. The egress takes a verdict into a hold register
       while the previous frame still leaves, so the evaluator is not held
       up by the output of a deep frame. The frame-period formula counts the
       slots and the ring (architecture specification, Section 6).
     - test-measure-depths-random, -l8_l1 and -l1_l8 (no stall required),
       test-top-store_wrap, test-top-slot_pressure,
       test-top-deep_then_shallow, test-ingress, test-egress.
   * - DR-18
     - l = 8, N = 255. The store admitted a frame only with room for 128
       beats plus a fixed margin of two for the beats still on their way
       from the ingress. Once the frame before was written in full, as after
       a one-clock gap in the ingress stream, only seven frames of 128 beats
       fitted in the ring. Each frame then had to release its beats within
       seven frame times (about 900 clocks) of its first beat, against about
       870 used, so a stage added to the release path for layout timing
       would stall the ingress.
     - medium
     - A frame claims the ``ceil(l*N/16)`` beats of its profile when it takes
       its slot, and its close gives back what a short frame did not write.
       The beats on their way lie inside their own frame's claim, and no
       margin is kept, so eight frames of 128 beats fit with or without
       gaps.
     - test-top-ring_full (eight frames of 128 beats go in with the data
       egress held and gaps between frames), test-measure-rate-l8 (no stall,
       smallest store slack 144 clocks), test-ingress (allocation against a
       model of the claims on every clock), test-top-store_wrap and
       test-top-bad_frames (short, long and profile-error frames), and the
       store's WriteAtPointer_A, WriteNoOverrun_A, WriteInsideClaim_A and
       ReadInLiveRegion_A in every top-level test.
   * - DR-19
     - Verdicts are taken in arrival order, so a frame keeps its decode slot
       until the verdict of every earlier frame. One l = 8 frame and five
       l = 1 frames in turn at N = 255, K = 223 (208 beats per group) start
       about 22 frames within the latency of one deep frame, more than the
       16 slots, and the ingress stalls about 27% of the time although the
       frame-period formula predicted none.
     - medium
     - The slot term of the frame-period formula follows every frame to
       the verdicts of the frames ahead of it and to the egress of the
       frame two places ahead (architecture specification, Section 6), and
       the specification names this mix as one that stalls. SLOTS stays 16
       and the stall is a known limit. A trial synthesis with 32 slots,
       which clears this mix, took 153,409.0 um² and 1,002,161 cells
       against 142,904.3 um² and 943,848, 7.4% more area against the 5%
       allowed.
     - test-measure-depths-l8_5l1 (stall cycles and clocks per frame within
       10% of the corrected formula), with test-measure-depths-random,
       -l8_l1 and -l1_l8, and make synth for the cost.
   * - DR-20
     - The architecture specification read as giving a new frame the ring
       position after the last beat written, so a beat still on its way would
       be overwritten, and as giving the egress order port no ready, so 18
       live frames would overflow its 16-entry queue.
     - low
     - No change to the logic. The specification (Sections 3.1, 3.4 and 4)
       states that the base is fixed once every beat of the frame before has
       reached the write register, that every write lands at the store's
       write pointer, that the egress takes an order only while fewer than 16
       frames are in its queue, and that the store's base queue has 32
       entries.
     - test-top-egress_held (l = 4, N = 192, K = 160, data egress held from
       the first data beat until 18 frames are in, every frame checked
       against the model), WriteAtPointer_A and OrderQueueBounded_A.
   * - DR-21
     - make synth reports 118,409 flops. The encoder's lookahead vectors
       (10,752 bits) are the one flop array over 4,096 bits, outside the
       rule that such arrays are SRAM macros.
     - low
     - Not moved. All 16 lanes of the lookahead LFSR read a vector of the
       active buffer on every clock, which a single-port macro cannot
       serve. The registers of every unit and their largest groups are
       tabled in the synthesis report (Tackle-IRS Synthesis, Section 2.4),
       which states the exception.
     - make synth (cell, memory and netlist reports of build/synth/).
   * - DR-22
     - A stream that changes among more than two encoder profiles on every
       frame ran below 16 symbols per clock at l = 1, N = 255. A new
       profile's lookahead vectors took 18 clocks (35 at l = 7) against a
       frame of 16 beats, and the input window of 8 beats showed the next
       frame's profile only 9 input beats ahead.
     - medium
     - The generator table returns a whole row per read, and the lookahead
       unit writes two vectors per clock (three in a row's first clock)
       while the next row is read, so a frame's vectors take at most 13
       clocks. The input window holds 16 beats. The frame period is
       max(B, T(l)) (architecture specification, Section 8.4), which at
       N = 255 is B for any sequence of profiles.
     - test-top-enc_rate (16 profiles in turn with l and K changing on
       every frame at N = 255, no empty output clock, and the period of
       shorter frames against the formula) and test-encoder-smoke.
   * - DR-23
     - The header was protected by a CRC and had no correction, although it
       crosses the same channel as the data. At l = 1, RS(255,223), with 16
       symbol errors per frame, only about 35% of headers arrived intact,
       and at l = 4 with t = 25 about a third of the frames that would
       decode were lost to their header.
     - high
     - The header is two beats, and its eight information symbols are
       sent in a shortened RS(32,8) codeword that the ingress corrects up
       to any 12 symbol errors (interface specification, Section 9.2). At
       a symbol error rate of 32/255 about 6e-5 of headers are lost.
     - test-hdr_decoder (the header decoder against galois at every l and
       N, up to and past 12 errors, every check), test-top-hdr_correct
       (each header error count from 0 to 32, corrected up to 12 and
       detected or decoded to another header past it as the model
       predicts), test-top-hdr_galois, and test-measure-hdr-rate-l8 and
       -l1 (header symbols in error at 28/255 beside 28 error columns).
   * - DR-24
     - The header is checked over more than one clock, and the slot, the
       ring claim and the syndrome start were taken at the first data beat,
       so admission at a first beat saw counts that did not yet include the
       frame ahead of it. Back-to-back l = 1, N = 32 header frames with all
       16 slots in use admitted a frame whose take found no slot, or whose
       claim overran live beats, and the take at the data beat cost a dead
       clock per short frame.
     - high
     - Every resource is reserved at the first accepted beat, with a claim
       of MAX_BEATS (128) beats. Data beats are written to the ring as they
       arrive, the close returns the part of the claim that was not
       written, and only the path to the syndrome unit waits for the header
       in a delay buffer (architecture specification, Section 9.2).
     - test-top-hdr_slots (l = 1, N = 32 header frames back to back with
       the data egress held until the ingress stops, at least 16 frames
       in), test-top-hdr_short and test-top-hdr_bad_then_good, and
       TakeFindsSlotAndRoom_A in tk_ingress with TakeFreeSlot_A and
       WriteInsideClaim_A in tk_frame_store in every top-level test.
       test-measure-hdr-rate-l1 runs without a stall, and
       test-measure-hdr-period-l1_n32 and -l1_n64 keep within 10% of the
       frame-period formula.
   * - DR-25
     - The sink of a header frame could not tell its information length.
       At l = 1, K = 223 and K = 222 both give 14 egress beats, and no
       register holds the code of a header frame.
     - medium
     - The egress sends the frame's profile as one beat ahead of its data,
       marked by the HEADER bit of the egress tuser (interface
       specification, Section 9.5).
     - The scoreboard of every top-level header test, which checks the
       header beat against the model and HEADER on that beat alone
       (test-top-hdr_random, test-top-hdr_cap with the applied cap in the
       beat, test-top-hdr_backpressure and others), and test-model (the
       beat in the register layouts).
   * - DR-26
     - The header set the receiver's radius cap, erasure use and failure
       policy, as the transmitter chose them. A transmitter that commits
       only l, N and K, with a cap of 0, would make every header frame
       with one error fail.
     - medium
     - The header carries l, N and K only. HDR_CFG gives the cap, the
       erasure enable and the policy, and the applied radius is
       min(HDR_CFG.CAP, t_max of the header's code) (interface
       specification, Section 9.3).
     - test-top-hdr_cap (CAP below, at and above t_max at l = 1, 2, 4 and
       8, the applied cap checked on every frame), the cap cases of
       test-hdr_decoder (0, 1, t_max - 1 to t_max + 1, 32 and 63 at every
       l), test-top-hdr_random and test-top-hdr_cfg_live (HDR_CFG written
       while header frames flow), and test-top-enc_header (encoder headers
       looped into the decoder, every frame clean).

2. Review of the Trial Erasures
===============================

The design of the reliability-driven trial erasures was read by one
reviewer who had no part in it, against the specifications of the built
block, and the design was fixed before the retry loop was built (DR-27 to
DR-31). Each finding, its fix and the test or run that covers it are listed
in the next table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-27
     - Trials started only on the causes capacity, ambiguous, radius, roots
       and beyond, so a frame that failed on equations or degree was final.
       l = 4, RS(255,223), cap 25, trials (8, 19), (16, 12), (24, 6). Four
       flagged error columns and 23 unflagged ones with REL 0 or 1: pass 0
       ends with L = 23 and fails the equation count (4 * (28 - 23) = 20 is
       below 23), while trial 1 (8 columns, radius 16 with the flags) decodes
       the frame.
     - medium
     - Any cause that the engine or the root search sets (capacity, radius,
       equations, ambiguous, degree, beyond, roots) starts the next trial
       when it fits (architecture specification, Section 10.4).
     - test-top-trial_dr27 (this frame, corrected with TRIAL 1),
       test-top-trial_causes (a frame for each cause that starts a trial,
       and for each evaluator cause, which does not) and the case in
       test-model.
   * - DR-28
     - Trials started early or side by side share the slot's one CTX_MOD
       word per row, Lambda entry and outcome entry. The erasure write of
       trial 1, which comes first at the store, overwrites CTX_MOD while the
       engine load of pass 0, which comes last, still reads it. The engine
       then runs trial 1's syndromes with pass 0's lengths, and the result
       depends on read timing.
     - medium
     - A frame's passes run one after another. Trial k + 1 starts only once
       the engine load and root search of pass k are done, so at most one
       pass of a slot is in flight, which also bounds the retry loop
       (architecture specification, Section 10.4).
     - OnePass_A in tk_frame_tracker in every top-level test,
       test-top-trial_store_busy (a trial starts while the engine loads of
       other slots and the evaluator's reads keep the context store busy)
       and test-top-trial_erasure_busy (trial rows while new frames fill the
       erasure unit).
   * - DR-29
     - HDR_TRIAL was checked by no rule. With TRIALS = 2, e_1 = 16, e_2 = 8
       and c_2 = 21, every top-ranked column gets level 1, trial 2 erases 16
       columns while its lengths and fit test use 8, and the column list
       reaches 37 entries. With e_1 = 0, trial 1 repeats pass 0 with a
       radius past the frame's cap.
     - medium
     - The header decoder checks the captured HDR_TRIAL with the trial rules
       of tk_profile_check against the header's code, and a word that fails
       runs no trial for its frame. HDR_TRIAL reads 0 in a build without
       erasures (architecture specification, Section 10.3).
     - test-top-hdr_trial (header frames with each rule broken, decoded on
       pass 0 alone with TRIAL 0, and with a valid word, decoded by their
       trials), the trial rules in test-hdr_decoder and reason 9 in
       test-regs.
   * - DR-30
     - REL had no storage in the header delay buffer. Its 172 entries of 48
       bits (8,256 bits) on top of the buffer's flops break the 4,096-bit
       rule, and the two data macros are full.
     - low
     - REL passes the delay buffer in two fakeram_256x128 of its own behind
       tk_ram_1p, written and read with the data banks (architecture
       specification, Section 10.2), and synthesis counts their area.
     - test-measure-trial-hdr-rate-l8 and -l1 (header frames with trials
       at l = 8 and l = 1, one frame in 32 running every trial) and make
       synth.
   * - DR-31
     - The context store figures left out the engine's reload of CTX_MOD in
       a trial (24 accesses a trial at l = 8, not 16), and the 338-bit list
       of CTX_TRIAL needs two words per slot. ERASURES read 0 when the
       profile disables erasures, although trials still erase.
     - low
     - The access counts and the CTX_TRIAL layout are restated (architecture
       specification, Sections 10.2 and 10.8). ERASURES and the erasure
       counter include the trial erasures whatever the profile's erasure
       enable (Section 10.6).
     - test-measure-trial-period-l8 (one frame in 32 running every trial,
       ingress rate and period against the formula) and
       test-top-trial_erasures_off (ERASURES against the model on trial
       frames with the erasure enable off).
