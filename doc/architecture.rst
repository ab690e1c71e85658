.. ============================================================================
.. architecture.rst : microarchitecture, algorithms and budgets
.. ============================================================================

==========================
Tackle-IRS Architecture
==========================

1. Design
=========

The decode path is a chain of units joined by valid/ready handshakes that
carry descriptors. Frames enter in column-major order and are written to the
frame store while the syndrome unit reduces them to syndromes. Only the
syndromes travel through the synthesis engines, the root search and the error
evaluator. The egress reads the stored frame, applies the corrections and
emits the information symbols and one status record per frame.

::

  dec_in -> tk_ingress -+-> tk_syndrome --(syn_desc_t)--> tk_frame_tracker --(locate_job_t)--> tk_root_search
                        |        |                          |     ^                                  |
                        |        v                          v     |                           (eval_job_t)
                        |   tk_ctx_store <---- load ---- tk_synth_engine x NUM_ENGINES               v
                        |        ^                                                           tk_error_eval
                        |        +--------------------------- syndromes -------------------------+   |
                        v                                                                        (verdict_t)
                  tk_frame_store <------------------- read, release ------------------- tk_egress <--+
                                                                                           |  +--> dec_out
   apb -> tk_regs (profiles) -> tk_ingress                                                 +-----> sts

The mathematics follows "Collaborative Decoding of Interleaved Reed–Solomon
Codes and Concatenated Code Designs" (Schmidt, Sidorenko, Bossert), Sections
II to IV: the frequency-domain code definition, heterogeneous IRS codes, the
shared error locator and the t-valid test.

1.1 Units
---------

The modules of the decode path are listed in the next table. The top level
has three synthesis engines (``NUM_ENGINES = 3``). The encoder is described
in Section 8.

=====================  ==========================================================
Module                 Job
=====================  ==========================================================
tk_reset_sync          synchronized release of the reset
tk_regs                APB4 slave, profile staging, commit and validation, IRQ
tk_stats               statistics counters and histogram of t
tk_ingress             beat intake, admission, profile capture, store writes
tk_ingress_delay       delay buffer for the header result, lane map (Section 9.2)
tk_hdr_decoder         header correction, checks and applied profile (Section 9.1)
tk_hdr_bm              header error locator, two iterations per clock
tk_hdr_correct         header root search and information correction
tk_hdr_profile         header fields, commit rules and applied cap
tk_profile_check       commit rules, for tk_regs and the header decoder
tk_frame_store         ring of 1,024 beats in SRAM macros, decode slot list
tk_syndrome            syndromes of every row with its own K, fast path
tk_erasure_capture     erased columns and erasure counts of every row
tk_erasure             modified syndromes of the rows with erasures
tk_ctx_store           per-slot syndromes for the engine load and the evaluator
tk_frame_tracker       in-order queue, dispatch, per-slot results, bypass
tk_synth_engine        multi-sequence synthesis, two frame contexts
tk_root_search         root search and validity checks
tk_error_eval          errata evaluation: locator and value units, final verdict
tk_errata_locator      per-row errata locator, Omega, errata check
tk_errata_values       errata values, consistency and zero checks, verdict
tk_egress              read-ahead, status FIFO, slot and store release
tk_egress_pack         fixes, parity removal, packing, failure policy
tk_egress_erasure      erasure counts per row, value windows, erasure values
tk_fifo, tk_ram_1p     flop FIFO and single-port RAM wrapper
=====================  ==========================================================

2. Descriptors
==============

The shared types are in ``tk_pkg``. A frame owns one of 16 decode slots
(``SLOTS``) from its first ingress beat until the egress takes its verdict,
and the slot number is its tag in every unit: the context store, the
syndrome queue, the tracker's tables and the engines are indexed by it. The
frame's beats are held apart from the slot, at consecutive positions of the
frame store, a ring of 1,024 beats (``STORE_BEATS``), from the first beat
until the egress has read them and taken the verdict. The frame's first
position is ``base`` in its descriptor. The descriptors are listed in the
next table.

================  ==============================  ==========================================================
Type              From, to                        Content
================  ==============================  ==========================================================
profile_t         tk_regs, tk_ingress             l, N, radius cap, erasure enable, policy, K per row
frame_desc_t      tk_ingress, tk_syndrome         slot, store base, ingress verdict, sequence number, profile,
                                                  header flag, header cause and header symbols corrected
lane_t            tk_ingress, tk_syndrome         per lane: valid (not padding), row, column
syn_desc_t        tk_syndrome, tk_frame_tracker   frame_desc_t, fast path, erasure counts, overflow
engine_job_t      tk_frame_tracker, engine        slot, l, sequence length per row
engine_result_t   engine, tk_frame_tracker        slot, Lambda (33 coefficients), L, capacity and ambiguous flags
locate_job_t      tk_frame_tracker, root search   syn_desc_t, Lambda, L, capacity, ambiguous, pass, cap, erase
search_outcome_t  root search, tk_frame_tracker   slot, pass, cause, located columns
trial_row_t       tk_frame_tracker, tk_syndrome   slot, row, raw syndromes, flagged and trial columns
eval_job_t        tk_frame_tracker, evaluator     syn_desc_t, Lambda, L, last pass, cause, located columns
verdict_t         evaluator, tk_egress            outcome, cause, t, corrected count, fixes, erasure values
status_t          tk_egress, status stream        the status record
================  ==============================  ==========================================================

Polynomials are ``poly_t`` with coefficient ``i`` at index ``i``. A row's
syndromes are ``syn_word_t`` with ``S_0`` at index 0. Located columns and
fixes are listed in descending column order, which is stream order, and
unused entries are 0.

3. Unit Handshakes
==================

3.1 Ingress to frame store and syndrome unit
--------------------------------------------

``tk_ingress`` takes a decode slot and a base position from
``tk_frame_store`` on the first beat of a frame and claims ring space for
it. The signals between the two units are listed in the next table.

==================  ========  ===================================================
Signal              Driver    Meaning
==================  ========  ===================================================
``alloc_valid``     store     a slot and a base queue entry are free, and the
                              claimed space leaves room for 128 beats
``alloc_slot``      store     the free slot
``alloc_base``      store     the write pointer, counting a write in the same clock
``alloc_take``      ingress   the frame takes the slot and the base
``alloc_beats``     ingress   beats the frame can write, with ``alloc_take``
``close_valid``     ingress   the frame is closed and writes no further beat
``wr_valid``        ingress   a beat is written at ``wr_pos`` (``wr_data``,
                              ``wr_flags``)
==================  ========  ===================================================

The ingress registers a beat before it looks at it, so the slot and base
are taken with the staged first beat, one clock after the beat was
accepted. By then every beat of the frame before has left the stage and is
at most in the write register, whose write ``alloc_base`` already counts.
No beat of an earlier frame is written after a later frame's base is
fixed. Beats are written to the store from the stage, two clocks after they
were accepted, at most one per clock and without backpressure, at the
store's write pointer (``wr_pos`` is the base plus the beat index modulo
1,024, which the store checks against its pointer). The writes of all
frames therefore fill consecutive ring positions. A short frame ends early
and the next frame's base follows its last beat. The discarded beats of a
long frame and the beats of a profile-error frame are not written.

A frame claims ``ceil(l*N/16)`` beats of its profile with ``alloc_take``,
and none for a profile error. The beats that are still between the ingress
and the store therefore lie inside the claim of their own frame. A long
frame writes exactly its claim, and the close of a short frame gives back
the beats it did not write. ``alloc_valid`` is registered from the claimed
space, which runs from the oldest frame not released to the end of the
newest claim, and requires room for 128 beats (``MAX_BEATS``) beyond it,
because the next frame's profile is not known before its first beat is
accepted. A take or a release reaches ``alloc_valid`` one clock later, and
``alloc_valid`` is low on the clock after a take.

The ingress accepts the first beat of a frame only when ``alloc_valid`` is
high, no first beat is in the stage, the header decoder can start a header
(Section 9.1) and the delay buffer has room for the frame (Section 9.2). A
first beat is therefore refused for two clocks after another. The accepted
beat reserves a place in the frame queue of the delay buffer (the reserved
start), which the frame holds until its first entry leaves the buffer. The
syndrome unit is not asked at this point. Its own frame queue has an entry
for every decode slot, and the frame already holds a slot. The frame takes
its accumulator set only when its first beat leaves the delay buffer.

Towards the syndrome unit it drives one beat per clock without backpressure:
``beat_valid``, ``beat_first`` (with ``beat_desc``, the frame descriptor),
``beat_data``, ``beat_flags`` and ``beat_lane`` (row and column of every lane,
``valid`` low in padding lanes). A flag counts as an erasure of its lane's
row and column only when the lane is valid, the build has ERASURE_EN and the
frame's profile has erasure_en. A frame ends with ``close_valid`` and
``close_desc``, whose ``verdict`` is final. For a good frame the close comes
with its last beat. A short frame closes with its ``tlast`` beat, a long frame
with its ``tlast`` beat (the discarded beats are not sent), and a
profile-error frame sends only the close. Only beats of the expected count
are sent.

These outputs leave through the delay buffer of Section 9.2, in order, so a
beat reaches the syndrome unit in the clock of its store write or later. A
first beat leaves the buffer only while ``start_ready`` is high, or
``start_pair_ready`` when the previous start is still in the buffer's
output register, because the syndrome unit counts a start from the clock
after it sees it. A frame that finds no free accumulator set waits in the
buffer with the frames behind it, and the ingress goes on accepting frames
while the buffer has room.

3.2 Syndrome unit to tracker and context store
----------------------------------------------

For every closed frame, in arrival order, ``tk_syndrome`` drains the raw
syndromes of rows 0 to ``l-1`` into ``tk_ctx_store``, one CTX_SYN word per
clock, and passes every row with erasures to ``tk_erasure`` as a job. The
job writes the row's CTX_MOD and CTX_ERASED words (Section 5.5). Raw
writes take the store's write port ahead of job writes. The ``syn_desc_t``
is offered to the tracker, in arrival order, once every word of the frame
is written. Short, long and profile-error frames write nothing and are
offered with their verdict.

The drain does not wait for the descriptor. It moves on to the next frame
once the last raw word of a frame is written, which frees the frame's
accumulator set, so the erasure work of one frame overlaps the ingress of
the frames behind it. The frame queue has one entry per slot. The
descriptor fields are listed in the next table.

==========  ====================================================================
Field       Value
==========  ====================================================================
erased      per row, its erasure count capped at ``N - K_r`` (``e_r``)
erasures    sum of ``erased`` over the rows
overflow    some row has more than ``N - K_r`` erasures
fast        every raw syndrome of the frame is zero and there is no overflow
==========  ====================================================================

``tk_ctx_store`` holds two ``fakeram7_256x256`` behind ``tk_ram_1p``. A
word holds 32 symbols, and its address is region, slot and row. The top bit
of the region selects the macro, so CTX_SYN and CTX_MOD share the first and
CTX_ERASED has the second, which a build without erasures leaves out. The
regions (``ctx_kind_e``) are listed in the next table.

==========  ====================================================================
Region      Word of slot ``s``, row ``r``
==========  ====================================================================
CTX_SYN     raw syndromes ``S_0`` to ``S_(N-K_r-1)``, 0 above
CTX_MOD     modified syndromes ``T_0`` to ``T_(len_r-1)``, 0 above (equal to
            CTX_SYN for a row without erasures)
CTX_ERASED  erased columns of the row in arrival order (descending column),
            ``e_r`` entries, 0 above
==========  ====================================================================

It has one write port (syndrome unit) and two read ports (tracker for
engine loads, which always reads CTX_MOD, and evaluator, which names the
region), each a request handshake with slot and row, and an in-order
response with valid and no backpressure. Writes take priority, then the
evaluator, then the tracker.

A row without erasures is written once. The store keeps a flag per slot
and row, which a CTX_MOD write sets and a CTX_SYN write clears. A read of
CTX_MOD for a row whose flag is clear is served from CTX_SYN, and a read of
CTX_ERASED for such a row returns 0. The syndrome unit writes CTX_SYN
before the other two regions of a row. A build without erasures has no
flags and serves every row this way.

3.3 Tracker and engines
-----------------------

``tk_frame_tracker`` accepts one ``syn_desc_t`` per clock into an in-order
queue of slot tags (depth ``SLOTS``), and forwards a copy of each to the
egress order port, so the egress can read ahead. A frame that needs decoding
(verdict ok, not fast, no overflow) is dispatched in arrival order to any
engine with ``load_ready``. The tracker sends the ``engine_job_t``
(``load_valid``/``load_ready``) and then, on the following clocks, the
syndrome words of rows 0 to ``l-1`` in order (``syn_valid``, ``syn_row``,
``syn_word``), read from the context store. The sequence length of row ``r``
is ``N - K_r - e_r``, with ``e_r`` from the ``erased`` field of the
``syn_desc_t``, and the words are the modified syndromes (CTX_MOD). The
engine takes them without backpressure. An engine result
(``result_valid``/``result_ready``) is stored per slot, with its capacity
and ambiguous flags. The table keeps Lambda_1 to Lambda_32 only (4,096
bits), because an engine always returns Lambda_0 = 1. Engine results are
searched by the root search as they finish (``locate_job_t``), and the head
of the queue is released to the evaluator (``eval_job_t``) once the outcome
of its last pass is in, or at once for a bypass frame (``decode`` low), as
Section 10.4 describes. The evaluator and the egress take frames in arrival
order.

An engine holds two frame contexts and alternates stages between them on
every clock. The engine registers the job when it is loaded and selects the
first row and the longest length from that register on the next clock, which
is no later than the first syndrome word can arrive. A context finishes
within ``2 * steps + 8`` clocks of its last syndrome word, where ``steps`` is
the sum of the sequence lengths. The ambiguous flag of the result is set
when the uniqueness rule of Section 5.2 fails. The engine keeps the largest
``T - L_T`` of the context while it steps, so the flag costs no clock.

3.4 Root search, evaluator and egress
-------------------------------------

