Nanyuki-FEC interface specification
===================================

Nanyuki-FEC is the forward error correction of one subcarrier in both
directions. The transmit side encodes 64-bit information beats into frames of
a rate-compatible QC-LDPC code and sends 16 coded bits a cycle. The receive
side takes 16 five-bit LLRs a cycle, finds the frames, decodes each with up to
eight layered min-sum iterations and releases its information a fixed time
after the frame's last LLR. This document defines everything that can be seen
at the ports and registers. It binds the RTL, the reference model and the
tests.

The carrier-phase recovery (``nyk_cpr``) is a separate block with its own top
in the same repository. Its ports and registers are specified in
``doc/cpr_interface.rst``.

The block has one clock (``clk``) and one synchronous, active-high reset
(``rst``). The product runs at 600 MHz. Every number of cycles below is in
``clk`` cycles.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``LIFT``
     - 32, 64, 128, 256
     - Lifting size Z of the code. The product uses 256. The smaller sizes
       keep the full-size frame period and latency (see `Reduced lifting
       size`_).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high
   * - ``s_info_tdata``
     - in
     - 64
     - Information bits to encode
   * - ``s_info_tvalid``
     - in
     - 1
     - AXI4-Stream valid
   * - ``s_info_tready``
     - out
     - 1
     - AXI4-Stream ready
   * - ``s_info_tlast``
     - in
     - 1
     - Last beat of an information frame
   * - ``s_info_tuser``
     - in
     - 1
     - Start mark, first beat of an information frame (tie low if unused)
   * - ``m_code_data``
     - out
     - 16
     - Coded line bits
   * - ``m_code_valid``
     - out
     - 1
     - Line beat valid
   * - ``s_llr_data``
     - in
     - 80
     - Sixteen LLRs, lane i at bits 5i+4..5i
   * - ``s_llr_valid``
     - in
     - 1
     - LLR beat valid
   * - ``m_info_tdata``
     - out
     - 64
     - Decoded information bits
   * - ``m_info_tvalid``
     - out
     - 1
     - AXI4-Stream valid (no ``tready``, the sink cannot stall)
   * - ``m_info_tlast``
     - out
     - 1
     - Last beat of a frame
   * - ``m_info_tuser``
     - out
     - 9
     - Rate index (3:0), iterations used (7:4), uncorrectable (8)
   * - ``s_axil_awaddr``
     - in
     - 12
     - AXI4-Lite write address
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_awvalid`` / ``s_axil_awready``
     - in / out
     - 1
     - Write address handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Write strobes
   * - ``s_axil_wvalid`` / ``s_axil_wready``
     - in / out
     - 1
     - Write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_bvalid`` / ``s_axil_bready``
     - out / in
     - 1
     - Write response handshake
   * - ``s_axil_araddr``
     - in
     - 12
     - Read address
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_arvalid`` / ``s_axil_arready``
     - in / out
     - 1
     - Read address handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_rvalid`` / ``s_axil_rready``
     - out / in
     - 1
     - Read data handshake
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled sticky event is set

Bit order
~~~~~~~~~

The line is a stream of bits. Bit i of line beat k (``m_code_data`` or LLR
lane i of ``s_llr_data``) is stream bit 16k+i. Information bit n of a frame is
bit n mod 64 of information beat n/64 (rounded down) on ``s_info_tdata`` and
``m_info_tdata``.

An LLR is 5-bit two's complement, positive for a 0 bit. The value -16 is read
as -15, so magnitudes run from 0 to 15. The hard decision of an LLR or
posterior is 1 when the value is zero or negative, and 0 when it is positive.

The code
--------

The code is a raptor-like protograph QC-LDPC code with a 12 x 36 base matrix
and lifting size Z = ``LIFT``. Block (r, c) of the base matrix is either zero
or a circulant with shift s: check r*Z+i connects to bit c*Z+((i+s) mod Z) for
i = 0..Z-1. At Z below 256 each shift of the table is taken modulo Z.

* Columns 0..23 carry the information bits, so K = 24Z (6,144 at Z = 256).
* Columns 24..27 are the core parity, dual-diagonal in rows 0..3.
* Extension row 4+j has one degree-1 parity column 28+j with shift 0.
* Rows 0..3 and columns 0..27 form the core, the rate 6/7 code.

