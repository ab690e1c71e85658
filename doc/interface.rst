.. ============================================================================
.. interface.rst : ports, streams, status record and registers
.. ============================================================================

=========================
Tackle-IRS Interface
=========================

1. Overview
===========

Tackle-IRS decodes interleaved Reed–Solomon frames over GF(2^8) at 16 symbols
per clock and encodes them on a separate pair of streams. The field is built
modulo ``x^8 + x^4 + x^3 + x^2 + 1`` (0x11D) in the default build (Section 2),
and ``alpha`` is ``x`` (0x02). A frame has ``l`` rows (1 to 8) of a shortened
length ``N`` (32 to 255). Row ``r`` of dimension ``K_r`` is a polynomial
``c(x)`` of degree below ``N`` whose syndromes ``c(alpha^j)`` are zero for
``j = K_r`` to ``N-1``, so its generator is the product of ``(x - alpha^j)``
over the same ``j``. The decoder finds one error locator for all rows of a
frame, whose roots ``alpha^(-c)`` give the columns ``c`` in error, so a frame
whose errors share their columns is corrected up to the profile's radius cap,
which can exceed half the minimum distance of the rows. A frame takes its code
from one of 16 profiles committed through the registers (Section 7.5), or from
a header of its own (Section 9). A frame that fails can be decoded again with
its least reliable columns erased (Section 10).

The block has one clock, ``clk_i`` (425 MHz), and one active-low asynchronous
reset, ``rst_ni``.

2. Ports
========

The ports of ``tk_irs_top`` are listed in the next table. Every stream follows
AXI4-Stream rules: a transfer happens on a rising edge where ``tvalid`` and
``tready`` are both high, and a source holds ``tvalid`` and its payload until
the transfer.

=====================  =====  ======  ===============================================
Port                   Dir    Width   Description
=====================  =====  ======  ===============================================
clk_i                  in     1       clock
rst_ni                 in     1       asynchronous reset, active low
dec_in_tvalid_i        in     1       decoder ingress valid
dec_in_tready_o        out    1       decoder ingress ready
dec_in_tdata_i         in     128     16 received symbols
dec_in_tuser_i         in     69      erasure flags, profile, header, reliability
                                       (Section 3.2)
dec_in_tlast_i         in     1       last beat of a frame
dec_out_tvalid_o       out    1       decoder egress valid
dec_out_tready_i       in     1       decoder egress ready
dec_out_tdata_o        out    128     16 information symbols
dec_out_tuser_o        out    18      erasure flags, mark, header (Section 3.3)
dec_out_tlast_o        out    1       last beat of a frame
sts_tvalid_o           out    1       status record valid
sts_tready_i           in     1       status record ready
sts_tdata_o            out    64      status record (Section 5)
apb_psel_i             in     1       APB select
apb_penable_i          in     1       APB enable
apb_pwrite_i           in     1       APB write
apb_paddr_i            in     12      APB byte address
apb_pwdata_i           in     32      APB write data
apb_pstrb_i            in     4       APB write strobes (ignored, full words)
apb_pprot_i            in     3       APB protection (ignored)
apb_pready_o           out    1       APB ready
apb_prdata_o           out    32      APB read data
apb_pslverr_o          out    1       APB error, always 0
irq_o                  out    1       level interrupt, active high
enc_in_tvalid_i        in     1       encoder ingress valid
enc_in_tready_o        out    1       encoder ingress ready
enc_in_tdata_i         in     128     16 information symbols
enc_in_tuser_i         in     5       profile and header request (Section 3.5)
enc_in_tlast_i         in     1       last beat of an encoder frame
enc_out_tvalid_o       out    1       encoder egress valid
enc_out_tready_i       in     1       encoder egress ready
enc_out_tdata_o        out    128     16 code symbols in the decoder ingress format
enc_out_tuser_o        out    69      decoder ingress tuser layout (Section 3.2)
enc_out_tlast_o        out    1       last beat of an encoded frame
=====================  =====  ======  ===============================================

The build options are listed in the next table. ``ENCODER_EN`` and
``ERASURE_EN`` are parameters of ``tk_irs_top`` whose defaults come from the
defines of the same name with the prefix ``TK_``. The field polynomial is set
by the define ``TK_FIELD_POLY`` alone, and must be primitive of degree 8,
because ``alpha`` is ``x`` in every build. BUILD reports every option
(Section 7.3).

=============  =============  =======  ==============================================
Parameter      Define         Default  Description
=============  =============  =======  ==============================================
ENCODER_EN     TK_ENCODER_EN  1        1 to build the encoder
ERASURE_EN     TK_ERASURE_EN  1        1 to build erasure decoding
NUM_ENGINES    --             3        synthesis engines, 1 to 15
--             TK_FIELD_POLY  9'h11D   field polynomial, bit ``i`` the coefficient
                                       of ``x^i``
=============  =============  =======  ==============================================

3. Streams
==========

3.1 Symbol order
----------------

Lane ``k`` of a beat is ``tdata[8k+7:8k]``, and lane 0 holds the earliest
symbol. Column ``c`` holds coefficient ``c`` of every row, and columns are sent
from ``c = N-1`` down to ``c = 0``. Row ``r`` (numbered from 0) of column ``c``
is therefore stream symbol ``s = (N-1-c)*l + r``, carried in beat ``s / 16``,
lane ``s mod 16``. A frame starts on a beat boundary and takes
``ceil(l*N/16)`` beats. The unused lanes of its last beat are padding, and
their content is ignored.