``tk_root_search`` evaluates Lambda at 32 columns per clock, applies the
validity checks of Section 5.3 from capacity to roots, and returns a
``search_outcome_t`` with the located columns in descending order to the
tracker. It holds two job entries, which take jobs and return them in the
order they were taken. The columns
are searched in groups of 32. Group ``g`` holds columns ``255 - 32g`` down
to ``224 - 32g``, and column 255, which no frame has, is ignored.

A decoded job is first searched in a frame pass over the
``G = ceil(N/32)`` groups that hold columns ``N - 1`` down to 0. Every group
is followed by a flag stage, which marks the zeros of Lambda, and a rank
stage, which counts the roots below ``N`` and writes them into the job's
column list. The checks from capacity to degree need no roots and run beside
the pass, in three stages from acceptance. The frame pass settles the cause
when one of these checks failed, when it met a root at a column from ``N``
up in its top group, or when it found ``L`` roots and Lambda has no
coefficient above ``L``. A frame that decodes is therefore settled by its
frame pass. Any other job waits for an outer pass over the ``8 - G`` groups
above, which tells a root beyond ``N`` (cause beyond) from too few roots
(cause roots). For N above 224 the frame pass covers every column, and no
job takes an outer pass.

A new job can be taken in the clock of the last group of a pass, so the
frame passes of consecutive jobs follow each other without a gap. A job
settled by its frame pass is offered ``G + 3`` clocks after it is taken,
and its entry can take a new job in the clock after the offer is taken. It
therefore holds its entry for ``G + 4`` clocks, and the two entries let the
pass of one job overlap the flag, rank and offer of the job ahead. The clocks
from acceptance to the offer and the rate for decoded frames of one N, with
the evaluator ready, are listed in the next table. The rule for any sequence
is ``P_root`` of Section 6.

=============  ===  =============  ==================
N              G    Offered after  Clocks per job
=============  ===  =============  ==================
32             1    4              2.5
33 to 64       2    5              3
65 to 96       3    6              3.5
97 to 128      4    7              4
129 to 160     5    8              5
161 to 192     6    9              6
193 to 224     7    10             7
225 to 255     8    11             8
=============  ===  =============  ==================

A bypass job (``decode`` low) takes no pass and is offered in the clock
after it is taken. It is taken only while the search is idle or in the last
group of a pass, and it leaves after the job ahead of it.

No job is taken while a job waits for its outer pass. The outer pass starts
when the search is free, after the frame pass of the job behind if that one
was taken first. A job with an outer pass is offered at most 21 clocks after
it is taken, or after the job ahead leaves if that is later. The longest
case is a job whose outer pass waits for the eight-group frame pass of a
job taken two clocks after its own frame pass ended. Such a job keeps the
search for eight groups in all, and only failing frames take an outer pass.

``tk_error_eval`` is made of two units joined by a valid/ready handshake that
carries one ``errata_row_t`` per row. ``tk_errata_locator`` holds up to two
frames. For every decoded frame it reads the CTX_SYN word of each row, and
the CTX_ERASED word of each row with erasures, with at most four words in
flight. It forms each row's errata locator and Omega and applies the errata
check. ``tk_errata_values`` takes one row at a time, evaluates its errata
values four columns per clock, applies the consistency and zero checks and
offers the ``verdict_t`` with the final outcome, cause, ``t``, count of
corrected symbols, fixes and erasure values. It also forms the verdict of
frames that are not evaluated: clean for ``fast``, failed with cause overflow
for ``overflow``, failed with the cause of the root search, and short, long
or profile from the ingress verdict. Such a frame travels as a single row
item without data, so verdicts keep the arrival order.

The locator works on one frame while the value unit finishes the previous
one, so the frame period of the evaluator is set by the slower unit. The
figures of the evaluator's designer test, run without backpressure and with
context words two clocks after the request, are listed in the next table.
The model-based unit test measures 83 clocks at l = 8 with 32 located
columns. At the top level, frames with 32 erasures in every row keep one
beat per clock at l = 8 and at l = 1.

================================  ======================  =======  ======
Frame, N = 255, K = 223           Figure                  Reached  Target
================================  ======================  =======  ======
l = 1, 16 errors                  job to verdict          16       16
l = 8, 28 errors                  job to verdict          75       100
l = 1, 16 errors                  frame period            11       16
l = 1, 32 erasures, L = 0         frame period            15       16
l = 8, 32 erasures a row, L = 0   frame period            78       128
================================  ======================  =======  ======

``tk_egress`` takes the order stream from the tracker (``order_valid``,
``order_ready``) into a frame queue of ``SLOTS`` (16) entries. A frame holds
its entry from its order to the release of its store beats. It gives back
its decode slot earlier, when its verdict is taken, so the frames in the
queue and the frames in decode slots can together be more than 16.
``order_ready`` is registered and high only while fewer than 16 frames are
in the queue. While it is low the tracker keeps the order in its output
register and accepts no further descriptor, and the frames behind it wait
in the syndrome unit's queue until the egress releases a frame.

The egress reads the info beats of the head frames into a read-ahead buffer
before their verdict, requesting the ring positions ``base`` to
``base + beats - 1`` (modulo 1,024) of a frame in increasing order
(``rd_valid``, ``rd_ready``, ``rd_pos``, and responses ``rsp_valid``,
``rsp_data``, ``rsp_flags`` in order). The buffer holds 24 beats, and its
pointers wrap at 24. The egress returns the decode slot to the store one
clock after it takes the frame's verdict (``slot_release_valid``,
``slot_release``). The verdict is the last use of the slot outside the
egress, because the context store and the tracker's tables are indexed by
slot. It releases the frame's store beats (``release_valid``, one pulse per
frame, in arrival order, for every frame including short, long and
profile-error ones) once it has read every beat it needs and has taken the
verdict, so the beats can be reused while the data still waits in the
read-ahead buffer. A verdict that arrives while the current frame still
leaves is taken into a hold register of one frame, so the evaluator and the
decode slot are freed without waiting for the egress data. The egress writes
the status record into the status FIFO when it takes the verdict, applies
the fixes and the failure policy, and packs the information symbols.

For a corrected frame whose build and profile enable erasures, the egress
also applies the erasure values of the verdict. It counts the flags of every
row in stream order over the beats it reads, leaving out padding lanes, and
adds the row's ``k``-th erasure value to the row's ``k``-th flagged symbol.
The count of each row is kept across beats, and the values that the next
beat can use are cut out on the clock the beat is taken, one window per row
of ``ceil(16/(r+1))`` values. Each flagged lane then picks its value from
its row's window in the next stage, alongside the fix of its column. A
located column has value 0 in the rows where it is erased, so the two
corrections never meet on one symbol. The values of a frame are replaced
when the frame starts, on the clock that takes the last beat of the previous
frame, so back-to-back frames keep one beat per clock.

A header frame that sends data sends its profile as one beat ahead of its
data (Tackle-IRS Interface, Section 9.5). ``tk_egress_pack`` builds the beat
from the profile in the frame's verdict, which the header decoder gave it,
and registers it when the frame starts. With room at the output,
``tk_egress`` sends the header beat on the clock after the start and pops
the frame's first data beat on the next clock. The header beat takes the
clock that the first data beat would otherwise take, so back-to-back frames
still leave no gap. The beat passes the fix and packing stages whole, with
the frame's MARK, no flags and no ``tlast``, and it is the only beat with
tuser bit 17 (HEADER) set. A frame that sends no data sends no header beat.
The egress copies the header flag and the count of corrected header symbols
from the frame's descriptor into the HEADER and HDR_FIXED fields of the
status record.

4. Frame Store
==============

The store is a ring of 1,024 beats of 128 data bits and 16 erasure flags,
the capacity of eight frames of 2,048 symbols. Two ``fakeram7_256x256``
hold the data, 256 words each, and two ``fakeram7_256x32`` hold the flags. A
word holds two beats: ring position ``p`` is half ``p mod 2`` of word
``p / 2``, and the word's top bit selects the macro. Every macro has a write
phase and a read phase on alternate clocks. Writes come at consecutive ring
positions across frames, so the write side pairs every even position with
the next odd one, whichever frame it belongs to, and writes one word per two
beats; one beat write and one beat read retire every clock. An even beat
waits in a hold register for its partner, and a read of it is served from
there, or from the pending word until that word is in the macro. Read
responses come 3 or 4 clocks after the request.

Space is counted from the oldest frame not yet released (the tail) to the
end of the claimed space (Section 3.1). The store keeps the base of every
allocated frame in a queue of 32 entries, in arrival order, and a release
moves the tail to the next frame's base, or to the write pointer when no
frame is left. A frame is in the queue from its take to its release, and in
that time it holds a decode slot, an entry of the egress frame queue or
both, so the 32 entries cover 16 of each. Slots come from a free list of 16
and go back when the egress takes the verdict. A frame thus holds its slot
for its decode and its beats for its decode and its egress, and a shallow
frame that waits in order behind a deeper one holds only its own beats.

The store admits a frame while the claimed space is at most 896 beats, so
the ring holds the frames that fit in 896 beats and one more. At l = 8,
N = 255 eight frames of 128 beats fill the ring, with or without gaps in the
ingress stream, because the beats on their way to the store are counted in
their own frame's claim. A frame must then release its beats before the
frame eight places later is accepted, 1,024 clocks after its own first beat
at full rate, less the 3 clocks from the egress's release decision to
``dec_in_tready_o``. The release comes before the frame's last egress beat,
at most 127 + 750 clocks after its first beat. Over the 2,000 frames of
``test-measure-rate-l8`` the smallest slack, counted from the last egress
beat, is 144 clocks.

5. Decoding Arithmetic
======================

5.1 Syndromes
-------------