The shifts, the column-to-bank map and each row's read and write orders are
held in one hand-written table (``model/code_table.txt``). The table, its file
format and its checked properties are described in ``doc/code.rst``.

Rates
~~~~~

The rate index e (0..8) is the number of extension columns sent. Columns
beyond 27+e are punctured and rows beyond 3+e are inactive. A frame is a
128-bit header followed by columns 0..27+e in order, each column's Z bits in
index order.

.. list-table::
   :header-rows: 1

   * - e
     - Code rate
     - Columns sent
     - Frame period F(e)
     - Release latency L(e)
   * - 0
     - 24/28 (6/7)
     - 28
     - 456
     - 1040
   * - 1
     - 24/29
     - 29
     - 472
     - 1072
   * - 2
     - 24/30 (4/5)
     - 30
     - 488
     - 1104
   * - 3
     - 24/31
     - 31
     - 504
     - 1136
   * - 4
     - 24/32 (3/4)
     - 32
     - 520
     - 1168
   * - 5
     - 24/33
     - 33
     - 536
     - 1200
   * - 6
     - 24/34
     - 34
     - 552
     - 1232
   * - 7
     - 24/35
     - 35
     - 568
     - 1264
   * - 8
     - 24/36 (2/3)
     - 36
     - 584
     - 1296

F(e) = 456 + 16e and L(e) = 2F(e) + 128. A frame is N(e) = 8 + (28+e)Z/16
line beats long, 8 header beats and Z/16 beats a column. At Z = 256,
N(e) = F(e) and a frame fills its period exactly.

Frame format
------------

.. list-table::
   :header-rows: 1

   * - Frame bits
     - Content
   * - 0..63
     - Alignment word ``0x4333BB8682D831EA`` (bit j of the word is frame bit
       j) in a data frame, its complement in a fill frame
   * - 64..95
     - Control word, first copy
   * - 96..127
     - Control word, second copy (identical to the first)
   * - 128..
     - Code bits of columns 0..27+e, XORed with the scrambler sequence

Control word
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - CURRENT
     - Rate index of this frame
   * - 7:4
     - NEXT
     - Announced rate index, equal to CURRENT when no change is pending
   * - 9:8
     - COUNTDOWN
     - Frames left before the change (3, 2, 1, 0), 0 when none is pending
   * - 13:10
     - REQUEST
     - Rate index that the sender asks the far end to transmit
   * - 15:14
     - Reserved
     - Sent as zero, ignored on receive
   * - 31:16
     - CRC
     - CRC-16 over bits 15:0

Bit j of the control word is bit 64+j (first copy) or 96+j (second copy) of
the frame. The CRC uses the polynomial x^16 + x^12 + x^5 + 1 (0x1021), an
initial register value of 0xFFFF and a final XOR of 0x5A5A. Payload bits enter
the register in the order 0, 1, ..., 15. For each bit b the register c is
updated as ``f = b ^ c[15]; c = (c << 1) & 0xFFFF; if f: c ^= 0x1021``. The
CRC field is the final register XOR 0x5A5A, CRC bit j in control-word bit
16+j. With these values neither the all-zero nor the all-one word passes.

A received control word is valid when its CRC matches and CURRENT, NEXT and
REQUEST are all 8 or less.

Scrambler
~~~~~~~~~

Every code bit after the header is XORed with the sequence of the LFSR
x^15 + x^14 + 1. The 15-bit state is loaded with 0x7FFF at the first code bit
of every frame. For each code bit the output is ``p = s[14] ^ s[13]`` and the
state moves to ``s = {s[13:0], p}``, so code bit n of the frame (n = 0 at frame
bit 128) is sent as c(n) ^ p(n). The receiver negates the LLR of every code bit
whose p(n) is 1. A zero LLR stays zero.

Transmit path
-------------

Information input
~~~~~~~~~~~~~~~~~

An information frame is 24Z/64 beats (96 at Z = 256) on ``s_info``, with
``s_info_tlast`` on its last beat. The encoder holds two information frames.
``s_info_tready`` is low while both are full and while ``rst`` is high.