Row ``r`` carries its information symbols in its first ``K_r`` columns in
stream order (``c = N-1`` down to ``c = N-K_r``), and its parity in the last
``N-K_r`` columns.

3.2 Decoder ingress
-------------------

The decoder ingress tuser is laid out as in the next table.

========  ========  ==========================================================
Bits      Name      Description
========  ========  ==========================================================
15:0      ERASE     erasure flag of lane k in bit k
19:16     PROFILE   profile number, sampled on the first beat of a frame only
20        HEADER    1 for a header frame (Section 9.1), sampled on the first
                    beat of a frame only
68:21     REL       reliability of lane k in bits ``3k+23:3k+21``, 0 least
                    reliable, 7 most reliable, valid on every beat
========  ========  ==========================================================

REL is used for trial erasures only (Section 10). It is ignored in padding
lanes, on the two header beats of a header frame, and in a build without
erasures. With every REL equal, the ranking of Section 10.1 is the stream order.

A frame ends at the beat with ``tlast``. Its length is checked against the
``ceil(l*N/16)`` beats of its profile, and a header frame against two beats
more (Section 9.4).

* A frame whose profile is not committed, or a header frame while
  HDR_CFG.ENABLE is 0, is a profile error whatever its length. Its beats up
  to ``tlast`` are accepted and discarded.
* A frame whose ``tlast`` comes before the expected beat count is short.
* A frame without ``tlast`` on its expected last beat is long. Its remaining
  beats up to ``tlast`` are accepted and discarded.

Short, long and profile-error frames produce a status record and no egress
data, and are never decoded.

Within a frame ``dec_in_tready_o`` stays high, so a frame is accepted at one
beat per clock whenever the source offers it. Its first beat waits for a
decode slot and for store space. Every frame holds one of 16 decode slots from
its first beat until its status record enters the status FIFO. The frame store
holds 1024 beats, and a frame claims its space with its first beat. A
committed-profile frame claims its ``ceil(l*N/16)`` beats, a header frame
taken while HDR_CFG.ENABLE is 1 claims 128 beats, the most any frame needs,
and a profile-error frame claims none. Header beats, the beats of a
profile-error frame and the discarded beats of a long frame are not stored,
and a short frame gives back the beats it did not write at its ``tlast``. The
egress releases the space of the frames in arrival order, each once it has
read the frame's information beats and taken its verdict.

A first beat is accepted only while a decode slot is free and at least 128
of the 1024 store beats are unclaimed, both counted one clock late. It is
never accepted in the two clocks after the previous frame's first beat, so a
frame that follows a frame of two beats waits one clock. After a header
frame taken while HDR_CFG.ENABLE is 1, whose first beat is not its last,
no first beat is accepted in the four clocks after its first beat, so a
frame that follows a header frame of four beats waits one clock. A first
beat can also wait while the buffer that carries beats to the syndrome unit
has no room for a frame of 128 beats.

3.3 Decoder egress
------------------

The decoder egress carries information symbols only. Every parity symbol is
removed, and the remaining symbols are packed 16 to a beat in stream order,
with zero padding in the unused lanes of the last beat. A frame therefore
produces ``ceil(S/16)`` beats, where ``S`` is the sum of ``K_r`` over its
rows. A header frame sends one profile beat ahead of them (Section 9.5).
``tlast`` marks the last beat of a frame. The tuser is laid out as in the next
table.

========  ========  ==========================================================
Bits      Name      Description
========  ========  ==========================================================
15:0      ERASE     received erasure flag of the symbol in lane k, for a failed
                    frame forwarded under the raw or marked policy (Section 8),
                    else 0, and 0 in padding lanes. Trial erasures (Section
                    10) are never marked.
16        MARK      1 on every beat of a failed frame under the marked policy
17        HEADER    1 on the profile beat that leads the data of a header
                    frame (Section 9.5), else 0
========  ========  ==========================================================

3.4 Status stream
-----------------

Every frame accepted at the decoder ingress produces exactly one status
record, in arrival order, whether or not it produces data. The record of a
frame is offered only after the frame's ``tlast`` beat is accepted, and no
later than the first data beat of the same frame. The records wait in a FIFO
of 16 entries, and the egress stops sending data while that FIFO is full.
While the data output is held, the egress can take the verdicts of a few
later frames and write their records. How many is not specified.

A frame that fails under the drop policy, and every frame of outcome short,
long, profile or header, produces a record and no data. A sink must therefore
accept status records without waiting for data. It may hold the data stream
until the record of the frame has arrived, and it may hold the status
stream for any time while it does not wait for data. A sink that takes data
first and records only after the data of the same frame can wait forever
once 16 records of frames without data are queued.

3.5 Encoder streams
-------------------

The encoder takes information symbols in the decoder egress format and
returns complete frames in the decoder ingress format. Its ingress tuser is
laid out as in the next table.

========  ========  ==========================================================
Bits      Name      Description
========  ========  ==========================================================
3:0       PROFILE   profile number, sampled on the first beat of a frame only
4         HEADER    1 to send the frame as a header frame (Section 9.6),
                    sampled on the first beat of a frame only
========  ========  ==========================================================