Row ``r``'s syndromes are ``S_i = y(alpha^(K_r + i))`` for ``i = 0`` to
``N - K_r - 1``, where ``y`` is the received row. A symbol ``y_c`` is first
scaled by ``alpha^(K_r * c)`` (a registered twiddle, formed by adding the
symbol's logarithm to the exponent and reading a power table), and the
syndrome array then uses constants that do not depend on the profile. The unit
takes one beat per clock for every profile, including ``N`` not a multiple of
16, so a frame costs exactly ``ceil(l*N/16)`` clocks.

The beat pipeline has three stages (twiddle exponent, twiddle multiply and
row sort, Horner step) and two accumulator sets, one for the frame being
received and one for the frame before it. A set is final 3 clocks after
its frame's last beat and is drained in the next ``l`` clocks. Without
erasures the descriptor of a frame whose set is drained at once follows
its last beat by ``l + 3`` clocks.

5.2 Multi-sequence shift-register synthesis
-------------------------------------------

Row ``r`` supplies a sequence ``s_r`` of length ``len_r = N - K_r - e_r``,
where ``e_r`` is its erasure count (its modified syndromes). A pair
``(Lambda, L)`` with ``Lambda_0 = 1`` and ``deg Lambda <= L`` generates the
sequences when, for every row ``r`` and every ``n`` with
``L <= n < len_r``, the sum over ``j = 0`` to ``L`` of
``Lambda_j * s_r[n-j]`` is zero. The engine finds the shortest such pair by
the varying-length multi-sequence synthesis the reference adopts in Section
IV (its Algorithm 1, after Schmidt and Sidorenko), stated here in full.

The sequences are taken right-aligned: with ``M = max len_r``, row ``r``'s
element ``n`` belongs to time ``tau = n + M - len_r``.

Initialization: ``Lambda = 1``, ``L = 0``. For every row ``r``: auxiliary
``B_r = 0``, stored discrepancy ``D_r = 1``, position ``m_r = -1`` and
excess ``x_r = -1``.

Steps: for ``tau = 0`` to ``M - 1``, for ``r = 0`` to ``l - 1``, with
``n = tau - (M - len_r)``, skip the pair when ``n < 0``. Otherwise:

1. When ``n < L`` the equation at ``n`` does not exist, and the step does
   nothing.
2. Discrepancy: ``d`` is the sum over ``j = 0`` to ``L`` of
   ``Lambda_j * s_r[n-j]``. When ``d = 0`` the step does nothing.
3. Update: ``Lambda' = Lambda - (d / D_r) * x^(n - m_r) * B_r``.
4. Length: when ``n - x_r > L``, row ``r`` takes a new auxiliary:
   ``B_r = Lambda`` (before the update), ``D_r = d``, ``m_r = n``,
   ``x_r = n - L``, and ``L = n - x_r`` (with the old ``x_r``).
5. ``Lambda = Lambda'``.

A frame takes ``sum len_r`` steps. The order of rows within one ``tau`` is
free. Taking the sequences left-aligned gives a longer register for some
inputs, which is the failure of the Feng–Tzeng algorithm for varying lengths
noted in the reference's Section IV. The reference model checks the statement
above against an exhaustive solver.

Uniqueness. Let ``L_T`` be the length after every step of the times
before ``T`` (``L_0 = 0``, ``L_M = L``). A second solution of length ``L``
exists exactly when some ``x^j * U`` with ``j >= 1`` and ``U`` of length
``L - j`` generates the sequences with their last ``j`` elements removed,
and those truncated sequences are the right-aligned input up to time
``M - j``. The pair is therefore unique exactly when

``T - L_T < M - L`` for every ``T`` from 0 to ``M - 1``,

which the engine checks by keeping the largest ``T - L_T`` seen at the
start of each time. A frame whose pair is not unique fails with cause
ambiguous. This also covers the equation count, which a unique pair always
passes. The reference model checks the rule against the rank of the
stacked equations.

The engine keeps every auxiliary pre-scaled and pre-shifted,
``A_r = x^(n+1-m_r) * B_r / D_r`` for the next element ``n+1`` of row ``r``.
``A_r`` is shifted by ``x`` at every step of its row, and the inverse table is
read once, when an auxiliary is recorded, so the update stage holds one
multiply and one add per coefficient. A length that would pass 32 sets the
capacity flag, and the frame fails.

5.3 Validity
------------

A frame is decodable only when every check of the next table holds, in the
order of the failure causes of the interface specification.

==========  =====================================================================
Cause       Check
==========  =====================================================================
capacity    the engine did not flag capacity
radius      ``L <= cap``
equations   sum over rows of ``max(0, len_r - L)`` is at least ``L``
ambiguous   the pair ``(Lambda, L)`` is the only one of length ``L`` (Section 5.2)
degree      ``Lambda_L != 0``
beyond      Lambda has no root ``alpha^(-c)`` for a column ``c`` from ``N`` to 254
roots       the number of roots ``alpha^(-c)``, ``c`` from 0 to ``N-1``, equals ``L``
errata      in every row, ``e_r`` plus located columns not erased in row ``r`` is at
            most ``N - K_r``
consistent  in every row, the coefficients ``deg Gamma_r`` to ``N - K_r - 1`` of
            ``S_r(x) * Gamma_r(x)`` are zero (Section 5.4)
zero        no located column has value 0 in every row where it is not erased
==========  =====================================================================

The consistency check matters only with erasures. Without them
``Gamma_r = Lambda`` and the synthesis already makes those coefficients zero.
With a column erased in row ``r`` and located through another row, the least
common multiple frees one equation of row ``r`` per such column, and a row
that is not a codeword after correction would otherwise pass.

The root search applies the checks from capacity to roots. The errata,
consistent and zero checks need the erased columns or the values, so the
evaluator applies them, and a frame that failed in the root search is not
evaluated. Row ``r`` fails the errata check when ``e_r`` plus the located
columns missing from its CTX_ERASED list exceeds ``N - K_r``. Once the roots
check has passed, ``L`` equals the number of located columns, so a row that
passes the errata check has ``deg Gamma_r <= N - K_r`` and Gamma_r fits the
33 taps of ``poly_t``. When rows fail different checks, the frame carries the
first cause in the interface order, whatever the row.

A decoded frame whose raw syndromes are all zero in every row, and whose
locator has ``L = 0``, is given the outcome clean with ``t = 0``. The
tracker sends such a frame as ``fast`` in normal operation, and a longer
locator on zero syndromes is left to the checks above. The value unit sees
zero syndromes as an Omega that is zero below ``N - K_r``, because
``Gamma_0 = 1``.

The profile's cap never exceeds ``t_max = min(floor(l(N - Kbar)/(l+1)), N - Khat)``,
which the register unit checks at commit as ``cap * (l + 1) <= sum(N - K_r)``
and ``cap <= N - max K_r``.

5.4 Error values
----------------

A located column ``c`` has ``X = alpha^c``. For row ``r`` with syndromes
``S_i``, ``Omega_r(x) = S_r(x) * Lambda(x) mod x^(len_r)``, and the value is

``e = X^(1 - K_r) * Omega_r(X^-1) / Lambda'(X^-1)``

where ``Lambda'`` is the formal derivative.

With erasures, row ``r``'s errata are the located columns and its own erased
columns. Its errata locator is the least common multiple of Lambda and
``Psi_r``,

``Gamma_r(x) = Lambda(x) * product of (1 - alpha^c x)`` over the columns ``c``
erased in row ``r`` that are not located,

so a column erased in one row and located through another is a single root.
``Omega_r = S_r * Gamma_r mod x^(N - K_r)``, and every errata value of row
``r`` is ``X^(1 - K_r) * Omega_r(X^-1) / Gamma_r'(X^-1)``. A located column
erased in row ``r`` takes its row ``r`` value from this formula like any
erased column.

The verdict carries the values in two parts. The fixes list holds the
located columns with one value per row, 0 in a row where the column is
erased. The erasure values hold, per row, the value of each erased symbol
in the order the symbols arrived. The egress counts the erasure flags of
each row as it reads the stored frame (flags in padding lanes, and every
flag of a profile without erasures, are not counted), and adds the value
of the row's ``k``-th flagged symbol to it.

The locator compares the erased columns of a row with the located columns in
a 32 by 32 comparator matrix, which marks both the located columns erased in
the row and the erased columns that are already roots of Lambda. Such an
erased column enters Gamma_r as the factor 1. Two pipeline stages combine the
factors in pairs and then in groups of four into the coefficients of a
polynomial of degree 4. Gamma_r starts from Lambda and takes one group per
clock, one multiply and a five-input sum per tap, so 32 erasures take 8
clocks. Omega_r then takes two clocks on the 8 x 33 multiplier array, which
computes coefficients 0 to 31 of ``S_r * Gamma_r``. A row without factors
passes the pair and group stages when they are empty and starts Omega on the
clock it is taken. Coefficients of the syndrome word at and above ``N - K_r``
never reach coefficients below ``N - K_r``, so their content does not matter.

The value unit evaluates Omega_r and Gamma_r' (from the odd coefficients of
Gamma_r) at ``X^-1`` of four columns per clock in a four-stage pipeline,
first over the located columns and then over the erased columns of the row.
A located column erased in the row is skipped in the first pass, so its
fixes entry stays 0 and its value goes to the erasure values. A row takes
``ceil(L/4) + ceil(e_r/4)`` issue clocks and one clock to take the next row.
The consistency check reads the row item before Omega is cut to ``N - K_r``
coefficients.

5.5 Erasures
------------

Row ``r``'s erasures are its flagged columns ``c`` in stream order,
``Psi_r(x)`` is the product of ``(1 - alpha^c x)`` over its first ``e_r``
erased columns and

``T_i = sum over m of Psi_m * S_(i+e_r-m)``, ``i = 0`` to ``len_r - 1``,

with ``len_r = N - K_r - e_r``. ``T_i`` is coefficient ``e_r + i`` of
``Psi_r(x) * S_r(x)``, which depends on ``S_0`` to ``S_(N-K_r-1)`` alone. A
row without erasures has ``T = S``. An overflow row is treated the same
way with its first ``N - K_r`` columns.

``tk_erasure_capture`` runs beside the syndrome pipeline. It sorts the
counted flags of a beat by row and column offset and appends the erased
columns of each row to a list of 32 per accumulator set, the highest column
of the beat first, with up to 16 appends per clock for one row. The count
saturates at 33, so an overflow stays visible. The drain caps each count
at ``N - K_r``, clears the list past the capped count and hands the row's
syndromes and list to ``tk_erasure``.

``tk_erasure`` holds 8 jobs, each held until both of its words are written.
It applies four erasure factors per clock directly to the syndrome
polynomial, in a pipeline whose only loop is one multiply deep:

1. Issue: four columns of the head job, and a factor of 1 for each
   position at or above ``e_r``.
2. ``alpha^c`` of the four columns and two quadratics
   ``1 + (a + b) x + ab x^2``.
3. The quartic ``1 + c_1 x + c_2 x^2 + c_3 x^3 + c_4 x^4`` of the two
   quadratics.
4. ``v_i = v_i + c_1 v_(i-1) + c_2 v_(i-2) + c_3 v_(i-3) + c_4 v_(i-4)`` for
   the 32 low coefficients, starting from ``v = S`` on the first group of
   the row.

After the last group the writer shifts ``v`` down by ``e_r``, clears it from
``len_r`` on, and writes CTX_MOD, then the list to CTX_ERASED. A row takes
``ceil(e_r/4)`` clocks in the multiply, and the groups of consecutive rows
follow one another without a gap. A frame at l = 8 with every row at 32
erasures needs 64 clocks against its 128 beats, and one at l = 1 needs 8
against 16.

The descriptor latencies measured in the syndrome unit test at N = 255,
K = 223, frames back to back, are listed in the next table.

==============================================  ========  ========
Last beat to descriptor                         l = 8     l = 1
==============================================  ========  ========
no erasures                                     11        4
every row at 32 erasures                        73        17
==============================================  ========  ========

The erasure path holds 132 general GF(2^8) multipliers (128 in the product
stage, 4 in the quadratic and quartic stages), four 256-entry ``alpha^c``
tables, two 512-entry power tables for the products of root pairs, and
about 12,000 flops: 4,096 for the two sets of column lists, 4,096 for the
job syndromes and columns, about 2,700 for the frame queue at 16 entries,
and the rest in the pipeline, the product register and the writer. A build
without erasures leaves out both modules and the store's flags.

6. Budgets
==========

The targets of the block at l = 8, N = 255, K = 223 are listed in the next
table, with the stage budgets that hold them.

============================================  ===============  ===============
Stage                                         l = 8, N = 255   l = 1, N = 255
============================================  ===============  ===============
last beat to syndromes ready                  <= 16            <= 4
same, every row at its erasure limit          <= 100           <= 20
tracker dispatch and engine load              <= 8             <= 4
engine, ``2 * steps + 8``                     <= 520           <= 72
tracker release and root search               <= 16            <= 12
error evaluator                               <= 100           <= 16
egress start and data beats                   <= 8 + 112       14
store beats held, ingress to release          about 910        below 128
============================================  ===============  ===============

The decoder takes a frame every ``P`` clocks on average, with

``P = max(B, (2S + l + 9) / (2E), P_slot, P_root, B (2B + 2S + 60) / (896 + B))``

where ``B = ceil(l*N/16)`` is the frame's beat count, ``S`` is the sum over
rows of ``N - K_r`` (the engine steps) and ``E`` is the number of engines
(3). The first term is the ingress itself. The second is the ``2E`` engine
contexts, each busy for at most ``2S + l + 9`` clocks per frame: the job
register, ``l`` syndrome words and the bound of ``2S + 8`` clocks after the
last word. The third is the 16 decode slots and the fourth the root search,
both given below. The fifth is the frame store. A frame holds its ``B``
beats through its decode and its egress, for about ``2B + 2S + 60`` clocks,
and the store admits a frame while the frames before it claim at most 896
beats, so ``896 + B`` beats are in use when the ring is full (Section 4). For a sequence of frames the engine and
store terms are summed over the sequence. At N = 255 and 32 parity columns
the ingress term wins at every l, so frames of one depth arrive without
stall. Shorter frames
with the same redundancy are bound by the engines (l = 8, N = 128: 88 clocks
for 64 beats; l = 1, N = 64: 12.3 clocks for 4 beats). The formula holds within
10% for frames that decode. Failing frames leave the slots earlier, but can
take an outer pass in the root search (Section 3.4).

At N = 255 the syndrome unit keeps ``start_ready`` high for frames back to
back at any mix of depths and erasure counts. Every such frame lasts at least
16 clocks, a frame's accumulator set is free ``l + 3 <= 11`` clocks after its
last beat, and its erasure products take at most 8 clocks per row against the
16 per row it took to arrive. With shorter frames the drain or the erasure
jobs of a deep frame can still be busy when the next-but-one frame starts,
and ``start_ready`` can then drop for a few clocks.

A frame holds its decode slot from its first beat until the egress takes
its verdict, and verdicts are taken in arrival order. A frame therefore keeps
its slot until the verdict of every earlier frame has been taken, and the
slot term depends on the order of the frames as well as on the frames. For
frame ``i`` with its first beat at ``a_i``, its verdict taken at ``v_i`` and
its last information beat emitted at ``e_i``, the slots give

::

  a_i = max(a_(i-1) + B_(i-1), v_(i-16) + 2)
  v_i = max(a_i + B_i + 2 S_i + 8 l_i + 40, v_(i-1) + 1, e_(i-2))
  e_i = max(v_i, e_(i-1)) + ceil(K_i / 16)

and ``P_slot`` is ``(a_n + B_n - a_1) / n`` over ``n`` frames, which equals
the mean beat count while the slots do not run out. The decode time
``2S + 8l + 40`` from the last beat to the verdict is the engine bound
``2S + 8``, about 32 clocks of syndromes, dispatch and root search, and about
8 clocks per row in the evaluator (616 clocks at l = 8 and N = 255).
``K_i`` is the sum of the row dimensions, so ``ceil(K_i / 16)`` is the
frame's information beats. The egress holds one verdict while it emits the
frame ahead of it, so a verdict also waits until the frame two places ahead
has left. A slot can be allocated again two clocks after its verdict is
taken.

The root search takes frame ``i`` at ``r_i`` and offers it at ``q_i``.
With the evaluator ready, its two job entries and its search stage give

::

  r_i = max(r_(i-1) + 1, r_d + G_d, q_(i-2) + 1)
  q_i = max(r_i + G_i + 3, q_(i-1) + 1)     for a decoded frame
  q_i = max(r_i + 1, q_(i-1) + 1)           for a bypass frame

with ``G_i = ceil(N_i / 32)`` and ``d`` the last decoded frame before ``i``
(Section 3.4). ``P_root`` is ``(r_n - r_1) / (n - 1)`` over ``n`` frames.
For decoded frames of one N it is ``max(G, (G + 4) / 2)``, and bypass
frames among them do not raise it. The rule leaves out frames that take the
outer pass, which only failing frames do.

For frames of one depth the slots hold ``B + 2S + 8l + 40`` clocks per frame
and stay below the ingress at N = 255. In a mix of depths every shallow frame
behind a deep one holds its slot until the deep frame has been decoded and
has left the egress. The slot count covers l alternating 8 and 1 and l drawn
at random from 1 to 8 for every frame, but not a deep frame followed by many
shallow ones. With one l = 8 frame and five l = 1 frames in turn at N = 255
(208 beats per group), about 22 frames start within the latency of one deep
frame. The recurrence gives 47.5 clocks per frame against 34.7 beats, and
``test-measure-depths-l8_5l1`` measured 47.2 clocks per frame with 7,543
stall clocks in 600 frames, against 7,722 from the recurrence.

By the recurrence 32 slots would take this mix without stall, and a trial
build with 32 slots measured none in the same run. The trial synthesis took
7.4% more area, mostly in the tracker's per-slot tables, the syndrome queue
and a third context macro (Tackle-IRS Synthesis, Section 2.5). The block
keeps 16 slots, so such a mix runs below the ingress rate.

The frame store is shared by beats rather than by whole frames, so a frame
that waits in order behind a deeper one holds only its own beats there. A
sequence whose terms all stay within its beats is taken without a drop of
``dec_in_tready_o``.

Timing follows one stage rule: a pipeline stage holds no more than one
general GF(2^8) multiply and one 33-input XOR tree, or two multiplies in
series. Arrays over 4,096 bits are SRAM macros behind ``tk_ram_1p``, unless
they are read in parallel on every clock (Section 7).