* A beat with ``s_info_tlast`` before the last beat of a frame ends the frame
  early. The partial frame is discarded, a framing error is counted and the
  next beat starts a new frame.
* A frame whose last beat lacks ``s_info_tlast`` is discarded, a framing
  error is counted, and beats are discarded up to and including the next beat
  with ``s_info_tlast``. The beat after it starts a new frame.
* A beat with ``s_info_tuser`` high always starts a new frame. A frame in
  progress before it is discarded and a framing error is counted. A discard
  up to the next ``s_info_tlast`` ends there without another framing error.

A beat counts at most one framing error. A source that restarts on a reset of
its own sets ``s_info_tuser`` on its first beat, so that only the frame it cut
is lost. A source that ties ``s_info_tuser`` low is framed by
``s_info_tlast`` alone.

Line output
~~~~~~~~~~~

Frames are sent back to back. ``m_code_valid`` rises within 64 cycles after
reset ends. At Z = 256 it then stays high in every cycle and each frame takes
exactly F(e) beats. At a smaller Z a frame's 8 + (28+e)Z/16 beats are sent in
consecutive cycles from the frame start, and ``m_code_valid`` is low for the
rest of F(e).

When a frame starts, the oldest complete information frame is encoded. If no
complete information frame is held, a fill frame is sent. It carries the
complemented alignment word, and its information bits are the next 24Z bits of
the fill sequence below. Every frame, fill or data, carries a control word and
counts in a countdown.

Fill sequence
~~~~~~~~~~~~~

The information bits of fill frames come from the LFSR x^23 + x^18 + 1. Its
23-bit state t is loaded with 0x7FFFFF by reset and by nothing else. For each
information bit of a fill frame, in the order of the information bits, the
output is ``q = t[22] ^ t[17]`` and the state moves to ``t = {t[21:0], q}``, so
information bit n of the fill frame is q. The state runs on from one fill frame
to the next and does not move during data frames, so an idle link never sends
the same fill payload twice in a row. The first information beat of the first
fill frame after reset is 0x07C03FF0007C0000.

An information frame whose last beat is accepted in cycle t is sent in the
first frame whose first line beat is in cycle t + 200 or later and that no
older information frame takes. The first line
beat after reset is 4 cycles after ``rst`` falls, and that first frame is
always a fill frame. The encoder decides each frame 4 cycles before its first
beat, and samples the target rate and our request then. A slot of the
information store is freed in the last cycle of its frame, and
``s_info_tready`` can rise 2 cycles later.

Transmit rate
~~~~~~~~~~~~~

The transmit rate after reset is e = 8 (2/3). The target rate is the
peer's accepted request in follow mode (CONFIG.FORCED = 0) or CONFIG.FORCED_RATE
in forced mode. At each frame start, when no change is pending and the target
differs from the current rate, the frame announces the change: NEXT = target
and COUNTDOWN = 3. The next three frames carry the same NEXT with COUNTDOWN 2,
1 and 0, all still at the current rate. The frame after the COUNTDOWN = 0 frame
uses the new rate. A target that changes during a countdown is not looked at
until the countdown ends. With no change pending, NEXT = CURRENT and
COUNTDOWN = 0.

REQUEST carries our own request: the recommender's output while the receiver
is locked and 8 while it is not.

STATUS shows the frame decided last. TX_RATE is its CURRENT, TX_NEXT its NEXT,
and TX_PENDING is 1 when the two differ. A frame's values are shown from the
cycle after its decision, 3 cycles before its first beat.

Receive path
------------

LLR input
~~~~~~~~~

A beat is taken from ``s_llr_data`` in every cycle with ``s_llr_valid``
high. At Z = 256 the line is expected to be valid in every cycle. At a smaller
Z consecutive frames must start at least F(e) cycles apart, e being the rate
of the earlier frame, which is how the transmitter spaces them.
``s_llr`` is ignored while ``rst`` is high.

Header search and lock
~~~~~~~~~~~~~~~~~~~~~~

The receiver takes hard decisions of the raw LLRs and measures the Hamming
distance d between 64 consecutive stream bits and the alignment word. A header
is good when d <= T (data frame) or d >= 64 - T (fill frame), where T is
SYNC_CONFIG.HUNT_THRESHOLD (reset 6). A header at an expected position whose
d lies between these is missed. The frame type of a missed header is data when
d <= 32 and fill otherwise.