A frame of profile ``p`` takes ``ceil(sum K_r / 16)`` input beats and gives
``ceil(l*N/16)`` output beats, preceded by two header beats when HEADER is
set. The lanes of the last input beat past the ``sum K_r`` information symbols
are padding, and their content is ignored. Row ``r``'s information fills its
first ``K_r`` columns, in the order the decoder egress gives them, and its
parity fills its last ``N - K_r`` columns, so every row is a codeword of its
code. The output tuser has the decoder ingress layout of Section 3.2. ERASE is
0, PROFILE is ``p`` on every beat of the frame, HEADER is 1 on the first
header beat of a header frame and 0 on every other beat, and REL is 7 in
every lane of every beat. Padding lanes of the
last output beat are 0. Frames are output in the order they arrive.

Whenever the source and the sink keep up, the encoder gives 16 output symbols
per clock for a stream of one profile or of two profiles in turn, and at
N = 255 for any sequence of profiles. When every frame brings a new profile,
the encoder gives one frame per ``max(B + H, T(l))`` clocks, where
``B = ceil(l*N/16)``, ``H`` is 2 for a header frame and 0 otherwise, and
``T(l)`` is the time to derive the encoder vectors of a profile of ``l`` rows
(Tackle-IRS Architecture, Section 8.3). After the encoder has been empty, the
second frame can start late. Up to ``T(l_2) - 4`` empty output clocks follow
the last beat of the first frame when the encoder still holds the vectors of
the first frame's profile, and up to ``T(l_2) - T(l_1)`` when the first frame
derives them, where ``l_1`` and ``l_2`` are the ``l`` of the two frames.

An input frame is checked against its profile and its expected beat count
like a decoder frame. Every frame that fails the check is counted once in
ENC_LEN_ERR and raises IRQ_STATUS.ENC_LEN_ERR.

* A frame whose ``tlast`` comes early is completed with zero information
  symbols in place of the missing ones, and is output as a full frame.
* A frame without ``tlast`` on its expected last beat is output from its
  expected beats, and its remaining beats up to ``tlast`` are discarded.
* A frame whose profile is not committed is discarded up to its ``tlast``
  and gives no output.

ENC_FRAMES counts a frame after its last output beat is transferred, on the
edge given in Section 7.6. In a build without the encoder,
``enc_in_tready_o`` and ``enc_out_tvalid_o`` are held low.

4. Outcomes and Failure Policy
==============================

Every frame ends in exactly one of the outcomes in the next table.

=========  ===========  ========================================================
Code       Outcome      Condition and egress data
=========  ===========  ========================================================
0          clean        every syndrome is zero, information symbols as received
1          corrected    every validity check passes, corrected information
2          failed       a validity check fails, data by failure policy
3          short        ``tlast`` before the expected beat count, no data
4          long         no ``tlast`` on the expected last beat, no data
5          profile      profile not committed, or a header frame while
                        HDR_CFG.ENABLE is 0, no data
6          header       a header check fails (Section 9.3), no data
=========  ===========  ========================================================

A failed frame is forwarded according to its profile's policy, as listed in
the next table.

======  ==============  ========================================================
Code    Policy          Egress data of a failed frame
======  ==============  ========================================================
0       forward raw     information symbols as received, received erasure flags
1       forward marked  as forward raw, with MARK set on every beat
2       drop            no beats
======  ==============  ========================================================

A frame with a nonzero syndrome is decoded from the sequences of its rows.
Row ``r`` has the syndrome polynomial ``S_r(x)``, whose coefficient ``j`` is
``c_r(alpha^(K_r+j))`` for ``j = 0`` to ``N-K_r-1``, and ``e_r`` erasures
(Section 8). Its sequence ``s_r`` holds ``len_r = N - K_r - e_r`` modified
syndromes, ``s_r[n]`` being coefficient ``e_r + n`` of ``S_r(x)`` times the
product of ``(1 + alpha^c x)`` over the columns ``c`` erased in the row. A
locator ``Lambda(x)`` with ``Lambda_0 = 1`` and degree at most ``L``
generates the sequences when the sum over ``j = 0`` to ``L`` of
``Lambda_j * s_r[n-j]`` is zero for every row and every ``n`` from ``L`` to
``len_r - 1``. The decoder finds the shortest such locator, of length ``L``,
and column ``c`` is located when ``Lambda(alpha^(-c))`` is zero. The errata
locator ``Gamma_r(x)`` of row ``r`` is ``Lambda(x)`` times ``(1 + alpha^c x)``
for every column ``c`` erased in the row and not located.

The failure causes are listed in the next table in the order the checks are
applied. When more than one check fails, the record carries the first in
this table.

=====  ==========  =============================================================
Code   Cause       Condition
=====  ==========  =============================================================
0      none        not a failed frame
9      overflow    a row has more erasures than ``N - K_r`` (Section 8)
1      capacity    the locator length would pass 32
2      radius      ``L`` exceeds the radius cap of the pass (Section 10.2)
3      equations   the sum over rows of ``max(0, len_r - L)`` is below ``L``
10     ambiguous   another locator of degree at most ``L`` generates the sequences
4      degree      the degree of the locator is not ``L``
5      beyond      the locator has a root ``alpha^(-c)`` for a column ``c`` from
                   ``N`` to 254
6      roots       the number of located columns is not ``L``
7      errata      in some row, erasures plus located columns not erased there
                   exceed ``N - K_r``