7. RAMs
=======

The SRAM macros of the design are listed in the next table. Each sits
behind ``tk_ram_1p``.

===============================  =====================  ======  =====================================
Array                            Macro                  Count   Organisation
===============================  =====================  ======  =====================================
frame store data                 fakeram7_256x256       2       ring of 512 words, top bit selects
frame store erasure flags        fakeram7_256x32        2       ring of 512 words, top bit selects
per-slot syndromes               fakeram7_256x256       1       CTX_SYN and CTX_MOD, 128 words each
per-slot erased columns          fakeram7_256x256       1       CTX_ERASED in the lower 128 words
generator coefficients           fakeram_256x128        2       low and high words of both banks
ingress delay buffer data        fakeram_256x128        2       even and odd entries, 86 words each
===============================  =====================  ======  =====================================

A build without erasures leaves out the two flag macros and the
CTX_ERASED macro, and a build without the encoder leaves out the generator
macros. The two banks of the delay buffer (Section 9.2) are in every
build.

Every other array is held in flops, and none of them is over 4,096 bits
except the encoder's lookahead vectors (two buffers of 21 vectors of 256
bits, 10,752 bits). All 16 lanes of the lookahead LFSR read a vector of the
active buffer on every clock, which a single-port macro cannot serve, so
the vectors stay in flops. The largest flop arrays are listed by unit in the
synthesis report (Tackle-IRS Synthesis, Section 2.4).

8. Encoder
==========

The encoder turns information symbols in the decoder egress format into
complete frames in the decoder ingress format. Every row is encoded
systematically, ``c(x) = u(x) x^p + (u(x) x^p mod g_r(x))`` with
``p = N - K_r``, by one LFSR per row. The LFSRs of all rows advance together
on every output beat, each by the lanes its row holds in that beat, so the
parity of a row is emitted while other rows still take information.

::

  enc_in -> tk_enc_intake --(enc_desc_t)--> tk_enc_plan --(enc_plan_t)--> tk_enc_lfsr -> FIFO -> enc_out
                |   |                                                      ^   ^
                |   +------------------ information beats -----------------+   |
                v                                                              |
          tk_enc_lookahead ------------------- vectors ------------------------+
                ^
          tk_gen_table

8.1 Units
---------

The modules of the encoder are listed in the next table. The shared types
are in ``tk_enc_pkg``.

=================  ===============================================================
Module             Job
=================  ===============================================================
tk_encoder         unit wiring, descriptor FIFO, output FIFO and credits
tk_enc_intake      input handshake, profile capture, length check, buffer tags
tk_enc_lookahead   lookahead vectors from the generator table, two buffers
tk_enc_plan        row, column and role of every lane of each beat, header beats
tk_enc_lfsr        input window, lookahead LFSR per row, output assembly
=================  ===============================================================

8.2 Lookahead LFSR
------------------

The state of row ``r`` is its remainder, held top aligned in 32 symbols: index
``31 - i`` holds coefficient ``p - 1 - i``, and the indices below ``32 - p``
stay zero. With this alignment no index in the loop depends on ``p``. When a
beat gives ``a`` information symbols ``u_0`` (first) to ``u_(a-1)`` to the
row, the state becomes

``R' = shift_a(R) + sum over i < a of (R[31-i] + u_i) * V_(a-1-i)``

where ``shift_a`` moves every symbol ``a`` places up and drops the top ``a``,
and ``V_j`` is ``x^(p+j) mod g_r``, top aligned. The loop therefore holds one
XOR per lane, one general multiply per lane and coefficient, and one XOR tree
of up to 17 terms per state symbol. The state symbol a lane meets is taken by
a one-hot select of at most 26 candidates whose select comes from flops, and
the lane's vector is chosen in the stage before the loop and registered.

A lane belongs to row ``(phi + k) mod l`` and has index ``k / l`` among the
row's lanes of the beat, where ``phi`` is the beat's first stream symbol
modulo ``l``. The index does not depend on ``phi``. A beat that ends the
information of a row (its transition beat) leaves the final remainder in the
state, and the parity lanes of that beat read it from the top down. On the
following beats the state first moves up by the parity lanes already
emitted, so the next parity symbols are again at the top. A frame's first
beat starts every row from zero.

The datapath holds 512 general GF(2^8) multipliers (16 lanes of 32
coefficients) and the lookahead unit 64 more, 576 in all.

8.3 Lookahead vectors
---------------------

``tk_enc_lookahead`` reads a row's generator in one clock. The generator
table keeps the low words of both banks in one macro and the high words in
the other, so a read at bank, profile and row returns both. The response is
aligned as ``V_0 = x^p mod g_r`` (``g_r`` without its leading 1) and
registered. The chain then applies ``V_(j+1) = shift_1(V_j) + V_j[31] * V_0``
twice per clock, the second step taking the first one's top symbol, which is
two multiplies in series. The first clock of a row writes ``V_0``, ``V_1``
and ``V_2``, and every later clock two more, up to ``V_(D-1)`` with
``D = ceil(16/l)``, the most lanes a row takes in a beat. A row therefore
takes ``c = 1 + floor((D - 2) / 2)`` clocks. The next row is read ``c``
clocks after the previous one, so its aligned generator arrives as the chain
finishes that row. The ``l * D`` vectors (at most 21) fill slots
``r * D + j`` of one of two vector buffers. Slot ``s`` is always written from
product ``s mod 3``, the three products being rotated by the phase of the
first slot of the clock, so no slot selects among them.

From the clock a frame's derivation starts, its first beat can issue
``T(l) = 3 + l * c`` clocks later, and the next derivation can start in that
same clock. The values are listed in the next table.

===  ===  ===  ======
l    D    c    T(l)
===  ===  ===  ======
1    16   8    11
2    8    4    11
3    6    3    12
4    4    2    11
5    4    2    13
6    3    1    9
7    3    1    10
8    2    1    11
===  ===  ===  ======

Each buffer carries a tag (profile number, bank, and the entry's l, N and
K) and a count of the frames that use it. A frame whose captured entry
matches a live tag uses that buffer without reading the table. Any other
frame derives into a buffer that no frame uses. A tag also dies when the
bank or the commit state of its profile changes, because every commit
switches the bank. It dies in the clock after the change, so the generator
banks stay off the admission path. A hit in the clock of the change is
still right, because the frame compares the bank and entry it captured. A stream of one profile, or of two profiles in turn,
therefore reads the table only on its first frames.

The first beat of a frame is accepted as soon as the intake's holding
register is free, and the frame is admitted from that register: at once on a
tag hit, else as soon as the lookahead unit is idle and one buffer is unused.
A frame that derives therefore waits at most for one derivation and for the
buffer that the frame two ahead frees with its last beat. Its profile entry
is captured with the first beat, before that wait.
``gen_busy_o`` is high from the clock after the capture to the response of
the last row. The reads of one frame span ``(l - 1) * c + 1`` clocks, at
most 9 (l = 5). Every read uses both macros, so a write from the generator
expansion waits while a read is issued.

8.4 Flow control and rate
-------------------------

The planner prepares one beat plan per clock from the frame descriptor. A
plan is issued to the datapath when its information symbols are in the input
window (16 beats), its vectors are ready, and the output FIFO (eight beats)
has room for it and for every beat already in the pipeline. After issue the
pipeline never stalls, and the beat reaches the output FIFO three clocks
later. The information symbols of a beat are taken from the window at the
position given by a running pointer plus the lane's count of earlier
information lanes, and the input beat that holds a frame's last information
symbol is dropped together with its padding. The descriptor of a frame is
queued as soon as the frame is admitted, ahead of its first beat, and the
window is deep enough that the next frame's descriptor reaches the planner
before the last beat of a frame whose information runs to its last column.

A frame takes ``B = ceil(l * N / 16)`` data beats, and a header frame takes
``H = 2`` header beats ahead of them (Section 8.5). For other frames ``H``
is 0. A frame starts with its first data beat. With the source and the sink
always ready, a frame whose profile has a live vector buffer starts ``H``
clocks after the previous frame's last beat, its header beats taking the
clocks in between. A frame that derives its vectors waits for the lookahead
unit, which is idle at the latest in the clock the previous frame starts,
and for an unused buffer, which the frame before the previous one frees with
its last beat. A derivation that waits for the buffer starts in the clock
after that last beat is issued, which is no later than the clock the
previous frame starts. The frame starts ``T(l)`` clocks after its derivation
does. Its header beats need no vectors and leave straight after the previous
frame's last beat, whether the frame waits for the lookahead unit or for a
buffer. Frame ``k`` therefore starts at most

``P_k = max(B_(k-1) + H_k, T(l_k))``

clocks after frame ``k - 1`` when it derives, and ``B_(k-1) + H_k`` clocks
after it otherwise. It starts earlier only when frame ``k - 1`` itself waited
for the output after its vectors were ready, as a short frame behind a long
one does. The sustained rate of a stream of one l and N, in output symbols
per clock, is listed in the next table. The header beats carry none of the
frame's symbols.

=====================================================  ========================  ============================
Profile change pattern                                 Frames without header     Header frames
=====================================================  ========================  ============================
one profile, or two profiles in turn                   ``l * N / B``             ``l * N / (B + 2)``
a new profile on every frame (more than two in turn)   ``l * N / max(B, T(l))``  ``l * N / max(B + 2, T(l))``
=====================================================  ========================  ============================

At N = 255 every frame has at least 16 beats, more than the longest
derivation (13 clocks), so any sequence of profiles runs at one beat per
clock, with headers or without. The window and the holding register take 17
input beats, so the intake sees the next frame's profile at least 16 clocks
before the current frame ends, even when its information fills every beat.
Shorter frames run below one beat per clock once ``B < T(l)``, for example
11 clocks per frame of 4 beats at l = 1, N = 64.

After the encoder has been empty, the second frame's profile is seen only
when the first frame's input has arrived, so its derivation can overlap only
the first frame's output. When the first frame derives its vectors, its own
output waits for that derivation, and the second frame starts up to
``T(l_2) - T(l_1)`` clocks late. A run of the unit test that began with
l = 1 and then l = 5 showed the 2 empty clocks this gives. When the first
frame's profile has a live vector buffer, the second frame starts
``T(l_2) - 4 - (B_1 - I_1)`` clocks late, where ``I_1 = ceil(sum K_r / 16)``
is the first frame's input beat count, so up to ``T(l_2) - 4`` clocks (9 at
l_2 = 5). The gap cannot be closed without delaying the first frame. A
header frame that follows an empty encoder sends its header beats only once
its vectors are ready, so its data beats follow its header without a gap.

The rates measured by ``make test-encoder-smoke`` with source and sink
always ready are listed in the next table, as output beats times 16 over
clocks.

===============================================================  ========================
Stream                                                           Output symbols per clock
===============================================================  ========================
l = 1, N = 255, one profile, 24 frames                           16.00
l = 3, N = 255, one profile, 12 frames                           16.00
l = 1, N = 255, two profiles in turn, 40 frames                  16.00
l = 1, N = 255, four profiles in turn, 40 frames                 16.00
N = 255, l = 8, 1, 5, 1, 7, 1, 6, 2, 3, 1, 4 in turn, 44 frames  16.00
===============================================================  ========================

``make test-top-enc_rate`` measures the encoder at the top level with the
source and the sink always ready. Its run through all 16 profiles at
N = 255, with l and K changing on every frame (48 frames), left no empty
output clock (2,976 beats in 2,976 clocks). Its runs of shorter frames cycle
three profiles of one l and N with different K for 30 frames, so every
frame derives its vectors, and take the frame period as the span less one
frame over 29. The test requires each period within 10% of the formula. The
results are listed in the next table.

==============  ===  ===  ======  ==================  ===================
l, N            B    T    P       P measured          Symbols per clock
==============  ===  ===  ======  ==================  ===================
1, 64           4    11   11      11.00               5.82
1, 128          8    11   11      11.00               11.64
1, 176          11   11   11      11.00               16.00
2, 64           8    11   11      11.00               11.64
3, 48           9    12   12      12.00               12.00
4, 32           8    11   11      11.00               11.64
5, 32           10   13   13      13.00               12.31
6, 32           12   9    12      12.00               16.00
8, 32           16   11   16      16.00               16.00
==============  ===  ===  ======  ==================  ===================

8.5 Header beats
----------------

A frame whose first input beat has HEADER (Tackle-IRS Interface, Section
9.6) is output as a header frame. The intake captures the flag with the
frame's profile entry and generator bank at the first beat, and the
descriptor carries it to the planner, so the header describes the same entry
as the vectors that encode the frame, whatever commit follows.

The planner builds both header beats and issues them ahead of the frame's
first beat plan, one per clock. Its first stage packs the information
symbols ``u_0`` to ``u_7`` from the captured entry (``l - 1``, ``N`` and
``N - K_r - 1`` of each row below ``l``), with 0 for the rows at and past
``l`` and in every spare bit. Its second stage forms the 24 parity symbols.
The header code is fixed, so its parity is a linear map of the information
symbols. A constant matrix of 8 by 24 symbols is computed from the header
generator at elaboration, and each parity symbol is an XOR tree of eight
constant multipliers, 192 in all, with no general multiplier. Beat 0 holds
``u_0`` to ``u_7`` and the parity coefficients 23 to 16, and beat 1 the
coefficients 15 to 0.

A header plan has no information or parity lanes. It passes the LFSR stages
without changing the state, and its symbols go into the output beat as they
are. The output sets HEADER (bit 20 of ``enc_out_tuser_o``) on beat 0 and
PROFILE on both beats. A header frame that is not admitted in the first
clock its first beat is held waits for the lookahead unit or for a vector
buffer, so a frame ahead of it is still to be output. The intake then queues
the header beats at once as a descriptor of their own, which names no
buffer, and queues the frame's descriptor at admission. These header plans issue without vectors and leave
straight after the last beat of the frame ahead, which gives the frame period
of Section 8.4. Other header plans issue without vectors only on the clock
after another beat has issued. A frame cut or completed for its length keeps
its header, and a frame of an uncommitted profile sends none.