.. list-table::
   :header-rows: 1

   * - State
     - Behaviour
   * - HUNT
     - Every stream position is tested. A position with a good alignment word
       and a valid control word (see `Control word reception`_) is a
       candidate and moves the receiver to CHECK with one good header. Its
       control word is accepted. Otherwise the search goes on from the next
       position.
   * - CHECK
     - The next header is expected N(e) valid beats after the last one, with
       e from the rate tracking below. A good header there
       counts, and the third consecutive good header enters LOCKED. A missed
       header returns to HUNT, and the search restarts one bit after that
       header's first bit.
   * - LOCKED
     - Every frame is written to a frame buffer, decoded and, if it is a data
       frame, delivered. A missed header is counted and the frame is still
       delivered. The fifth consecutive missed header drops lock: the frame
       that began with it is aborted (never delivered) and the receiver
       returns to HUNT at the next stream position.

The frame that begins with the third good header is the first one delivered,
and it follows the LOCKED rules, the length decision below included. No frame
received in HUNT or CHECK is delivered. After the fifth consecutive miss the
search restarts one bit after the first bit of that header, as in CHECK. A
header is read as a fill frame when d > 32, good or missed.

Failed control words and missed headers are counted only in LOCKED. The frame
that loses lock counts its missed header but no failed word, and a discarded
second copy (below) counts nothing. RX_RATE is 8 after reset and follows the
rate of every frame written to a buffer.

A header is tested on valid beat k + 8, where beat k holds the header's first
bit. At lane offset 0 this is the beat after the header, and at any other
offset the beat that holds its last bit. When the test beat of the third good
header is on ``s_llr`` in cycle b, the receiver is locked from cycle b + 7.
Lock is lost from cycle b + 7 of the test that decides the fifth consecutive
miss. That is the test of the missed header itself or, when the length of the
frame before it is decided later, the test that decides that length.
STATUS.LOCKED, our REQUEST and the estimator all follow this lock state.

Control word reception
~~~~~~~~~~~~~~~~~~~~~~

The two copies are descrambled by nothing (the header is not scrambled). The
receiver forms the soft sum of the two copies' LLRs, bit by bit (a 6-bit sum,
hard decision as above), and tests its hard decisions first, then the first
copy alone, then the second. The first of these that is valid is the frame's
control word. If none is valid, the frame's control word failed, which is
counted.

Rate tracking
~~~~~~~~~~~~~

The receiver keeps the last control state (CURRENT, NEXT, COUNTDOWN). The
expected rate of the next frame is NEXT when COUNTDOWN is 0 and CURRENT
otherwise. For a frame without an accepted control word the state advances on
its own: COUNTDOWN falls by one while above 0, and CURRENT takes NEXT after a
frame with COUNTDOWN 0.

A frame is confirmed when its control word is valid and its CURRENT equals the
expected rate. A confirmed frame's control word is accepted, and in CHECK the
frame ends after N(CURRENT) beats. In LOCKED a confirmed frame ends after
N(CURRENT) beats when a good alignment word (or complement) follows there.
When none does, its length is settled as for an unconfirmed frame below, with
the same second buffer from N(CURRENT) until the decision: it ends at the first
of the nine lengths after which a good alignment word is found, and after
N(CURRENT) when none is found, in which case the header there counts as
missed. Its control word stays accepted. This closes the case of a frame whose
word falsely passes CRC with the expected rate after every announcement of a
change was lost.

A shorter length of a confirmed frame is known to win only once N(CURRENT) has
been tested. From the first of N(0), ..., N(CURRENT - 1) after which a good
alignment word is found until that test, the stream is therefore also written
to a second frame buffer holding the frame that begins there. That copy is
the next frame when N(CURRENT) holds no good alignment word, and is discarded
without a count when it does. Only the first such length takes a buffer.