11     consistent  in some row, a coefficient of ``S_r(x) * Gamma_r(x)`` from
                   ``deg Gamma_r`` to ``N - K_r - 1`` is not zero
8      zero        a located column has value zero in every row where it is
                   not erased
=====  ==========  =============================================================

5. Status Record
================

The 64-bit status record is laid out as in the next table. Reserved bits are 0.

========  ===========  ===========================================================
Bits      Field        Description
========  ===========  ===========================================================
15:0      SEQ          frame sequence number at the decoder ingress, from 0 after
                       reset, wrapping at 2^16
19:16     PROFILE      profile number sampled on the first beat
22:20     OUTCOME      outcome code (Section 4)
23        HEADER       1 when the frame had HEADER on its first beat
27:24     CAUSE        failure cause code (Section 4) for outcome failed, the
                       failed header check for outcome header (Section 9.3),
                       else 0
33:28     T            locator length ``L`` of a corrected frame, or of a failed
                       frame other than overflow (33 for capacity), else 0
35:34     reserved
44:36     ERASURES     erasures taken by the decoder for outcomes clean,
                       corrected and failed, else 0: the flags taken (Section 8)
                       and the trial erasures of the last pass (Section 10.3)
47:45     reserved
56:48     CORRECTED    symbols changed by the correction, parity included, for
                       outcome corrected, else 0
60:57     HDR_FIXED    header symbols changed by the header correction, 0 to 12
                       (Section 9.4), 0 for a frame without HEADER
62:61     TRIAL        the last pass of the frame (Section 10.3), 0 for a frame
                       decided by its first decode
63        reserved
========  ===========  ===========================================================

CAUSE, T, ERASURES and CORRECTED are those of the frame's last pass.

6. Reset
========

``rst_ni`` resets every register of the block, the committed profiles
included, so after reset no profile is committed. Its assertion takes effect
at once. Its release is synchronized, and the block leaves reset on the second
rising edge of ``clk_i`` after ``rst_ni`` rises. The ready outputs rise on
the next edge or later, so a source must wait for them. ``apb_pready_o``
rises on the edge after the one on which the block leaves reset, so an APB
access whose setup phase is the first clock out of reset completes without a
wait state. While in reset,
``dec_in_tready_o``, ``enc_in_tready_o``, ``apb_pready_o``, every ``tvalid``
output, every ``tlast`` output and ``irq_o`` are low, so no port accepts or
offers a transfer. The ``tlast`` outputs are low whenever their ``tvalid`` is
low, and every control output is known from the first clock of reset. A
frame in flight when reset is asserted is lost, without a status record, and
the sequence number starts again from 0.

7. Registers
============

7.1 Access
----------

The registers are 32 bits wide at word addresses, and ``apb_paddr_i[1:0]`` is
ignored. An access takes the APB setup and access phases, and ``apb_pready_o``
is high in every access phase, so no access has a wait state. A read returns
the register as it stands in its setup phase, because the read data is sampled
on the rising edge that ends that phase. A write takes effect on the rising
edge that ends its access phase. Reads of unmapped addresses and of write-only
registers return 0, writes to unmapped addresses and to read-only registers
are ignored, and ``apb_pslverr_o`` is always 0. Bits outside the fields of
Sections 7.3 to 7.7 read 0 and ignore writes.

7.2 Map
-------

The register map is listed in the next table.

=============  ===============  ======  ==========  ================================
Offset         Name             Access  Reset       Description
=============  ===============  ======  ==========  ================================
0x000          ID               RO      0x54495253  block identifier
0x004          BUILD            RO      see 7.3     build options
0x008          CTRL             WO      --          control
0x00C          STATUS           RO      0x0         commit state
0x010          IRQ_STATUS       W1C     0x0         interrupt status
0x014          IRQ_ENABLE       RW      0x0         interrupt enable
0x018          STAGE_TRIAL0     RW      0x0         staged TRIALS and erasure counts
0x01C          STAGE_TRIAL1     RW      0x0         staged trial radius caps
0x020          STAGE_CFG        RW      0x0         staged profile configuration
0x024          STAGE_DIM0       RW      0x0         staged K of rows 0 to 3
0x028          STAGE_DIM1       RW      0x0         staged K of rows 4 to 7
0x02C          COMMIT           WO      --          commit the staged profile
0x030          HDR_CFG          RW      0x0         header frame settings
0x034          HDR_TRIAL0       RW      0x0         TRIALS and erasure counts, header
                                                    frames
0x038          HDR_TRIAL1       RW      0x0         trial radius caps, header frames
0x100+16p      PROF_CFG(p)      RO      0x0         committed profile p, p = 0 to 15
0x104+16p      PROF_DIM0(p)     RO      0x0         committed K of rows 0 to 3
0x108+16p      PROF_DIM1(p)     RO      0x0         committed K of rows 4 to 7
0x200..0x3FC   statistics       RO      0x0         counters (Section 7.6)
0x400+16p      PROF_TRIAL0(p)   RO      0x0         committed TRIALS and erasure counts
0x404+16p      PROF_TRIAL1(p)   RO      0x0         committed trial radius caps
=============  ===============  ======  ==========  ================================

The profile number is address bits 7:4 in both profile pages, and words
``0x10C + 16p``, ``0x408 + 16p`` and ``0x40C + 16p`` are unmapped. In a build
without erasures the six trial registers read 0 and ignore writes.

7.3 Identification and control
------------------------------