8.6 Wrong length and reset
--------------------------

The intake counts the input beats of a frame against
``ceil(sum K_r / 16)``. A frame with an early ``tlast`` ends its information
at that beat, and the datapath supplies zeros for the rest. A frame without
``tlast`` on the expected beat is cut there, and its further beats are
dropped up to ``tlast``. A frame of an uncommitted profile is dropped whole.
Each case raises ``len_err_o`` for one clock, and ``frame_done_o`` pulses on
the clock after the last output beat of every frame. A reset empties every
queue and buffer tag, and ``enc_in_tready_o`` stays low until the clock
after its release.

8.7 Storage
-----------

The encoder holds its arrays in flops, as listed in the next table. The
vector buffers exceed 4,096 bits but are read in full on every clock, which
no single-port macro can serve.

=============================  ===========  ====================================
Array                          Bits         Use
=============================  ===========  ====================================
vector buffers                 2 x 5,376    21 vectors of 32 symbols each
lane vectors, stage 1          4,096        vector of each lane for the loop
LFSR state                     2,048        8 rows of 32 symbols
input window                   16 x 129     information beats and end flags
output FIFO                    8 x 133      beats, profile and last flag
=============================  ===========  ====================================

The encoder is synthesized with the rest of the block by ``make synth``
(see the synthesis report). Its planner takes two stages, the per-lane row,
index and slot base in the first and the per-row counts as balanced trees in
the second, and it issues one plan per clock.

9. Header Path
==============

The decoder takes header frames (Tackle-IRS Interface, Section 9) through a
header decoder beside the ingress and a delay buffer that holds a frame's
data until its header is decoded, and its egress sends the profile beat of
Section 3.4. This section gives the design of the header decoder and the
delay buffer, which every build contains. The encoder's header beats are
described in Section 8.5.

9.1 Header decoder
------------------

``tk_hdr_decoder`` corrects and checks the two header beats of a frame and
builds the frame's profile. Its ports are listed in the next table.

==================  =====  ============================================================
Signal              Dir    Meaning
==================  =====  ============================================================
``start_ready_o``   out    a header may start, held high from 4 clocks after the
                           previous header's beat 0
``stage_valid_i``   in     the ingress holds a staged beat of any frame; the next
                           one after a beat 0 is that header's beat 1
``stage_header_i``  in     the staged beat is the first beat of a frame whose header
                           is decoded, with beat 0 or when the frame ends on it
``beat_valid_i``    in     a header beat, at most one per clock, beats of a header in
                           order with any gap between them
``beat_second_i``   in     0 on beat 0, 1 on beat 1
``beat_data_i``     in     the 16 header symbols of the beat
``cfg_i``           in     HDR_CFG as captured by the frame, with beat 0
``result_valid_o``  out    the result of a header, exactly ``HDR_LATENCY`` clocks
                           after its beat 1
``result_cause_o``  out    0 for a good header, else the cause of Interface 9.3
``result_prof_o``   out    the applied profile (``profile_t``), when the cause is 0
``result_fixed_o``  out    header symbols changed, 0 to 12
==================  =====  ============================================================

Results leave in the order of the headers and have no backpressure, so the
ingress knows from the beat-1 clock when a frame's result arrives. The two
stage inputs come from registers of the ingress. ``beat_valid_i`` comes
late in the clock, out of the frame checks of the staged beat, so it
selects no wide register: beat 0 arms the next locator unit in a register
of its own, and the next staged beat, which is beat 1, loads the armed
unit. The beat-0 sums and context are taken at every ``stage_header_i``.
``HDR_LATENCY`` is 19 clocks (``tk_pkg``). ``cfg_i`` is sampled with beat 0
only, and HDR_CFG.ENABLE is not used, because the ingress applies it before
it sends the header. ``result_prof_o`` is 0 when the cause is not 0.
``result_fixed_o`` is ``L`` of a correctable header, also when a later check
fails, and 0 for cause 12.

The decoder is pipelined as in the next table, counted in clocks after the
beat-1 clock. Clocks 1 to 12 are the locator units (``tk_hdr_bm``), clocks
13 to 15 ``tk_hdr_correct`` and clocks 16 to 18 ``tk_hdr_profile``.

=======  ==================================================================
Clock    Work
=======  ==================================================================
0        24 syndromes from both beats, load of one of four locator units
1-12     two reformulated inversionless Berlekamp–Massey iterations per
         clock, the second with two multiplies in series
13       root search of all 32 columns, Lambda' and the value numerator of
         the eight information columns, degree check
14       root count against ``L``, inverse of Lambda'
15       error values and the corrected information symbols
16-18    header fields, profile check, applied cap, cause
19       ``result_valid_o``
=======  ==================================================================

Error values are computed for the eight information columns only, because
parity symbols carry no field. A header is uncorrectable unless the locator
length ``L`` is at most 12, the locator has degree ``L`` and it has ``L``
distinct roots among columns 0 to 31.

A new header can start every ``HDR_GAP`` (4) clocks (``tk_pkg``), the length
of the shortest header frame (``l = 1``, ``N = 32``, two header and two data
beats). A locator unit is free again 13 clocks after its load, and beat 1 of
the fourth header after a given one comes at least 14 clocks later, so four
units take headers in turn. ``start_ready_o`` is low for the 3 clocks after
each beat 0. The ingress holds ``dec_in_tready_o`` low at the first beat of
every frame while ``start_ready_o`` is low, because the header bit must not
reach the ready. The decoder sees beat 0 one clock after the ingress accepts
it, so the first beat of a frame that comes straight after a four-beat
header frame waits one clock. A header frame of five beats or more holds up
no first beat.

The commit rules of Interface Section 7.5 are defined once, in
``tk_profile_check``, a pipelined unit that takes a profile on any clock and
returns the reason of its first failing rule two clocks later
(``PROFILE_CHECK_LATENCY``). ``tk_regs`` checks a commit with it and the
header decoder checks the header's profile with it, with a cap of 0 so that
only rules 2, 3 and 7 can fail. The applied cap is found without a divide.
The 31 comparisons ``c * (l + 1) <= S`` for c = 1 to 31 form a thermometer
code, and the position of its top bit is ``floor(S / (l + 1))``, which stays
below 32 because ``S`` is at most ``32 l``. It is then limited by
HDR_CFG.CAP and the smallest row redundancy.

9.2 Ingress and store
---------------------

Every resource of a header frame is reserved at its first accepted beat, as
for a committed-profile frame: the decode slot, the store base, a claim of
``MAX_BEATS`` beats and a place in the frame queue of the delay buffer. The
header beats go to the header decoder and are not written to the ring. Data
beats are written to the ring as they arrive, at most ``MAX_BEATS`` of them,
because a write needs no profile, and the close returns the part of the
claim that was not written, as for a short frame. Admission therefore never
counts a frame that waits for its header, and eight frames of l = 8,
N = 255 still fit the ring.

Only the path to the syndrome unit waits for the header. The data beats,
their flags and the frame's end pass through a delay buffer
(``tk_ingress_delay``) and leave it with the lane map of the decoded
profile. The buffer holds one entry per beat or end, and beside it a frame
queue that holds each frame's descriptor. Data beats past ``MAX_BEATS`` are
not pushed, only the frame's end, so a frame pushes at most
``MAX_BEATS + 1`` entries. Both queues fall through when they are empty, and
a committed-profile frame behind an empty buffer reaches the syndrome unit
in the clock it would without the buffer. The first entry of a frame whose
header went to the decoder waits until the decoder's result is ready, and
the first beat of any frame waits for a free accumulator set (Section 3.1).
Entries leave in order, so the frames behind a waiting frame wait too. A
busy syndrome unit therefore holds off the source only through the room
rule below.

The frame is closed towards the syndrome unit with the outcome of Interface
Section 9.4. A header error, a short header and a profile error close the
frame with no beats sent, as for a profile-error frame without a header.

A first beat is accepted only while the buffer has room for everything the
frame can push and for the last entry of the frame ahead, and while a place
in the frame queue is free. That place is the frame's reserved start. It is
held from the first beat until the frame's first entry leaves the buffer,
and the frame queue cannot overflow. The shortest header frames come every
``HDR_GAP`` clocks and hold a place for about ``HDR_LATENCY + 4`` clocks,
so they use six of the eight places. The spare entries hold twice the beats
that wait for a header result, so header frames back to back are not
refused. The sizes are listed in the next table.

===========================  ==========  =================================================
Quantity                     Value       Rule
===========================  ==========  =================================================
entries                      172         ``MAX_BEATS + 1`` for a frame, 1 for the last
                                         entry of the frame ahead, ``DELAY_SPARE``,
                                         rounded up to an even count
spare entries                42          ``DELAY_SPARE`` of ``tk_ingress``,
                                         ``2 (HDR_LATENCY + 2)`` as shipped
room limit                   42 entries  most entries held when a first beat is accepted
frame queue                  8 places    ``SLOTS``, at most 8
header results               8           FIFO of decoder results, one per place
===========================  ==========  =================================================

The beat data of the entries is held in two ``fakeram_256x128`` behind
``tk_ram_1p``, even entries in one bank and odd entries in the other, and
uses 86 of the 256 words of each. The entry count is even, so the banks
alternate across the wrap. An entry is read in the clock it leaves, and its
data arrives with the buffer's output register. A push that meets a read of
its own bank is written one clock later from a hold register. Pushes and
reads both alternate between the banks, so the bank is free in that clock
and the held entry is not the next one read. A beat that passes the empty
buffer is taken from the push and does not use the banks. The flags and
control of each entry (16 flags, the verdict, and the first, beat and last
bits) stay in flops, 3,784 bits for the 172 entries, below the limit of
4,096 bits.

9.3 Rate and latency
--------------------

The decoder sees beat 1 one clock after the ingress accepts it and gives its
result ``HDR_LATENCY`` clocks later. The result is written into the result
FIFO, and the frame's first entry can leave the delay buffer one clock after
that. When the data beats follow the header without a gap, each reaches the
syndrome unit ``HDR_LATENCY`` clocks later, counted from its own ingress
beat, than a beat of a committed-profile frame, and the frame's latency is
longer by the same amount. Counted from the first beat, where the frame
takes its slot and store claim, the delay is ``HDR_LATENCY + 2``, the two
header beats included, and its beats hold the store that much longer.

A header frame of ``B`` data beats takes ``B + 2`` ingress beats, and a new
header can start every ``HDR_GAP`` clocks. The decoder takes header frames
every ``P`` clocks on average, with

``P = max(B + 2, HDR_GAP, (2S + l + 9) / (2E), P_slot, P_root, B (2B + 2S + 62 + HDR_LATENCY) / (896 + B))``

in the terms of Section 6. ``P_slot`` follows the slot rule of Section 6
with ``B_i + 2`` beats per frame and a decode time of
``2 S_i + 8 l_i + 40 + HDR_LATENCY``, and ``P_root`` is the rule of
Section 6.

At l = 1 the root search term is at most 2.5 clocks per frame at N = 32
and 3 at N = 64, well below the slot and engine terms, so it does not set
the period. ``test-measure-hdr-period-l1_n32`` and
``test-measure-hdr-period-l1_n64`` measure 7.74 and 7.88 clocks per frame,
within 10% of the formula.

10. Trial Erasures
==================

A frame that fails its first decode can often be decoded once its least
reliable columns are erased. The decoder takes a reliability for every
symbol from the inner decoder, ranks the columns of each frame by it, and
decodes a failed frame again with its lowest-ranked columns erased in every
row. Up to three such trials follow the first pass, each erasing more
columns than the one before, and the first pass that decodes gives the
frame's result. A frame that decodes on its first pass is decoded as in
Sections 3 to 5.

The units that change are listed in the next table.

===========================  ==============================================================
Module                       Change
===========================  ==============================================================
tk_ingress                   REL registered with every beat and pushed to the delay buffer
tk_ingress_delay             REL banks beside the data banks (Section 10.2)
tk_trial_select              new, column scores, ranking and trial list of every frame
tk_syndrome                  trial list writes ahead of the descriptor, trial word and
                             taken counts in the descriptor
tk_erasure                   trial rows from the tracker, CTX_MOD written only
tk_ctx_store                 CTX_TRIAL region, region named on the tracker's port
tk_frame_tracker             search queue, outcome table, fit test, release when final
tk_trial_job                 new, part of the tracker, trial rows for the erasure unit
tk_root_search               jobs in completion order, outcome back to the tracker
tk_errata_locator            trial columns in every row's errata, merged column list
tk_errata_values             values of the trial columns into the column list
tk_regs, tk_profile_check    trial words, commit rule 9
tk_hdr_profile               check of HDR_TRIAL against the header's code
tk_egress, tk_stats          TRIAL field, two counters
tk_irs_top                   REL of 7 on every lane of the encoder output
===========================  ==============================================================

10.1 Soft information and ranking
---------------------------------

The decoder ingress tuser gains the field of the next table, which makes
``dec_in_tuser_i`` 69 bits wide. The reliability of lane ``k`` is
``REL[3k+2:3k]``.

========  ========  ==========================================================
Bits      Name      Description
========  ========  ==========================================================
68:21     REL       reliability of each lane, 0 least reliable, 7 most
                    reliable, valid on every beat
========  ========  ==========================================================

REL is ignored in padding lanes and on the two header beats of a header
frame. The encoder output sets REL to 7 on every lane, so
``enc_out_tuser_o`` is 69 bits wide as well.

Column ``c`` of a frame, from 0 to ``N - 1``, is a candidate unless one of
its rows has a flag that the decoder takes. A flag is taken as in Section
3.1, in a valid lane and only when the build has ERASURE_EN and the frame's
erasure enable (of its profile, or of HDR_CFG for a header frame) is on.
With the erasure enable off every column is a candidate. Trial erasures and
flags therefore never meet on one symbol.

The score of a column is the sum of REL over its ``l`` rows, from 0 to
``7l`` (``SCORE_W`` is 6 bits). The candidates are ranked by score, lowest
first, and a tie goes to the column sent first, which is the higher column.
Trial ``k`` erases the first ``e_k`` candidates of the ranking in every row.
Because ``e_1 < e_2 < e_3``, every column of trial ``k`` is also erased by
trial ``k + 1``. A frame with fewer than ``e_k`` candidates would erase all
of them in trial ``k``, and such a trial is never run (Section 10.4).