Any other frame is unconfirmed: its control word failed, or it is valid but
carries an unexpected CURRENT. An unconfirmed frame in LOCKED ends at the
first of the nine lengths N(0), ..., N(8) after which a good alignment word
(or complement) is found. If none is found after N(8), the frame ends at
N(expected rate), and the header at that position counts as missed.
Its control word is accepted only when its CURRENT equals the rate so found,
and is otherwise counted as failed. Note that a false CRC pass can therefore
never change the frame length on its own. From the expected end until the
decision, the stream is written both to the unconfirmed frame and to a second
frame buffer that holds the frame which would begin at the expected end. The
losing copy is discarded without a count. In CHECK an unconfirmed frame ends
after N(expected rate) beats.

The peer's request is the REQUEST field of accepted control words, in any
lock state. A new value is taken as the peer's request once it appears in
three consecutive accepted control words. Failed words are skipped without
breaking the run, and loss of lock does not restart it. After reset the peer's
request is 8. A new request is in force at our transmitter's frame decision
and in STATUS.PEER_REQUEST at most 16 cycles after its third word is
accepted, which is the last LLR of that word's header, or the beat that
decides the length of its frame when the word is accepted only then.

After an unconfirmed frame the rate state advances by the rules above, from
the last accepted word, and is not set to the rate that the length decision
found.

Frame buffers and release
~~~~~~~~~~~~~~~~~~~~~~~~~

The block holds four frames. A frame's stamp is the cycle in which its last
LLR is at ``s_llr``. Its release time R is the stamp plus L(e). The last beat
of a delivered frame (``m_info_tlast`` high) is on the port in cycle R, and
its 24Z/64 beats are on the port in consecutive cycles ending there, with
``m_info_tvalid`` high. ``m_info_tuser`` is the same on every beat of a frame.
Fill frames are decoded but not delivered, and leave no beat.

Frames leave in the order of their stamps, each exactly once. A frame that
finds no free buffer at its start is dropped and counted, and the FRAME_DROPPED
sticky event is set. Within the input rules above this cannot happen.

Release times of kept frames are at least 200 cycles apart. A frame, data or
fill, whose release time would come less than 200 cycles after that of the
last frame kept before it (or earlier), while that frame is still held, is
dropped when its length is decided. Its buffer is freed, it is never delivered,
and it is counted in FRAMES_DROPPED and FRAME_DROPPED, not in FRAMES_RECEIVED
or FILL_FRAMES_IN. Note that at
Z = 256 every frame is at least N(0) = 456 beats long and the line is valid in
every cycle, so this cannot happen. Below full size a receiver that has lost
the rate can close two frames N(0) beats apart within one burst.

Decoding
~~~~~~~~

The decoder runs layered normalized min-sum on the active rows 0..3+e, in row
order, one iteration being one pass over all active rows. The result equals
sequential processing of the rows in that order.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Channel LLR L
     - 5-bit, descrambled, -16 read as -15
   * - Posterior P
     - 8-bit two's complement, saturated to -127..127, starts at L
   * - Message R (check to bit)
     - sign and 5-bit magnitude, zero before the first iteration
   * - Q (bit to check)
     - sat(P - R_old) to -127..127

For each active row r and lane i, with the row's edges k = 0..d-1:

#. Q(k) = sat(P(c_k) - R_old(k)).
#. m(k) = min(abs(Q(k)), 31). min1 is the smallest m(k), idx is the lowest k
   with m(k) = min1, and min2 is the smallest m(k) over k other than idx.
#. s(k) = 1 when Q(k) < 0. S is the XOR of all s(k).
#. The new magnitude is scale(min2) for k = idx and scale(min1) otherwise,
   with scale(m) = (3m + 2) >> 2. The new sign is S ^ s(k).
#. P(c_k) = sat(Q(k) + R_new(k)).

The edge order k is the row's read order (``doc/code.rst``). It only decides
idx among equal minima.

Early stop
~~~~~~~~~~

Early stop is enabled by CONFIG.EARLY_STOP (reset 1), sampled for each frame
when its decoding starts. The decoder stops a
frame after iteration i (1 <= i <= 8) when, during iteration i, every active
row was satisfied by the hard decisions of the posteriors that it wrote, no
written posterior changed its hard decision from the value that row read, and
no written posterior was zero. The posteriors are then exactly those after
iteration i. Otherwise the frame runs eight iterations.

A frame still decoding at R - 200 stops issuing rows. A row whose pairs have
all been issued completes, and a row only partly issued is abandoned with no
write, so the last iteration may be partial but every row in it is whole. The iterations used are the
complete iterations, and the event is counted (FRAMES_STOPPED).