The fields of BUILD, CTRL, STATUS and COMMIT are listed in the next table.
The fields of BUILD follow the build options of Section 2, so the default
build reads 0x01011D33.

=========  ======  =============  ==========================================
Register   Bits    Field          Description
=========  ======  =============  ==========================================
BUILD      0       ENCODER_EN     1 when the encoder is built
BUILD      1       ERASURE_EN     1 when erasure decoding is built
BUILD      7:4     ENGINES        number of synthesis engines (NUM_ENGINES)
BUILD      15:8    FIELD_POLY     field polynomial bits 7:0 (bit 8 is 1)
BUILD      31:16   VERSION        0x0101
CTRL       0       STATS_CLEAR    write 1 to clear every counter
STATUS     0       COMMIT_BUSY    a commit is running
STATUS     1       REFUSED        the last COMMIT write was refused
STATUS     7:4     REASON         reason of the last refusal (Section 7.5)
COMMIT     3:0     PROFILE        number of the profile to commit
=========  ======  =============  ==========================================

7.4 Interrupts
--------------

``irq_o`` is the OR of the bits set in both IRQ_STATUS and IRQ_ENABLE. A bit
of IRQ_STATUS is set by its event and cleared by writing 1 to it. An event in
the same clock as the write that clears its bit leaves the bit set. The bits
are listed in the next table.

====  ===========  ============================================================
Bit   Name         Event
====  ===========  ============================================================
0     DEC_FAIL     a frame ends with outcome failed
1     LEN_ERR      a frame ends with outcome short or long
2     PROF_ERR     a frame ends with outcome profile
3     REFUSED      a commit is refused
4     ENC_LEN_ERR  an encoder frame has the wrong length or an uncommitted
                   profile
5     SATURATED    a statistics counter reaches its maximum
6     HDR_ERR      a frame ends with outcome header
====  ===========  ============================================================

A frame event sets its bit on the rising edge after the one on which the
frame's status record enters the status FIFO. REFUSED is set on the edge on
which the commit is refused (Section 7.5). SATURATED is set one clock after
a counter reaches its maximum. ENC_LEN_ERR is set two clocks after the
encoder accepts the beat that shows the error, or later while the encoder
holds that beat.

7.5 Profiles
------------

Software writes a profile into STAGE_CFG, STAGE_DIM0 and STAGE_DIM1 and
commits it by writing the profile number to COMMIT. The fields of STAGE_CFG
and PROF_CFG are listed in the next table. STAGE_DIMn and PROF_DIMn hold K of
row ``4n + i`` in bits ``8i+7:8i``. The trial word of the profile (Section 10)
is staged in STAGE_TRIAL0 and STAGE_TRIAL1 and committed with it.

======  ===========  ==============================================================
Bits    Field        Description
======  ===========  ==============================================================
3:0     ROWS         l, 1 to 8
15:8    LENGTH       N, 32 to 255
21:16   CAP          radius cap, the largest locator length declared a success
24      ERASURE_EN   1 to decode erasure flags (reads 0 in a build without them)
26:25   POLICY       failure policy (Section 4)
31      VALID        PROF_CFG only: the profile is committed
======  ===========  ==============================================================

A commit copies the staging registers and checks them. It is refused, and
leaves the committed entry unchanged, when any check of the next table fails.
Only rows below ``l`` are checked, and the K of other rows is stored as
written. When several checks fail, the reason is the lowest-numbered of them.

======  =========================================================================
Reason  Check that failed
======  =========================================================================
1       ROWS is 0 or above 8
2       LENGTH is below 32
3       some K is 0, or not below N
4       some ``N - K`` is above 32
5       ``CAP * (l + 1)`` exceeds the sum of ``N - K`` over the rows
6       CAP exceeds ``N - max K``
7       POLICY is 3
8       a commit was still running (STATUS.COMMIT_BUSY) when COMMIT was written
9       the trial word breaks a rule of the trial table below
======  =========================================================================

The trial words are laid out as in the next table, the same for the staged
(STAGE_TRIALn), committed (PROF_TRIALn) and header (HDR_TRIALn) registers.
The other bits are reserved and read 0.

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

A commit is refused with reason 9 when a rule of the next table fails for a
trial ``k`` from 1 to TRIALS and a row ``r`` below ``l``. The fields of
trials past TRIALS are not checked and are stored as written. Rules d and e
together bound ``c_k`` by the largest radius of the trial,
``t_max_k = min(floor(sum over r of (N - K_r - e_k) / (l + 1)),
min over r of (N - K_r - e_k))``.

=====  =========================================================================
Rule   Check
=====  =========================================================================
a      ``e_1 > 0``, and ``e_k > e_(k-1)`` for ``k > 1``
b      ``e_k <= 32``
c      ``e_k <= N - K_r``
d      ``c_k * (l + 1) <= sum over rows of (N - K_r - e_k)``
e      ``c_k <= N - K_r - e_k``
=====  =========================================================================

In a build without erasures the staged word reads 0, so a commit takes
TRIALS as 0 and is never refused with reason 9.

The write to COMMIT copies the staging registers, and the commit validates,
expands and switches from that copy, so staging writes that follow it never
reach the profile being committed. STATUS.COMMIT_BUSY is set from the COMMIT
write until the entry has switched or the commit is refused. A write to
COMMIT while it is set is refused with reason 8 and leaves the running
commit alone, so software polls COMMIT_BUSY between commits.