For example, at l = 2 with candidate columns 9, 8, 7 and 6 scoring 3, 1, 3
and 0, the ranking is 6, 8, 9, 7. With ``e_1 = 2`` trial 1 erases columns 6
and 8, and with ``e_2 = 3`` trial 2 also erases column 9, which is sent
before column 7 at the same score. The reference model forms the list with
``tkm::select_trials``.

10.2 Selection unit
-------------------

``tk_trial_select`` ranks the columns of every frame and gives its trial
list. It takes the beats that enter the syndrome unit, in the same clocks,
with their lane map, flags and REL, so a header frame is ranked with the
lane map of its decoded profile. Its ports are listed in the next table.

======================  ===  ==============  ================================================
Port                    Dir  Type            Description
======================  ===  ==============  ================================================
``start_ready_o``       out  logic           a first beat can be taken in the next clock
``start_pair_ready_o``  out  logic           the same, when this clock carries a first beat
``beat_valid_i``        in   logic           a beat, at most one per clock, no backpressure
``beat_first_i``        in   logic           first beat of a frame
``beat_desc_i``         in   frame_desc_t    descriptor, sampled with the first beat
``beat_trial_i``        in   trial_cfg_t     trial word, sampled with the first beat
``beat_flags_i``        in   16 bits         erasure flag of each lane
``beat_lane_i``         in   lane_t x 16     valid, row and column of each lane
``beat_rel_i``          in   48 bits         REL of each lane, lane ``k`` at bits 3k+2:3k
``close_valid_i``       in   logic           the frame is closed
``close_desc_i``        in   frame_desc_t    descriptor with the final verdict
``list_valid_o``        out  logic           a list is offered
``list_ready_i``        in   logic           the list is taken
``list_slot_o``         out  4 bits          decode slot of the list's frame
``list_o``              out  trial_list_t    the list
======================  ===  ==============  ================================================

The start handshake is that of the syndrome unit (Section 3.1). A first beat
may arrive in the clock after ``start_ready_o`` was high, or after
``start_pair_ready_o`` was high when that clock carried a first beat too,
because a start is counted only from the clock after it. Both outputs come
from registers. ``start_ready_o`` is high while fewer than 16 frames are in
the unit and the score ring has room for a frame of 255 columns, and
``start_pair_ready_o`` while fewer than 15 are in the unit and the ring has
room for two such frames. A frame is in the unit from its first beat, or
from a close without beats, until its list is taken. A close without beats
is not gated. It finds a free entry as long as every frame keeps its decode
slot until its list has been taken, which the integration must keep and an
assertion of the unit checks.

A flag counts when its lane is valid, the unit's ERASURE_EN parameter is set
and the frame's ``erasure_en`` is on (Section 10.1). The trial word and the
descriptor are sampled with the first beat and kept to the close. Only
``count`` and ``erase`` of the trial word are used, and the radius caps are
left to the tracker.

Every close gives exactly one list, in close order, so the lists pair up
with the descriptors of the syndrome unit. A close whose verdict is not ok,
a close without beats and a frame with TRIALS = 0 give an empty list, with
every column, level and taken count 0. An empty list takes one clock of the
pass instead of ``ceil(N/32)``.

A frame is processed in the following stages. ``G = ceil(N/32)`` is the
frame's number of column groups.

1. S1, rows within the beat. Each lane sums the REL of the earlier rows of
   its column that fall in the same beat, and ORs their flags.
2. S2, finished columns. A column that started in the beat before adds the
   partial sum carried from that beat's last lane. A column is final at the
   lane of its row ``l - 1``, and up to 16 columns end in one beat
   (l = 1). A flagged column takes the score 63. The final columns are
   sorted into 16 slots by the low four bits of their stream position
   ``N - 1 - c``.
3. S3, ring and counts. The scores are written into the frame's groups of
   the score ring, and for every score ``s`` from 0 to 56 the count
   ``C(s)`` of candidates with a score of at most ``s`` adds the number of
   final columns of the beat at or below ``s``. The counts are cleared by
   the frame's first beat.
4. Thresholds, once S3 holds the counts of the last beat. For every trial
   ``k`` in use the unit takes ``taken_k = min(e_k, C(56))``, the bound
   ``T_k``, the smallest ``s`` with ``C(s) >= taken_k``, and the quota
   ``q_k = taken_k - C(T_k - 1)`` (``C(-1) = 0``). Trial ``k`` takes every
   candidate scoring below ``T_k`` and the first ``q_k`` candidates scoring
   ``T_k`` in stream order. The three results are stored with the frame's
   entry in a frame queue of 16 entries, in close order.
5. Pass, one group of 32 columns per clock. The head of the frame queue is
   read from the group of column ``N - 1`` down, the groups of the root
   search (Section 3.4), through four stages. P0 reads the group from the
   ring and compares every score with every ``T_k``, a position past the
   frame's last column reading as 63. P1 forms running counts within the group of the
   scores at each bound and of those below the bound of the last trial in
   use. P2 gives each column its level, the first trial that takes it, from
   the quota that earlier groups left, and the list index of each column the
   last trial takes, which is the number of columns already placed plus
   those before it in the group. P3 writes each of the 32 list entries from
   the column whose index names it, and the list is registered after the
   last group.

Every trial's columns are a subset of those of the last trial in use, so the
last trial alone places the columns in the list, and the other trials only
set the levels.

The scores wait for the pass in a ring of 24 groups of 32 columns, two
arrays of 16 scores per group, 2,304 bits each and 4,608 in all, in
flops. A frame reserves ``G``
groups at its first beat and the pass gives each group back as it reads it.
``start_ready_o`` cannot see the length of the next frame, so every start
needs 8 free groups, the largest frame. The other 16 groups hold a largest
frame waiting for its pass together with the short frames that follow it at
full rate until its pass has freed its groups. Each array is under the
4,096 bits of Section 7, and the ring is written in the clock that the pass
reads it, which a single-port macro could not serve in any case.

Score 63 lies above the largest score, ``7l = 56`` at l = 8, so a flagged
column is counted in no ``C(s)`` and taken by no trial, and neither is a
position past the frame's last column. The other arrays of the unit are
small: the counts are 57 words of 8 bits and the frame queue 16 entries of
79 bits.

The list is offered with ``list_valid_o`` and held until ``list_ready_i``.
While it waits, the pass and its four stages hold, while S1 to S3 and the
thresholds go on taking beats, because the beats have no backpressure.
Closed frames then wait in the frame queue with their thresholds, and
``start_ready_o`` drops once 16 frames are in the unit or the ring has no
room for a largest frame, so a held list reaches the ingress only through
the start handshake.

The list of a frame is offered ``7 + G`` clocks after its close, which comes
with the last beat, when the unit is idle and the output ready. Counting the
close as clock 0, the S1 to S3 registers are loaded by clocks 1 to 3, the
thresholds are formed in clock 3, the pass issues its groups in clocks 4 to
``G + 3``, and the registers after P0, P1, P2 and P3 add four clocks.
``test-trial_select`` measures 15 clocks at N = 255 for l = 1 and l = 8,
and 8 clocks at l = 1, N = 32. A pass never takes more clocks than the beats
of its frame, and the thresholds are pipelined, so with the output ready the
unit keeps one beat per clock at every profile, frames of two beats
included.

The unit is connected to the block in a build with ERASURE_EN as described
below. A build without erasures leaves out the unit, the REL banks and the
CTX_TRIAL writes, and every descriptor carries TRIALS = 0.

- REL banks. The delay buffer holds 172 entries, and their REL would take
  8,256 bits, over the limit of Section 6, while the two data banks are full
  (DR-30). REL is therefore held in two ``fakeram_256x128`` of its own
  behind ``tk_ram_1p``, even entries in one and odd entries in the other,
  using 48 of the 128 bits of 86 words of each. The REL banks are written
  and read in the same clocks and at the same addresses as the data banks,
  through the same hold register, so the timing of the buffer does not
  change. A beat that passes the empty buffer takes its REL from the push.
  The ingress gives REL with every beat to the syndrome unit
  (``beat_rel_o``), in the clock of its data.
- Start. The delay buffer releases a first beat only when both the syndrome
  unit and the selection unit grant it. The two ``start_ready_o`` outputs
  are ANDed, and so are the two ``start_pair_ready_o`` outputs.
- Trial word. The ingress captures the trial word of a committed profile,
  or HDR_TRIAL for a header frame, with the profile at the first beat. The
  header decoder carries HDR_TRIAL with the header and checks it against
  the decoded code with the commit rules of ``tk_profile_check``, which it
  already runs on every header, and a word is kept only when every rule
  passes. A failing word is cleared in the delay buffer
  before the frame's first beat leaves, so the unit sees TRIALS = 0 and its
  assertion on the rules of ``e_k`` holds for every first beat.
- CTX_TRIAL writes. The syndrome unit takes each list in close order and
  writes its two CTX_TRIAL words through its write port, behind its raw
  writes and ahead of erasure job writes, and takes the list with the
  second write. It offers the descriptor of a frame with rows and trials in
  use only once both words are written, so the tracker never reads a list
  that is not in the store. The descriptor also carries the trial word and
  the counts ``taken_k``. An empty list is taken without a write. The
  descriptor of a frame without rows or with TRIALS = 0 does not wait for
  its list, which can then arrive after the descriptor, so such a frame
  must keep its decode slot until its list has been taken.

With the write port free, the two words are written ``7 + G`` and ``8 + G``
clocks after the last beat, and the descriptor can be offered ``9 + G``
clocks after it, against ``l + 3`` clocks for the syndromes of a frame
without flags (Section 5.1). The descriptor of a frame with trials in use
is therefore held

``Y = max(0, ceil(N/32) + 6 - l)``

clocks longer than without. At N = 255 this is 6 clocks at l = 8 and 13 at
l = 1. At l = 8 the descriptor then follows the last beat by 17 clocks, one
more than the stage budget of 16 in Section 6, and at l = 1 by 17 clocks
against 4. Frames with flags are held less or not at all, because their
erasure jobs delay the descriptor anyway. ``test-syndrome`` runs the
selection unit beside the syndrome unit and measures the clocks from the
last beat to the descriptor of a lone frame at N = 255 without flags. The
figures are listed in the next table and agree with the formula.

=====  ===================  ================  =====
l      TRIALS = 0           Trials in use     Y
=====  ===================  ================  =====
8      11                   17                6
1      4                    17                13
=====  ===================  ================  =====

The list is the ``trial_list_t`` of ``tk_pkg``. Entry ``i`` holds a column
``col[i]`` and its level ``level[i]``, the first trial that erases it. The
entries are in stream order (descending column) and packed from entry 0,
and an unused entry has column and level 0. ``taken[k-1]`` is the number of
columns trial ``k`` erases, ``min(e_k, candidates)``. The list fills two
words of the region CTX_TRIAL (``ctx_kind_e`` value 3), words ``128 + 8s``
and ``129 + 8s`` of the second context macro for slot ``s``, 32 of the 128
words of its upper half. Word 0 is bits 255:0 of the packed structure and
word 1 its bits 337:256, as listed in the next table.

======  ============  =========================================================
Word    Bits          Field
======  ============  =========================================================
0       8i+7:8i       ``col[i]``, i = 0 to 31
1       2i+1:2i       ``level[i]``, i = 0 to 31
1       6j+69:6j+64   ``taken[j]``, j = 0 to 2
1       255:82        0
======  ============  =========================================================

10.3 Settings
-------------

Each profile gains a trial word, which is staged and committed with the
profile. Header frames take theirs from HDR_TRIAL0 and HDR_TRIAL1. The
registers are listed in the next table. The group of a committed profile (``0x100 + 16p``) has
only one free word, ``0x10C + 16p``, so the two committed words take a page
of their own at 0x400 with the same stride, and the profile number is
address bits 7:4 in both pages. Words ``0x408 + 16p`` and ``0x40C + 16p``
stay free.

=============  ===============  ======  ==========  ======================================
Offset         Name             Access  Reset       Description
=============  ===============  ======  ==========  ======================================
0x018          STAGE_TRIAL0     RW      0x0         staged TRIALS and erasure counts
0x01C          STAGE_TRIAL1     RW      0x0         staged trial radius caps
0x034          HDR_TRIAL0       RW      0x0         TRIALS and erasure counts, header frames
0x038          HDR_TRIAL1       RW      0x0         trial radius caps, header frames
0x400+16p      PROF_TRIAL0(p)   RO      0x0         committed TRIALS and erasure counts
0x404+16p      PROF_TRIAL1(p)   RO      0x0         committed trial radius caps
=============  ===============  ======  ==========  ======================================

The fields of the two words are listed in the next table, in the same
layout for the staged, committed and header registers. The other bits are
reserved and read 0. In ``trial_cfg_t`` the fields are ``count`` (TRIALS),
``erase[k-1]`` (``e_k``) and ``cap[k-1]`` (``c_k``).

=========  ======  ======  ====================================================
Word       Bits    Field   Description
=========  ======  ======  ====================================================
TRIAL0     1:0     TRIALS  trials in use, 0 to 3
TRIAL0     13:8    E1      ``e_1``, columns erased by trial 1
TRIAL0     21:16   E2      ``e_2``, columns erased by trial 2
TRIAL0     29:24   E3      ``e_3``, columns erased by trial 3
TRIAL1     5:0     C1      ``c_1``, radius cap of trial 1
TRIAL1     13:8    C2      ``c_2``, radius cap of trial 2
TRIAL1     21:16   C3      ``c_3``, radius cap of trial 3
=========  ======  ======  ====================================================

Trial ``k`` has its own largest radius, the ``t_max`` of Section 5.3 with
``e_k`` columns erased in every row:

::

  t_max_k = min(floor(sum over rows of (N - K_r - e_k) / (l + 1)),
                min over rows of (N - K_r - e_k))