Final check and sideband
~~~~~~~~~~~~~~~~~~~~~~~~

After decoding, the final check computes the syndrome of the posteriors' hard
decisions over the active rows and the count of sent bits (columns 0..27+e)
whose final hard decision differs from the channel LLR's. The uncorrectable
flag (``m_info_tuser[8]``) is 1 exactly when the syndrome is nonzero.
``m_info_tuser[7:4]`` is the iterations used and ``m_info_tuser[3:0]`` the
frame's rate index. The information bits are the final hard decisions of
columns 0..23.

Estimator and rate request
~~~~~~~~~~~~~~~~~~~~~~~~~~

The estimator measures Es/N0 once per received frame from the magnitudes of
its LLRs, in two lane classes selected by EST_CONFIG.LANE_CLASS (lane i is in
class 1 when bit i is set). The estimate is a signed 16-bit number in units of
1/256 dB (ESTIMATE.ES_N0). Pre-FEC bit errors are the final check's corrected
bits over its sent bits. Only the beats of cycles in which the receiver is
locked are counted, so the first window after lock starts with the beat of
cycle b + 7 (see `Header search and lock`_).

The lane classes follow the line's 16QAM mapping. Stream bits 4m..4m+3 form
one symbol with I = (1 - 2b0)(1 + 2b1) and Q = (1 - 2b2)(1 + 2b3), so b0 and b2
are sign bits (class 0) and b1 and b3 amplitude bits (class 1), which the reset
mask 0xAAAA selects. The symbol energy Es is 10. The demapper the block is
specified against gives LLR = clip(floor(1.75 s lambda + 0.5), -16, 15), where
lambda is the max-log LLR computed with the true noise variance and s is the
demapper's scale error (nominally 1). The estimator's accuracy is specified
for s from 0.7 to 1.4.

The recommender keeps a recommendation c (reset 8). After each estimate x it
takes, for e = 0..7, the threshold t(e) = THRESHOLD[e] + (e < c ? HYSTERESIS :
0) and sets c to the smallest e with x >= t(e), or 8 if there is none. While
the receiver is out of lock c is 8. The thresholds and hysteresis take effect
together when TABLE_COMMIT is written.

Shaped line order
-----------------

SHAPE.SHAPED (reset 0) selects the shaped line order of data frames for both
directions, for use with the distribution matcher (``doc/dm_interface.rst``).
Both ends must be set alike, since the header does not announce the order.
The header and fill frames are unchanged. A shaped data frame keeps the
columns of the standard order but sends them in a layout that does not depend
on its rate:

* In payload beats j = 0 .. 28Z/16 - 1 (the first 448 beats after the header
  at Z = 256), lane 2i+1 (i = 0..7) carries bit 8j + i of the amplitude
  stream and lane 2i carries bit 8j + i of the sign stream. The amplitude
  stream is information columns 0..13 (information bits 0 .. 14Z-1) and the
  sign stream is columns 14..27 (information columns 14..23, then the core
  parity columns 24..27), each column's Z bits in index order. Each stream
  completes a column every Z/8 beats, both on the same beat.
* The extension columns 28..27+e follow from payload beat 28Z/16 on in the
  standard order on all 16 lanes.

The odd lanes are the amplitude bits of the line's 16QAM mapping (see
`Estimator and rate request`_). In a shaped data frame the scrambler's output
p(n) is not applied to the amplitude lanes of payload beats 0 .. 28Z/16 - 1,
and the receiver does not negate their LLRs. Every other code bit is
scrambled as in `Scrambler`_, with n = 16j + lane counted over every payload
bit, so the sequence advances over the unscrambled bits too.

The receiver adds SHAPE.PRIOR, a signed 5-bit LLR (reset 0), to the LLR of
every amplitude lane in payload beats 0 .. 28Z/16 - 1 of a shaped data frame,
after reading -16 as -15 in both, and saturates the sum to -15..15. The prior is the
log ratio of the amplitude bit's probabilities in the LLR format, so for a
composition with p = W/N it is round(1.75 ln((1 - p)/p)) with the reference
demapper (2 at W = 37, N = 128). The estimator and the final check's count of
corrected bits see the LLRs without the prior.