STATUS.REFUSED and STATUS.REASON report the last COMMIT write. A write refused
with reason 8 sets REFUSED and REASON at once. Any other COMMIT write changes
them when its commit ends: a refusal sets REFUSED and REASON, and a switch
clears REFUSED and leaves REASON at the reason of the last refusal (0 after
reset). The running commit leaves them unchanged when it ends in or after the
clock of a reason-8 write. Every refusal, reason 8 included, sets
IRQ_STATUS.REFUSED.

A commit is refused or validated five rising edges after the edge that
completes its COMMIT write. A valid commit expands the generator of every row
below ``l`` into the idle one of the profile's two generator banks, and then
switches the entry and its bank in one clock. The switch comes
``6 + sum over r < l of (5 + floor((N - K_r) / 2))`` rising edges after the
write, at most 174, when no encoder frame delays it. The expansion waits while
an encoder frame still reads the idle bank of that profile, and each of its
writes waits while the encoder reads the generator table. In a build without
the encoder nothing is expanded, and the entry switches five edges after the
write. VALID is cleared by reset only, and a later commit of the same profile
number replaces the entry.

A committed profile is taken over by the decoder and the encoder in one
clock. A frame captures its profile entry and trial word with its first beat,
and keeps them to the end, trials included. A frame whose first beat is accepted in the same clock as the
switch takes the old entry, and a frame starting later takes the new one.

7.6 Statistics
--------------

The statistics counters are 32 bits wide and saturate. They are listed in the
next table. A frame is counted on the edge after its status record enters the
status FIFO, the edge on which a frame event sets IRQ_STATUS (Section 7.4).
ENC_FRAMES counts a frame on the edge after its last output beat is
transferred, and ENC_LEN_ERR on the edge that sets IRQ_STATUS.ENC_LEN_ERR. A
clear (CTRL.STATS_CLEAR) that takes effect on that edge or later leaves the
event uncounted. A read returns counts at most two clocks old. Offsets of the
statistics range without a counter read 0.

=============  =====================  =============================================
Offset         Name                   Counts
=============  =====================  =============================================
0x200          FRAMES_CLEAN           frames with outcome clean
0x204          FRAMES_CORRECTED       frames with outcome corrected
0x208          FRAMES_FAILED          frames with outcome failed
0x20C          FRAMES_SHORT           frames with outcome short
0x210          FRAMES_LONG            frames with outcome long
0x214          FRAMES_PROFILE         frames with outcome profile
0x218          SYMBOLS_CORRECTED      sum of CORRECTED over status records
0x21C          ERASURES               sum of ERASURES over status records
0x220          ENC_FRAMES             encoder frames completed
0x224          ENC_LEN_ERR            encoder frames with the wrong length or an
                                      uncommitted profile
0x228          FRAMES_HEADER          frames with outcome header
0x22C          FRAMES_TRIAL           frames with outcome corrected and TRIAL above 0
0x230          TRIALS_RUN             sum of TRIAL over status records
0x240+4c       FAIL_CAUSE(c)          failed frames with cause c, c = 1 to 11
0x280+4t       HIST_T(t)              corrected frames with T = t, t = 0 to 32
=============  =====================  =============================================

7.7 Header configuration
------------------------

HDR_CFG sets how the decoder takes header frames (Section 9). Its fields are
listed in the next table. A header frame captures HDR_CFG with its first beat
and keeps it to its end, as a committed-profile frame keeps its entry
(Section 7.5). A write that takes effect on the edge that accepts the frame's
first beat is not seen by that frame.

======  ===========  ==============================================================
Bits    Field        Description
======  ===========  ==============================================================
0       ENABLE       1 to take header frames, else they are profile errors
21:16   CAP          radius cap before the limit of Section 9.3
24      ERASURE_EN   1 to decode the erasure flags of the data beats (reads 0 in a
                     build without erasures)
26:25   POLICY       failure policy of header frames (Section 4)
======  ===========  ==============================================================

HDR_TRIAL0 and HDR_TRIAL1 hold the trial word of header frames, in the layout
of Section 7.5. A header frame captures them with HDR_CFG, and they are
checked against the code of each header frame (Section 10.4).

8. Erasures
===========

When the build and the profile enable erasures, a flagged symbol of a row is
treated as an erasure of its column in that row. The decoder ignores flags in
padding lanes, and every flag of a frame whose profile has ERASURE_EN at 0.
Row ``r`` takes up to ``N - K_r`` erasures. Each one shortens the row's
sequence for the error locator by one, so erasures and located columns
share the redundancy of the row (causes 3 and 7).

A row with more than ``N - K_r`` erasures is an erasure overflow. The frame
fails with cause overflow without being decoded, and is forwarded or dropped
by its policy like any failed frame.

A frame whose raw syndromes are all zero and that has no overflow is clean,
whatever its flags. The ERASURES field of the status record is the sum over
rows of the flags counted above, each row counting at most ``N - K_r``, for
every frame that reaches the decoder, clean and overflow frames included,
plus the trial erasures of Section 10.3. A failed frame forwarded under the raw or marked policy carries the received
flags of its information symbols in the egress ERASE bits, whatever its
ERASURE_EN. In a build without erasure support the flags are not stored,
ERASURES is 0, and ERASE is 0.

9. Header Frames
================