The radius applied to a frame in trial ``k`` also counts the frame's flags
(Section 10.4). A commit checks the trial word after the checks of the
interface specification (Section 7.5) and is refused with reason 9 (TRIAL)
when a rule of the next table fails for a trial ``k`` from 1 to TRIALS and a
row ``r`` below ``l``. Rules d and e are ``c_k <= t_max_k`` without a divide. The
fields of trials past TRIALS are not checked and are stored as written.

=====  =========================================================================
Rule   Check
=====  =========================================================================
a      ``e_1 > 0``, and ``e_k > e_(k-1)`` for ``k > 1``
b      ``e_k <= 32``
c      ``e_k <= N - K_r``
d      ``c_k * (l + 1) <= sum over rows of (N - K_r - e_k)``
e      ``c_k <= N - K_r - e_k``
=====  =========================================================================

A refusal with reason 9 sets STATUS.REFUSED, STATUS.REASON and
IRQ_STATUS.REFUSED like any other, and reason 9 is reported only when
reasons 1 to 7 pass. The rules are part of ``tk_profile_check`` and are
evaluated within ``PROFILE_CHECK_LATENCY``, so the commit timing and
``HDR_LATENCY`` do not change. A frame captures the trial word with its
profile entry at its first beat and keeps it to its end, so a commit while a
frame is in its trials does not change them.

A header frame captures HDR_TRIAL0 and HDR_TRIAL1 with HDR_CFG at its first
beat. The header decoder checks the captured word with the same rules
against the header's ``l``, ``N`` and ``K_r`` (DR-29). A word that fails
runs no trial for that frame. The frame is decoded on pass 0 alone with
TRIAL 0, and the failure is not a header cause, raises no interrupt and
changes no outcome. HDR_CFG.CAP does not bound ``c_k``. The profile beat
that leads the egress data of a header frame (Section 3.4) carries no trial
word.

In a build without erasures the six trial registers read 0 and ignore
writes. A commit then takes TRIALS as 0, which passes every trial rule, so
no commit is refused with reason 9, and no frame runs a trial. The build leaves out ``tk_trial_select``, the
REL banks and, with the second context macro, CTX_TRIAL. BUILD.VERSION reads
0x0102 in release 1.2.

10.4 Decode flow
----------------

Pass 0 is the decode of Sections 3 to 5, with the flags alone and the
frame's radius cap. Trial ``k`` decodes the frame again with, in row ``r``,
the row's ``f_r`` flagged columns (the ``erased`` field of the descriptor)
and the ``e_k`` columns of trial ``k`` erased. Pass ``k + 1`` (trial
``k + 1``) runs when all of the following hold:

- pass ``k`` failed in the engine or the root search, with cause capacity,
  radius, equations, ambiguous, degree, beyond or roots
- ``k + 1 <= TRIALS``
- every row keeps ``f_r + e_(k+1) <= N - K_r``
- the frame has at least ``e_(k+1)`` candidates (``taken_(k+1) = e_(k+1)``)

Otherwise pass ``k`` is final and no later trial runs. A failure found in
the evaluator (errata, consistent, zero) is final and starts no trial.
Fast-path, overflow, short, long, profile-error and header-error frames
never run a trial. The parameters of trial ``k`` are listed in the next
table.

==================  ===========================================================
Quantity            Trial ``k``
==================  ===========================================================
erased columns      row ``r``'s flags and the ``e_k`` columns of trial ``k``
sequence length     ``len_r = N - K_r - f_r - e_k``
radius              ``min(c_k, t_f)``, where ``t_f`` is ``t_max_k`` taken
                    with ``f_r + e_k`` in place of ``e_k``
checks              those of Section 5.3, with ``e_r = f_r + e_k``
==================  ===========================================================

The radius ``t_f`` counts the frame's flags as well as the trial's columns.
A locator of degree ``L <= t_f`` leaves at least ``L`` equations and has at
most ``f_r + e_k + L <= N - K_r`` errata in every row, so a trial never
fails on the equation count or the errata check. A locator past ``t_f``
fails with cause radius, and the evaluator can fail a trial only with cause
consistent or zero.

The cap ``c_k`` is checked at commit against ``t_max_k``, which counts no
flags, so it leaves no margin for them. This is a weakness of the design.
In a frame with flags ``t_f`` can fall to half of the syndromes that the
trial leaves, and the trial then decodes up to the full capability of those
syndromes. At l = 1, N = 255, K = 223 with the trial word (8, 8), (16, 4),
(24, 0), a frame with 8 flags and 22 errors of the lowest REL leaves trial 2
eight syndromes and a radius of 4. The model miscorrected 528 of 20,000
such frames (2.6%) in trial 2. In a second run of 20,000 it miscorrected
520, and a further 267 (1.3%) failed in trial 2 with cause consistent, which
is final, although trial 3 erases every error. Frames without flags showed no miscorrection, because
trial 2 then keeps 16 syndromes for its radius of 4.

The loop of the tracker, the erasure unit, the engines and the root search
is drawn below.

::

  tk_syndrome --(syn_desc_t)--> tk_frame_tracker --(engine_job_t)--> tk_synth_engine x 3
                                 |  |  |  ^  ^                              |
                                 |  |  |  |  +------ engine_result_t -------+
                                 |  |  |  |
                                 |  |  |  +--------------- outcome ---------------+
                                 |  |  |                                          |
                                 |  |  +--(locate_job_t, completion order)--> tk_root_search
                                 |  |
                                 |  +--(trial rows, tk_trial_job)--> tk_erasure --> CTX_MOD
                                 |
                                 +--(eval_job_t, arrival order)--> tk_error_eval

An engine result is written into the slot's entry of the Lambda table as
today, and its slot is pushed into the search queue, a FIFO of ``SLOTS``
entries in completion order. The tracker forms the ``locate_job_t`` of the
queue's head from its tables, with the pass's sequence lengths and radius.
The root search takes jobs and searches them as in Section 3.4, and returns
its outcome to the tracker (slot, cause, number of located columns and the
columns) instead of offering it to the evaluator. A frame behind one in its
trials is therefore searched as soon as its engine finishes, and can start
its own trials without waiting.

The tracker keeps the outcome of each slot in a table. The cause, count and
pass (12 bits per slot) are flops. The located columns (256 bits per slot)
are written only for an outcome without a cause, into a
``fakeram7_256x256`` behind ``tk_ram_1p`` that uses 16 of its 256 words,
because the table holds 4,288 bits in all. A write takes the macro ahead of
a read for the release, which then waits one clock. A failed outcome
is given the fit test, and a frame whose next trial fits enters the trial
queue (``SLOTS`` entries). Any other outcome makes the frame final.

``tk_trial_job`` builds the trial jobs one at a time in queue order, with
its reads issued back to back. For trial ``k`` of slot ``s`` it works as
follows.

1. It reads both CTX_TRIAL words of the slot and packs the ``e_k`` columns
   whose level is 1 to ``k`` into a list, by a prefix count over the 32
   levels.
2. For every row ``r`` below ``l`` it reads CTX_SYN, and CTX_ERASED when
   ``f_r > 0``, and gives the erasure unit a row job with the raw
   syndromes, the ``f_r`` flagged columns followed by the trial's columns
   (the packed list shifted by ``f_r``), and the count ``f_r + e_k``.
3. The erasure unit computes the modified syndromes of Section 5.5 and
   writes CTX_MOD only, which sets the row's modified flag. CTX_SYN and the
   flag list in CTX_ERASED stay for later trials and the evaluator.
4. Once all ``l`` rows are written, the engine job with the trial's
   sequence lengths joins the dispatch queue, and the engine loads CTX_MOD
   as in Section 3.3.

The tracker's port of the context store names the region, as the
evaluator's does. CTX_ERASED is read only for rows with flags, because a
trial sets the modified flag of every row and the CTX_ERASED word of a row
without flags can still hold the list of an earlier frame in the slot.

The trial rows reach ``tk_erasure`` through ports of ``tk_syndrome``, which
are listed in the next table. In a build without erasures
``trial_row_ready_o`` is low and ``trial_done_valid_o`` never pulses.

======================  ===  ===========  ==========================================
Port                    Dir  Type         Description
======================  ===  ===========  ==========================================
``trial_row_valid_i``   in   logic        a trial row is offered
``trial_row_ready_o``   out  logic        the row is taken
``trial_row_i``         in   trial_row_t  slot, row, last flag, count ``f_r + e_k``,
                                          ``N - K_r``, raw syndromes and columns
``trial_done_valid_o``  out  logic        the last row of a trial job is written
``trial_done_slot_o``   out  4 bits       slot of that trial job
======================  ===  ===========  ==========================================

A trial row is taken only in a clock in which it can start its multiply at
once: no row of either source waits to issue, the syndrome unit offers no
job in the same clock, and at most three of the eight job entries are held.
Four entries therefore stay free for the syndrome unit after every take, and
a row of the syndrome unit never waits behind a trial row. The drain of a
new frame is held up by at most the four trial rows in the pipeline. The
row's first group of columns is issued straight from the port, and the row
keeps its entry until its CTX_MOD word is written. ``trial_row_ready_o`` is
formed in the clock it is used, from the job of the drain and the write
handshake of the context store.

The rows are written in the order they were taken, so the rows of a trial
job, which the tracker offers in order, are written in order as well. When
the CTX_MOD write of the row marked ``last`` is accepted, the erasure unit
pulses ``trial_done_valid_o`` once with the slot of the job.

A frame's passes run strictly one after another (DR-28). Trial ``k + 1``
starts only once pass ``k``'s outcome has returned, which is after pass
``k``'s engine load and root search. The slot has one CTX_MOD word per row,
one Lambda entry and one outcome entry. A trial started earlier would
overwrite CTX_MOD, because writes come first at the store, while the
engine load of pass ``k``, which has the lowest priority, still reads it.
The engine would then run the trial's syndromes with pass ``k``'s lengths,
and the result would depend on read timing. With one pass in flight per
slot the results do not depend on timing, and the loop holds at most one
job per slot. Its trial, dispatch and search queues have ``SLOTS`` entries
each and cannot overflow, so the loop cannot deadlock. An assertion in the
tracker checks that every slot is in at most one stage of the loop.

The head of the in-order queue is released to the evaluator once it is
final, a bypass frame at once and a decoded frame once the outcome of its
last pass is in the table. The ``eval_job_t`` is formed from the
descriptor, the Lambda entry and the outcome, with the located columns read
from the table a clock ahead, and it carries the number of the last pass.
A frame whose last pass failed in the root search carries its cause and is
not evaluated. Bypass frames no longer pass through the root search. The
evaluator and the egress still take frames in arrival order.

The built loop settles the following details.

- Every engine result is taken in its clock, as before. The search queue is
  a flop array that takes the results of one clock in engine order, and its
  head sits in a register of its own, as the head of the in-order queue does.
- The fit test of each trial is formed when the descriptor is accepted and
  kept as three flags per slot. A failed outcome of pass ``k`` selects the
  flag of trial ``k + 1``. In a build without erasures no trial fits.
- The root search forms the radius of a trial itself from ``cap`` and
  ``erase`` of the job. Every row keeps ``N - K_r - f_r - e_k`` syndromes
  in the first check stage, the second stage registers their sum and which
  rows keep fewer than ``L``, and the third fails the radius when
  ``L > c_k``, when ``L * (l + 1)`` exceeds the sum, or when a row keeps
  fewer than ``L``. Pass 0 keeps the radius ``cap`` and the checks of
  Section 3.4. The unit still holds two jobs, which it offers in acceptance
  order.
- The trial job keeps its job until the erasure unit reports the last row
  and the engine job has entered the dispatch queue, so the next trial job
  starts after the done pulse. Its reads go out back to back into a buffer
  of four words. The trial's columns are packed in two clocks after the
  second list word, and a row is then given to the erasure unit every two
  clocks, or three for a row with flags. ``test-tracker`` measures at best
  10 clocks at l = 1 and 25 at l = 8 from the first CTX_TRIAL read to the
  last row.
- The pass 0 job of a new descriptor is held in a register and enters the
  dispatch queue a clock after the descriptor is taken. The engine job of a
  trial enters the queue in a clock without such a pass 0 job.
- On the tracker's port of the context store the engine loads go ahead of
  the trial job, and a request that waits keeps its owner until it is taken.
- A decoded frame whose last pass located columns reads them from the
  macro only while the evaluator register will be free in the next clock,
  so such frames leave at most every second clock. Every other frame can
  leave in the clock it becomes the final head.

10.5 Evaluation and column list
-------------------------------

For a frame whose last pass is trial ``k``, the errata locator first reads
the two CTX_TRIAL words of the slot and packs the trial's ``e_k`` columns as
the trial job does. It then reads CTX_SYN of every row and CTX_ERASED of the
rows with flags, and the erased columns of row ``r`` are its ``f_r`` flags
followed by the trial columns. These are at most ``N - K_r`` entries, so
the 32 by 32 comparator matrix and the factor stages of Section 5.4 take
them unchanged. The errata locator of row ``r`` is formed from Lambda, the
row's flags and the trial columns, and the errata check uses
``e_r = f_r + e_k``.

The value unit evaluates the located columns and then the erased columns of
each row, in ``ceil(L/4) + ceil((f_r + e_k)/4)`` issue clocks. The value of
a flagged symbol goes to the erasure values as before. The value of a trial
column goes to the column's entry in the column list, in every row. The
trial columns are not subject to the zero check, as erased columns are not.
A located column that is also a trial column is erased in every row. The
errata locator of each row then holds the column's factor once, although
Lambda and the erasure locator of the modified syndromes each hold it, so
the product of the syndromes and the errata locator keeps a nonzero tail
above the locator's degree. The frame therefore fails the consistency check
(cause 11) ahead of the zero check, and the failure is final. Only a frame
whose tail vanishes in every row reaches the zero check, which it then
fails.