The transmitter samples SHAPE.SHAPED at each frame decision, with the target
rate. The receiver samples SHAPE.SHAPED and SHAPE.PRIOR for a frame near the
test of the header that begins it. A write that takes effect 16 or more cycles
before that header's test beat is on ``s_llr`` applies to the frame, one that
takes effect 16 or more cycles after it does not, and for a write in between
which of the two frames sees it first is free.

A shaped signal has less energy for the same grid spacing, by
10 log10(5 / (1 + 8p)) dB (1.79 dB at W = 37, N = 128), and the estimator
measures Es/N0 against the grid spacing. While SHAPE.SHAPED is 1, each
estimate is therefore ESTIMATE.ES_N0 = sat16(x - SHAPE_OFFSET.OFFSET), where x
is the estimate of ``doc/estimator.rst``, and the recommender uses this
value. SHAPE_OFFSET.OFFSET is signed in units of 1/256 dB (reset 0), and
SHAPED is sampled with it when the estimate is formed.

Registers
---------

All registers are 32 bits wide and address bits 1:0 are ignored. An access
to an unmapped address, a write to a read-only register, and a write of a rate
above 8 answer SLVERR and change nothing. Unmapped reads return zero.
Write-only registers read as zero with OKAY. Unused bits read as zero and
ignore writes. Write strobes are honoured per
byte. A write without strobes to a writable register answers OKAY and
changes nothing, and one to an unmapped or read-only address answers SLVERR
like any other write there. The rate check applies to the CONFIG value after
the strobes are merged.

The write address and data are accepted in either order or together. With
cycle t the later of the two handshakes, the write takes effect at the end of
cycle t + 1 and ``s_axil_bvalid`` rises in cycle t + 2. A read accepted in cycle
t answers in cycle t + 2. One write and one read can be outstanding, and each
ready stays low from its handshake until the response has been taken. Every
"same cycle" rule below refers to cycle t + 1 of the write. ``irq`` follows
IRQ_STATUS one cycle later.

A read accepted in cycle t (the ``s_axil_ar`` handshake) returns the register
as it stands at the end of cycle t, with every write that took effect by then.
STATUS and ESTIMATE show the block's state directly, and a read accepted in
cycle t shows each of their fields as it is in cycle t. For example,
STATUS.LOCKED read in cycle b + 6 after the third good header's test is 0, and
read in cycle b + 7 it is 1.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 31:0 0x4E594B01
   * - 0x004
     - CONFIG
     - RW
     - 0 FORCED (0), 7:4 FORCED_RATE (8), 8 EARLY_STOP (1)
   * - 0x008
     - SYNC_CONFIG
     - RW
     - 4:0 HUNT_THRESHOLD (6)
   * - 0x00C
     - EST_CONFIG
     - RW
     - 15:0 LANE_CLASS (0xAAAA)
   * - 0x010
     - STATUS
     - RO
     - 0 LOCKED, 1 TX_PENDING, 7:4 RX_RATE, 11:8 TX_RATE, 15:12 TX_NEXT,
       19:16 PEER_REQUEST, 23:20 OUR_REQUEST
   * - 0x014
     - ESTIMATE
     - RO
     - 15:0 ES_N0, 31 VALID
   * - 0x020 + 4e
     - THRESHOLD[e], e = 0..7
     - RW
     - 15:0 Es/N0 threshold of rate e (see below)
   * - 0x040
     - HYSTERESIS
     - RW
     - 15:0 (0x0080, 0.5 dB)
   * - 0x044
     - TABLE_COMMIT
     - WO
     - 0 COMMIT
   * - 0x048
     - IRQ_STATUS
     - W1C
     - sticky events (0)
   * - 0x04C
     - IRQ_ENABLE
     - RW
     - event enables (0)
   * - 0x050
     - COUNTER_CONTROL
     - WO
     - 0 SNAPSHOT, 1 CLEAR
   * - 0x054
     - SHAPE
     - RW
     - 0 SHAPED (0), 12:8 PRIOR (0, signed)
   * - 0x058
     - SHAPE_OFFSET
     - RW
     - 15:0 OFFSET (0, signed, 1/256 dB)
   * - 0x100..0x138
     - counters
     - RO
     - snapshot values, see below