A header frame carries its own profile in a header of two beats ahead of its
data, so a transmitter can change the code from frame to frame without a
register commit. The decoder takes header frames while HDR_CFG.ENABLE is 1
(Section 7.7), and the encoder sends them on request.

9.1 Frame format
----------------

A header frame is marked by HEADER (Section 3.2) on its first beat. Its
first two beats are the header, and the beats that follow are the frame in
the format of Section 3.1. A header frame of ``l`` rows and
length ``N`` therefore takes ``2 + ceil(l*N/16)`` beats. The PROFILE field
of a header frame is not looked up and is returned in the status record as a
tag.

The ERASE flags of the two header beats are ignored. The flags of the data
beats are used as in Section 8, under the erasure enable of HDR_CFG.

9.2 Header code
---------------

The header holds eight information symbols ``u_0`` to ``u_7``, laid out as in
the next table. ``F`` is a 40-bit word in which bits ``5r+4:5r`` hold
``N - K_r - 1`` of row ``r``, for r = 0 to 7.

=========  ============  ========================================================
Symbol     Bits          Content
=========  ============  ========================================================
u_0        2:0           ``l - 1``
u_0        7:3           spare, 0
u_1        7:0           ``N``
u_2..u_6   7:0           ``F[8i+7:8i]`` in ``u_(2+i)``, i = 0 to 4
u_7        7:0           spare, 0
=========  ============  ========================================================

The header is one row of the code of Section 1 with ``N = 32`` and
``K = 8``: a codeword ``c`` over the block's field whose syndromes
``c(alpha^j)`` are zero for j = 8 to 31, so its generator is the product of
``(x - alpha^j)`` over the same ``j``. Its information is in its first eight
columns in stream order, ``u_i`` being the coefficient of ``x^(31-i)``, and
its 24 parity symbols fill columns 23 to 0. The symbols are sent as in
Section 3.1 with ``l = 1``: beat 0 carries coefficients 31 down to 16 in
lanes 0 to 15, and beat 1 carries coefficients 15 down to 0. The minimum
distance is 25, so any 12 symbol errors in the header are corrected.

At a symbol error rate of 32/255 a header has more than 12 errors with
probability 6.4e-5.

9.3 Header checks and the applied profile
-----------------------------------------

The decoder corrects the header without its flags and then checks it. The
checks are applied in the order of the next table, and the first that fails
is the frame's cause. Rules 2, 3 and 7 are the commit checks of Section 7.5,
applied to the profile that the header and HDR_CFG give, and the other
commit checks cannot fail on that profile.

=====  ==========  ===============================================================
Cause  Check       Condition
=====  ==========  ===============================================================
12     header      no error locator of degree 12 or less has as many distinct
                   roots among columns 0 to 31 as its degree
13     spare       a spare bit of ``u_0`` or ``u_7`` is 1
2      length      ``N`` is below 32
3      dim         some row below ``l`` has ``K_r = 0`` (``N = 32`` with
                   ``N - K_r - 1 = 31``)
7      policy      HDR_CFG.POLICY is 3
=====  ==========  ===============================================================

The fields of rows at and past ``l`` are not checked and not used. A header
that passes gives the frame its profile: ``l``, ``N`` and ``K_r`` from the
header, erasure enable and policy from HDR_CFG, and the radius cap

``min(HDR_CFG.CAP, floor(S / (l + 1)), min over r < l of (N - K_r))``

where ``S`` is the sum of ``N - K_r`` over the rows below ``l``. The last two
terms are ``t_max`` of the header's code, so the applied cap always passes
the commit checks 5 and 6.

9.4 Outcomes and status
-----------------------

The outcome of a header frame is set by the first condition of the next
table that it meets.

==========================================  ============  ========================
Condition                                   Outcome       Data
==========================================  ============  ========================
HDR_CFG.ENABLE is 0 at the first beat       5, profile    none
``tlast`` on header beat 0 or 1             3, short      none
a header check of Section 9.3 fails         6, header     none
fewer beats than ``2 + ceil(l*N/16)``       3, short      none
no ``tlast`` on beat ``1 + ceil(l*N/16)``   4, long       none
otherwise                                   0, 1 or 2     as Section 4
==========================================  ============  ========================

A frame of outcome header is never decoded. Its beats up to ``tlast`` are
accepted, and its status record carries the failed check in CAUSE (Section
5). The status record of a header frame has HEADER set, and HDR_FIXED gives
the header symbols that the correction changed. HDR_FIXED is 0 when the
header fails with cause 12, for a profile-error header frame and for a frame
with ``tlast`` on header beat 0. A frame with ``tlast`` on header beat 1 has its
header corrected, and its record gives the count, or 0 when its header cannot
be corrected.

9.5 Egress header beat
----------------------

A header frame that sends data sends its profile first, as one beat marked by
HEADER in the egress tuser (Section 3.3). The beat is laid out as in the next
table, in the register layouts of Section 7.5, and is followed at once by the
frame's data beats. ``tlast`` is never set on it, ERASE is 0, and MARK is as
on the frame's data beats. A frame that sends no data sends no header beat,
and every beat of a committed-profile frame has HEADER at 0.

==========  =================================================================
Bits        Content
==========  =================================================================
31:0        PROF_CFG layout: ROWS, LENGTH, the applied cap, ERASURE_EN and
            POLICY of the frame, VALID = 1