The column list holds the located and the trial columns in descending
column order, each with a value per row (0 for a located column in a row
where it is flagged). It has at most 32 entries, because
``L <= c_k <= N - K_r - e_k`` in every row. An entry's place is its index
in its own list plus the number of entries of the other list with a higher
column, which the locator takes from a 32 by 32 comparison of the two
lists. The egress applies the list as today. At l = 8 with ``e_3 = 24`` and
``L <= 7`` a row takes 9 clocks in the value unit, 72 for the frame, within
the 100 clocks of Section 6.

The locator takes ``e_k`` from ``taken[k-1]`` of the descriptor. In the
clock that takes both CTX_TRIAL words from its response FIFO, it marks the
entries of levels 1 to ``k`` and registers the columns of the list with,
for each entry, the number of marked entries ahead of it. In the next clock
it packs the trial columns by those numbers. In the clock after, it compares
them with the located columns, which gives the factor roots of the trial
columns, the located columns that are trial columns and the places of both
lists. The rows of a trial frame therefore start three clocks later than
those of a frame decoded on pass 0. The prefix count and the packing take a
clock each because together they miss the clock at the slow corner. The
packing clock also registers both column lists and a valid mask of each,
and the compare reads only these registers, because the frame select and
the decode of the two counts fanned out to every comparator.
The places are kept with each of the two frames of the locator and copied
by the value unit with the first row. The value unit writes every value
with its column into its place, so an entry is filled by the rows in which
its column is not erased. A located column erased in every row leaves its
entry empty, which is harmless because the frame fails in the evaluator. A
corrected frame has ``L + e_k`` entries, which is the count of its verdict,
and the verdict carries the frame's last pass.

``test-eval`` serves the CTX_TRIAL words from its own context store and
checks every trial frame against ``tkm::decide_trial``. At l = 8, N = 255,
K = 223 in trial 3 with ``e_3 = 24`` and ``L = 7`` it measures 95 clocks
from job to verdict, and a frame every 78 clocks back to back.

10.6 Outcomes and statistics
----------------------------

The status record gains the field of the next table. Bit 63 stays reserved.

========  ===========  ===========================================================
Bits      Field        Description
========  ===========  ===========================================================
62:61     TRIAL        the trial that decided a corrected frame, the last trial
                       run for a failed one, 0 for a frame decided by pass 0
========  ===========  ===========================================================

OUTCOME, CAUSE, T and CORRECTED are those of the frame's last pass.
CORRECTED counts the nonzero values at located symbols that are not erased,
at flagged symbols and at the symbols of the trial columns, and is 0 for a
failed frame. ERASURES is
the flags taken (interface specification, Section 8) plus ``l * e_k`` for
the frame's last pass ``k`` (``e_0 = 0``), whatever the profile's erasure
enable (DR-31). A failed frame forwarded under the raw or marked policy
carries the received flags in ERASE, never the trial columns.

The statistics block gains the counters of the next table, at free words of
the page of the interface specification (Section 7.6). The ERASURES counter
sums the status field and so counts trial erasures. IRQ_STATUS.SATURATED
covers the new counters, and no interrupt is added.

=============  =====================  =============================================
Offset         Name                   Counts
=============  =====================  =============================================
0x22C          FRAMES_TRIAL           frames with outcome corrected and TRIAL above 0
0x230          TRIALS_RUN             sum of TRIAL over status records
=============  =====================  =============================================

TRIAL of a failed frame is the number of trials it ran, and TRIAL of a
corrected frame the number it ran up to the one that decoded it, so
TRIALS_RUN counts every trial run.

10.7 Rate and latency
---------------------

Trial ``k`` of a frame costs the clocks of the next table when the erasure
unit and an engine context are free. The dispatch and root search figures
are the stage budgets of Section 6.

============================================  ==========================================
Step                                          Clocks
============================================  ==========================================
CTX_TRIAL and first CTX_SYN read, packing     6
erasure unit multiply, rows back to back      sum over rows of ``ceil((f_r + e_k)/4)``
erasure pipeline and last CTX_MOD write       6
tracker dispatch and engine load              8 at l = 8, 4 at l = 1
engine                                        ``2 S_k + 8``
root search and outcome to the tracker        16 at l = 8, 12 at l = 1
============================================  ==========================================

Here ``S_k`` is the sum over rows of ``N - K_r - f_r - e_k``. A trial
therefore takes

``D_k = 2 S_k + sum over rows of ceil((f_r + e_k)/4) + 44``

clocks at l = 8, and ``+ 36`` in place of ``+ 44`` at l = 1. A frame that
runs trials adds ``X``, the sum of its ``D_k``, to its decode time. The
frame period of Section 6 becomes

``P = max(B, W / (2E), P_slot, P_root, P_store, P_era, P_ctx)``

with these terms, each summed over a sequence of frames:

- ``W = 2S + l + 9 + sum over trials run of (2 S_k + l + 9)`` for the
  engine contexts
- ``P_slot`` by the recurrence of Section 6 with the decode time
  ``2S + 8l + 40 + Y + X``
- ``P_root`` by the recurrence of Section 6 with every pass a decoded job
  and the bypass frames left out
- ``P_era`` for the erasure unit, ``sum over rows of ceil(f_r/4)`` plus
  ``sum over trials and rows of ceil((f_r + e_k)/4)``
- ``P_ctx`` for the context store, the accesses of the frame (Section 10.8)
- ``P_store`` for the frame store, which releases beats in arrival order

The store term of Section 6 averages the ring over the frames, which no
longer holds when a frame in its trials keeps the beats of every later frame
in the ring. For frames of one depth, of which ``m = floor(896/B) + 1``
fit the ring, the first beat ``a_i`` and the release ``r_i`` of frame ``i``
follow

::

  r_i = max(a_i + 2B + 2S + 60 + Y_i + X_i, r_(i-1) + ceil(K_i / 16))
  a_i = max(a_(i-1) + B, r_(i-m) + 3)

together with the slot rule, and ``P_store`` is ``(a_n + B - a_1) / n``.
After a frame in its trials the frames behind it are released at the egress
rate of ``ceil(K_i / 16)`` beats each.

At l = 8, N = 255, K = 223 without flags and with the trials (8, 21),
(16, 14), (24, 7), the trials cost the figures of the next table.

=====  =====  =========  ========================  ======
k      S_k    2 S_k      sum of ceil(e_k/4)        D_k
=====  =====  =========  ========================  ======
1      192    384        16                        444
2      128    256        32                        332
3      64     128        48                        220
=====  =====  =========  ========================  ======

``X`` is 996 clocks. A frame that runs every trial, as one with 31 error
columns does when its error symbols have the lowest REL, therefore has a
latency of 781 + 996 = 1,777 clocks from its last beat to its last egress
beat, against the 2,000 required. Here 781 is the sum of the stage budgets
of Section 6 (17 + 8 + 520 + 16 + 100 + 120), with the 17 clocks to the
descriptor of Section 10.2 (``l + 3 + Y`` with ``Y = 6``) in place of 16.

With one frame in 32 running every trial and the rest decoded on pass 0,
the ring binds first, because eight frames fit it against 16 slots. A
frame holds its beats for ``2B + 2S + 60 + Y = 256 + 512 + 60 + 6 = 834``
clocks, and the ring admits the frame eight places later ``8B - 3 = 1,021``
clocks after its first beat, a slack of 187 clocks. The frame in its trials
stalls the ingress for 996 - 187 = 809 clocks in every 32 frames, so the
ingress runs at 32 * 128 / (32 * 128 + 809) = 4,096 / 4,905 = 83.5% of one
beat per clock, against the 75% required. The other terms stay below ``B = 128``.
``W / (2E)`` is ``(32 * 529 + 401 + 273 + 145) / (6 * 32) = 92.4``,
``P_root`` is ``35 * 8 / 32 = 8.75``, ``P_era`` is ``96 / 32 = 3`` and
``P_ctx`` is ``(31 * 26 + 26 + 3 * 26 + 2) / 32 = 28.5`` (Section 10.8).
The slots hold a frame for ``B + 2S + 8l + 40 + Y = 750`` clocks, and the
frame in its trials for 1,746, against ``16B - 2 = 2,046``, so they do not
bind.

At l = 1 with the trials (8, 8), (16, 4), (24, 0) and one frame in 32 with 24
errors, ``S_k`` is 24, 16 and 8, the multiply takes 2, 4 and 6 clocks, and
``D_k`` is 48 + 2 + 36 = 86, 32 + 4 + 36 = 72 and 16 + 6 + 36 = 58, so
``X`` is 216. Here the slots bind. A frame holds its slot for
``B + 2S + 8l + 40 + Y = 16 + 64 + 8 + 40 + 13 = 141`` clocks, and the slot
is needed again by the frame 16 places later ``16B - 2 = 254`` clocks after
the first beat, a slack of 113 clocks. The stall is 216 - 113 = 103 clocks
in every 32 frames, and the ingress runs at 512 / 615 = 83.3% of one beat
per clock, against 75%. The other terms stay below ``B = 16``.
``W / (2E)`` is ``(32 * 74 + 58 + 42 + 26) / (6 * 32) = 13.0``, ``P_root``
is 8.75, ``P_era`` is ``12 / 32 = 0.4``, ``P_ctx`` is
``(32 * 5 + 3 * 5 + 2) / 32 = 5.5``, and the ring holds 57 such frames.
Both figures follow the
recurrences, in which the frames behind the frame in its trials catch up at
the egress rate without a further stall.

10.8 Context store accesses
---------------------------

The accesses of each pass of a frame with ``l`` rows, ``f`` of them with
flags, are listed in the next table (DR-31).

=========================================  =======  ========
Access                                     Pass 0   Trial k
=========================================  =======  ========
CTX_SYN write, syndrome unit               ``l``    0
CTX_MOD write, erasure unit                ``f``    ``l``
CTX_ERASED write, erasure unit             ``f``    0
CTX_TRIAL write, syndrome unit             2        0
CTX_TRIAL read, trial job                  0        2
CTX_SYN read, trial job                    0        ``l``
CTX_ERASED read, trial job                 0        ``f``
CTX_MOD read, engine load                  ``l``    ``l``
=========================================  =======  ========

The evaluator reads CTX_SYN of every row and CTX_ERASED of the ``f`` rows
with flags once per evaluated frame, and both CTX_TRIAL words when the last
pass is a trial. At l = 8 a frame decoded on pass 0 makes 26 accesses
without flags and 50 with flags in every row. A trial makes 26 to 34, of
which 24 are on the first macro (a CTX_SYN read, a CTX_MOD write and a
CTX_MOD read per row). A frame with flags in every row that runs three
trials makes 104 accesses to the first macro and 154 in all.

The store serves one access per clock over both macros, writes first, then
the evaluator, then the tracker. At l = 8, N = 255 the rate target above
makes 912 accesses in 4,905 clocks, 19% of the clocks, and the same
sequence with flags in every row 31 * 50 + 154 = 1,704, 35%. The tracker's
reads for trial jobs and engine loads, which come last, therefore find a
free clock within a few clocks, and the ``2 + 2l + f`` reads of a trial job
are small against its engine pass of several hundred clocks. The single
port keeps up.

``P_ctx`` is ``3l + 2`` to ``6l + 2`` for a frame with trials in use, and
``3l`` to ``6l`` without. It binds only for frames of a few beats. At l = 1,
N = 32 with one parity symbol per row and no flags, a frame with trials in
use takes 5 clocks, where the slots alone allow about 3.6.

The tracker's read port names its region with ``load_req_kind``, as the
evaluator's port does with ``eval_req_kind``. The words that each port
returns are listed in the next table. The modified flag is set by a CTX_MOD
write and cleared by a CTX_SYN write, and a CTX_TRIAL write leaves it alone.
CTX_TRIAL is written and read only at rows 0 and 1 of a slot.

==========  ======================================  ======================================
Region      Tracker port                            Evaluator port
==========  ======================================  ======================================
CTX_SYN     the word                                the word
CTX_MOD     the word, or CTX_SYN when the row's     the word, or CTX_SYN when the row's
            modified flag is clear                  modified flag is clear
CTX_ERASED  the word                                the word, or 0 when the row's modified
                                                    flag is clear
CTX_TRIAL   the word                                the word
==========  ======================================  ======================================

10.9 Corner cases
-----------------

The tests must reach the following cases.

- Scores tied across the boundary of a trial, including ``T_k = T_(k+1)``,
  where the quotas decide by stream order.
- Every REL equal, so the ranking is stream order alone.
- Fewer candidates than ``e_k`` because of flags, so trial ``k`` does not
  run and the failure of the pass before is final.
- A trial that does not fit one row's redundancy, after which no later
  trial runs.
- Heterogeneous rows, with ``K_r`` different per row, in trials and in the
  commit rules.
- ``f_r + e_k`` equal to a row's redundancy, which gives that row a
  sequence of length 0.
- The frame of DR-27, which fails pass 0 on the equation count and is
  decoded by trial 1.
- Each of the seven causes that start a trial, and each evaluator cause
  (errata, consistent, zero), which does not.
- Pass 0 ambiguous, decoded by trial 1.
- A trial that passes the root search and fails in the evaluator, which is
  final with TRIAL ``k``.
- Fast-path and overflow frames, which are never tried.
- A frame in its trials with 15 frames queued behind it and the frame
  store full, which then drain in order.
- The erasure unit busy with new frames when a trial job arrives, and
  trial jobs while other slots' engine loads and evaluator reads keep the
  context store busy (DR-28).
- A row without flags in a trial, in a slot whose previous frame left a
  CTX_ERASED word for that row.
- A located column that is also a trial column, which fails the consistency
  check ahead of the zero check.
- Flags that bring ``t_f`` below ``c_k``, so a trial runs with the radius
  ``t_f``.
- Closes without beats, closes that are not ok and frames with TRIALS = 0
  among frames with trials, each with its empty list in close order.
- A profile's trial word committed while its frames are in their trials,
  each frame keeping the word it captured.
- Header frames with HDR_TRIAL, and with each of its rules broken, decoded
  on pass 0 alone with TRIAL 0 (DR-29).
- ERASURES and the erasure counter on trial frames with the profile's
  erasure enable off (DR-31).
- A reset in each stage of a trial (trial job, erasure rows, engine pass,
  root search, evaluation), with an access in the first clock after the
  reset.