Reset values of THRESHOLD[0..7] are 0x0D80, 0x0D12, 0x0CAC, 0x0C6F, 0x0C35,
0x0C00, 0x0BCD and 0x0B9E (13.50 dB down to 11.62 dB). They are the decoder's
FER 1e-2 points from ``doc/accuracy.rst``, interpolated in code rate, plus
0.5 dB. ESTIMATE and THRESHOLD are signed and HYSTERESIS is unsigned. The
estimator is specified bit for bit in ``doc/estimator.rst``. Writes to THRESHOLD and HYSTERESIS go to
shadow registers that read back, and TABLE_COMMIT copies all nine to the
recommender in one cycle. A write of CONFIG with FORCED_RATE above 8 is
refused whole.

Events and interrupt
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - LOCK_LOST
   * - 1
     - FRAME_DROPPED
   * - 2
     - UNCORRECTABLE (a delivered frame was flagged)
   * - 3
     - FRAMING_ERROR
   * - 4
     - FRAME_STOPPED (a frame reached R - 200 still decoding)
   * - 5
     - RX_RATE_CHANGE

An event sets its IRQ_STATUS bit. Writing 1 clears a bit. When an event and a
clear of the same bit meet in one cycle, the bit stays set. ``irq`` is high
while (IRQ_STATUS & IRQ_ENABLE) is nonzero.

Counters
~~~~~~~~

Every counter is 32 bits and saturates at 0xFFFFFFFF. Reads return a snapshot
taken when COUNTER_CONTROL.SNAPSHOT is written. CLEAR zeroes the live
counters. When SNAPSHOT and CLEAR are written together the snapshot takes the
value before the clear. An increment in the same cycle as a snapshot is not in
that snapshot and stays in the live counter. An increment in the same cycle as
a clear is kept, so the counter restarts at that increment.

.. list-table::
   :header-rows: 1

   * - Address
     - Counter
   * - 0x100
     - FRAMES_RECEIVED (frames written to a buffer and closed, data and fill)
   * - 0x104
     - FRAMES_DELIVERED
   * - 0x108
     - FRAMES_UNCORRECTABLE (delivered and flagged)
   * - 0x10C
     - FILL_FRAMES_IN
   * - 0x110
     - FRAMES_SENT (data frames sent)
   * - 0x114
     - FILL_FRAMES_SENT
   * - 0x118
     - CORRECTED_BITS
   * - 0x11C
     - CHECKED_BITS (sent bits of frames through the final check)
   * - 0x120
     - ITERATIONS (sum over frames)
   * - 0x124
     - CONTROL_WORDS_FAILED
   * - 0x128
     - HEADERS_MISSED
   * - 0x12C
     - LOCKS_LOST
   * - 0x130
     - FRAMES_DROPPED
   * - 0x134
     - FRAMES_STOPPED
   * - 0x138
     - FRAMING_ERRORS

Reset
-----

The block has one clock domain, so a reset always covers the whole block.
While ``rst`` is high ``s_info_tready``, ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low and ``s_llr`` is ignored.
``m_code_valid``, ``m_info_tvalid``, ``s_axil_bvalid``, ``s_axil_rvalid`` and
``irq`` are low in every cycle in which ``rst`` is high. Each is a register
gated by ``rst``, and the register itself is cleared at the first rising edge
of ``clk`` at which ``rst`` is high. Reset clears every frame in flight, unlocks the receiver and
sets every register to its reset value. The first cycle after ``rst`` falls
may carry a transfer on every port.

Reduced lifting size
--------------------

At Z below 256 every column holds Z/16 beats, an information frame is 24Z/64
beats, and a frame is 8 + (28+e)Z/16 beats. Frame periods F(e), latencies
L(e), the check deadline and the decoder's cycles per iteration do not change
with Z. The accuracy and throughput targets apply at Z = 256.

Note that at a smaller Z the line carries each frame as a burst followed by
idle cycles. The length of every frame received in LOCKED is decided by the
alignment word that follows it, so it is only decided when the next frame's
beats arrive, several hundred cycles after its stamp. Such a frame can reach
R - 200 before its eighth iteration and is then stopped as described under
`Early stop`_.