63:32       PROF_DIM0 layout, ``K_r`` of rows 0 to 3, 0 for rows at and past l
95:64       PROF_DIM1 layout, ``K_r`` of rows 4 to 7, 0 for rows at and past l
127:96      0
==========  =================================================================

9.6 Encoder headers
-------------------

HEADER in the encoder ingress tuser (Section 3.5), on the first beat of an
encoder frame, makes the encoder send the header of the frame's profile ahead
of its beats. The header is built as in Section 9.2 from the committed entry
that the frame captured, with 0 in the fields of rows at and past ``l`` and
in every spare bit, and sent in the two output beats of Section 3.5. The
header beats count as output beats in the rates of Section 3.5.

10. Trial Erasures
==================

A frame that fails its first decode can often be decoded once its least
reliable columns are erased. The decoder ranks the columns of every frame by
the reliability REL of their symbols (Section 3.2) and decodes a failed frame
again with its lowest-ranked columns erased in every row. This first decode is
pass 0, and up to three trials follow it, each erasing more columns than the
one before. The first pass that decodes gives the frame's result. The trials
of a committed-profile frame are set by the trial word of its profile
(Section 7.5), and those of a header frame by HDR_TRIAL0 and HDR_TRIAL1
(Section 7.7). A frame with TRIALS at 0, and every frame of a build without
erasures, is decoded by pass 0 alone.

10.1 Ranking
------------

Column ``c`` of a frame is a candidate unless one of its rows has a flag that
the decoder takes (Section 8). With the erasure enable of the frame at 0,
every column is a candidate, so trial erasures and flags never fall on the
same symbol. The score of a column is the sum of REL over its ``l`` rows. The
candidates are ranked by score, lowest first, and a tie goes to the column
sent first, which is the higher column. Trial ``k`` erases the first ``e_k``
candidates of the ranking in every row, so every column of trial ``k`` is
erased by the later trials too.

For example, at l = 2 with candidate columns 9, 8, 7 and 6 scoring 3, 1, 3
and 0, the ranking is 6, 8, 9, 7. With ``e_1 = 2`` trial 1 erases columns 6
and 8, and with ``e_2 = 3`` trial 2 also erases column 9, which is sent
before column 7 at the same score.

10.2 Trials
-----------

Trial ``k`` decodes the frame as in Section 4, with the ``f_r`` flagged
columns of row ``r`` and the ``e_k`` columns of the trial erased in the row.
The quantities that change are listed in the next table.

==================  ===========================================================
Quantity            Trial ``k``
==================  ===========================================================
erasures of row r   ``e_r = f_r + e_k``
sequence length     ``len_r = N - K_r - f_r - e_k``
radius cap          ``min(c_k, t_f)``, where ``t_f`` is
                    ``min(floor(sum over r of len_r / (l + 1)),
                    min over r of len_r)``
==================  ===========================================================

Trial ``k + 1`` runs when all of the following hold, and otherwise pass ``k``
is final.

- Pass ``k`` failed with cause capacity, radius, equations, ambiguous,
  degree, beyond or roots.
- ``k + 1`` is at most TRIALS.
- Every row keeps ``f_r + e_(k+1) <= N - K_r``.
- The frame has at least ``e_(k+1)`` candidates.

A failure with cause errata, consistent or zero is final. Frames of outcome
clean, short, long, profile and header, and frames failed with cause
overflow, run no trial.

The commit rules bound ``c_k`` by the radius of the trial without flags.
With flags, the radius ``t_f`` can fall to half of the syndromes that the
trial leaves, and the trial then decodes up to the full capability of those
syndromes, which raises the chance of a miscorrection. Profiles that take
both flags and trials should therefore keep ``c_k`` below ``t_max_k``.

A frame in its trials keeps its decode slot and its beats in the frame store
until its last pass. Frames still leave the egress in arrival order, so the
frames behind it wait, and the ingress stalls once the slots or the store
are taken.

10.3 Results
------------

The status record of a frame reports its last pass. TRIAL is the trial that
decoded a corrected frame, the last trial run by a failed frame, and 0 for a
frame decided by pass 0, so it is also the number of trials the frame ran.
OUTCOME, CAUSE and T are those of the last pass. CORRECTED counts the nonzero
values at located symbols that are not erased, at flagged symbols and at the
symbols of the trial columns. ERASURES is the flags taken plus ``l * e_k``
for the last pass ``k`` (``e_0 = 0``), also when the erasure enable of the
frame is 0, and the ERASURES counter (Section 7.6) sums it. A failed frame
forwarded under the raw or marked policy carries its received flags in
ERASE, never the trial columns.

FRAMES_TRIAL counts the corrected frames with TRIAL above 0, and TRIALS_RUN
sums TRIAL over the status records, so it counts every trial run.
IRQ_STATUS.SATURATED covers both counters, and trials raise no interrupt of
their own.

10.4 Header frames
------------------

A header frame captures HDR_TRIAL0 and HDR_TRIAL1 with HDR_CFG at its first
beat, and does not see a write to them that takes effect on the edge that
accepts that beat. The word is checked with rules a to e of Section 7.5
against the ``l``, ``N`` and ``K_r`` of the header. A word that breaks a rule
runs no trial for that frame. The frame is then decoded by pass 0 alone with
TRIAL at 0, and the failure is not a header cause, raises no interrupt and
changes no outcome. HDR_CFG.CAP does not bound ``c_k``. The profile beat that leads the
egress data of a header frame (Section 9.5) carries no trial word.
