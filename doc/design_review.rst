.. ============================================================================
.. design_review.rst : findings of the architecture review
.. ============================================================================

=====================
Design Review
=====================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had no part
in it, working concrete cases through it. Each finding, its fix and the test
or run that covers it are listed in the next table. A row whose test does not
exist yet says so.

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
     - Not yet: erasure decoding is not built. The errata check exists
       without erasures.
   * - DR-2
     - Row 0 fully erased (length 0), row 1 with one error. The equation count
       L <= floor(sum len / (l+1)) counts row 0 as negative and rejects a
       decodable frame.
     - medium
     - The equation check is sum over rows of max(0, len - L) >= L.
     - The equation check with unequal lengths in test-model and test-root-search.
       The directed case with a fully erased row does not exist yet, because
       erasure decoding is not built.
   * - DR-3
     - A commit to a profile that the encoder is streaming rewrites the
       generator under a frame in flight.
     - high
     - Two generator banks per profile with a bank bit captured per encoder
       frame. The next commit waits while a frame uses the bank it would
       overwrite.
     - Not yet: the encoder is not built.
   * - DR-4
     - The encoder LFSR at 16 symbols of one row per clock chains 15 general
       multiplies in a one-clock loop.
     - medium
     - Lookahead coefficients derived per frame, so the loop holds one
       multiply and one XOR tree.
     - Not yet: the encoder is not built.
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
     - Not yet: erasure decoding is not built.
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
