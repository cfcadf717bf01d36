Carrier-phase recovery interface specification
==============================================

The carrier-phase recovery (``nyk_cpr``) takes the equalized DP-16QAM
symbols of one subcarrier, four a cycle, removes the residual carrier
frequency and the laser phase noise, and resolves the four-fold phase
ambiguity and cycle slips from the codec's frame headers. It sits between
the equalizer and the demapper, both outside the block. This document defines
everything that can be seen at its ports and registers, cycle by cycle. It
binds the RTL, the reference model and the tests.

The block has one clock (``clk``) and one synchronous, active-high reset
(``rst``). The product runs at 600 MHz. Every number of cycles below is in
``clk`` cycles. A value "held in cycle x" is the output of its register
during cycle x. Beat c is the beat on ``s_sym`` in cycle c.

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
   * - ``s_sym_data``
     - in
     - 64
     - Four symbols, slot m at bits 16m+15..16m
   * - ``s_sym_valid``
     - in
     - 1
     - Beat valid (no ready, the block never stalls)
   * - ``m_sym_data``
     - out
     - 64
     - Four corrected symbols, same layout
   * - ``m_sym_valid``
     - out
     - 1
     - Beat valid
   * - ``m_sym_user``
     - out
     - 5
     - Sideband, see `Output sideband`_
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, the same ports and widths as the codec's (12-bit
       addresses, 32-bit data)
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled sticky event is set

Symbols
-------

A slot holds one symbol as an 8-bit two's complement I (bits 7:0 of the
slot) and Q (bits 15:8). Slot 0 is polarization X at symbol time 2t, slot 1
is Y at 2t, slot 2 is X at 2t+1 and slot 3 is Y at 2t+1. Both symbols of one
polarization in a beat are called its symbol pair.

The 16QAM grid is {-3A, -A, +A, +3A} in each dimension, with A the LEVEL
register. The line bits of the codec map onto symbols as follows. Line bits
4m..4m+3 of a line beat go to slot m, in the order sI, aI, sQ, aQ, with

    I = (1 - 2 sI)(1 + 2 aI) A,   Q = (1 - 2 sQ)(1 + 2 aQ) A

so s is a sign bit (1 for negative) and a an amplitude bit (1 for 3A). One
line beat of 16 bits is therefore one symbol beat. A frame starts in slot 0
or slot 2 of a beat (lane offset 0 or 8 for the codec's hunt). Frame symbol
m (bits 4m..4m+3 of the frame) is in polarization X for even m and in Y for
odd m, whichever slot the frame starts in.

A quarter turn of a symbol is the multiplication by j, (I, Q) to (-Q, I). It
maps the bits (sI, aI, sQ, aQ) of a grid point to (not sQ, aQ, sI, aI).

Processing
----------

The block processes every beat in the same fixed pipeline. Beat c leaves on
``m_sym`` in cycle c + 64, whatever the settings, the mode and the lock
state. ``m_sym_valid`` in cycle c + 64 is ``s_sym_valid`` of cycle c (low
for beats taken during reset). A beat with ``s_sym_valid`` low is called
invalid. It adds nothing to the window sums and does not advance the
oscillator, the unwrap, the frequency detector or the tracker's position. An
invalid output beat carries zero in ``m_sym_data`` and ``m_sym_user``.

All arithmetic below is on integers. ``>>`` is an arithmetic shift right
(rounding towards minus infinity). ``sat(v)`` clamps v to -127..127.

Oscillator
~~~~~~~~~~

The oscillator has a 22-bit phase accumulator theta (one turn is 2^22) and a
22-bit two's complement frequency word f (turns x 2^-22 per symbol). Beat c
uses the f held in cycle c + 1, written f(c) below, and the accumulator value
theta(c). After reset theta is 0. For every valid beat c,
theta(c') = theta(c) + 2 f(c) modulo 2^22, with c' the next valid beat.

The symbol pair at time 2t (slots 0, 1) is turned back by the angle
alpha0 = theta(c), the pair at 2t+1 (slots 2, 3) by alpha1 = theta(c) + f(c)
(modulo 2^22). When ENABLE is 0 for the beat (CONTROL.ENABLE held in cycle
c + 1), both angles are 0.

The sine table has 257 entries, T[k] = round(511 sin(2 pi k / 1024)) for
k = 0..256 (round half away from zero). For an angle alpha, let
i = alpha >> 12 (10 bits), quadrant n = i >> 8 and k = i mod 256. Then

.. list-table::
   :header-rows: 1

   * - n
     - cos
     - sin
   * - 0
     - T[256 - k]
     - T[k]
   * - 1
     - -T[k]
     - T[256 - k]
   * - 2
     - -T[256 - k]
     - -T[k]
   * - 3
     - T[k]
     - -T[256 - k]

A symbol (I, Q) turned back by alpha gives the 9-bit two's complement pair

    X = (I cos + Q sin + 256) >> 9,   Y = (Q cos - I sin + 256) >> 9

Note that at alpha = 0 the pair is exactly (I, Q), because cos is 511.

Blind phase search
~~~~~~~~~~~~~~~~~~

Each polarization has its own phase search over B = 16 test phases. Test
phase b (b = 0..15) is the angle 2 pi (b - 8) / 64. The rotation table has
16 entries, C[k] = round(256 cos(2 pi k / 64)) and
S[k] = round(256 sin(2 pi k / 64)) for k = 0..15. Test phase b uses
c = C[|b - 8|] and s = sign(b - 8) S[|b - 8|] (s = 0 for b = 8).

For each oscillator output (X, Y) of the polarization and each b:

1. Rotate: u = (X c - Y s + 128) >> 8, v = (X s + Y c + 128) >> 8.
2. Decide each of u and v on the grid with A = LEVEL held in cycle c + 8:
   the decision of w is sign(w) (|w| > 2A ? 3A : A), with sign(w) = -1 for
   w < 0 and +1 otherwise.
3. Error: e = w - decision, taken as min(|e|, 63) for each of u and v.
4. Metric: m = min((eu^2 + ev^2) >> 4, 255).

The beat metric M_b(c) is the sum of m over the polarization's symbol pair
(0 to 510), and 0 for an invalid beat. The window sum of beat c is

    S_b(c) = sum of M_b(c + i) over -W <= i <= W

with W = WINDOW held in cycle c + 20. Beats that were taken during reset, or
before it, count as invalid. The estimate of beat c is the b with the smallest
S_b(c), the lowest b on a tie. It is therefore 0 when every sum is equal, for
example for all-zero symbols or a window with no valid beat.

Unwrap and quadrant
~~~~~~~~~~~~~~~~~~~

Each polarization keeps a 16-bit unwrapped phase P (two's complement, in
1/64 of a turn, modulo 2^16) whose low 4 bits are the latest estimate and
whose upper 12 bits count quadrants. The first valid beat after reset sets
P to its estimate. Every later valid beat with estimate b, after a previous
estimate b', steps the quadrant count by -1 when b - b' > 8 and by +1 when
b - b' < -8, and sets the low bits to b. Invalid beats leave P unchanged. P of
beat c is held from cycle c + 28.

Each polarization also keeps a 2-bit quadrant correction K (reset 0), which
only the frame tracker changes (see `Corrections and the lookahead`_). Beat
c uses the K held in cycle c + 28. P itself never takes a correction, so the
frequency detector never sees one.

Frequency loop
~~~~~~~~~~~~~~

The first valid beat after reset takes P of both polarizations as the
reference and starts a count of valid beats. Every 64th valid beat after it
closes an interval. At the close, in beat c,

    E = wrap16(PX - RX) + wrap16(PY - RY)

where RX, RY are the references and wrap16 reads a 16-bit difference as
two's complement. The references are then set to PX, PY. When CONTROL.LOOP
held in cycle c + 28 is 1, the frequency word held from cycle c + 31 is

    f = clamp(f' - ((E << 8) >> G), -2^21, 2^21 - 1)

with f' the word held in cycle c + 30 and G = LOOP_GAIN held in cycle
c + 28. A write of FREQUENCY that takes effect in the same cycle wins, and the
loop's update is lost. When LOOP is 0 nothing changes f except a write.

Rotation
~~~~~~~~

Beat c's oscillator output is rotated by the angle 2 pi a / 64 with

    a = (P + 16 K - 8) mod 64

of its own polarization, P and K as used by beat c. With the fine index
r = a mod 16 and the coarse quadrant q = a >> 4, each symbol (X, Y) becomes

    I1 = sat((X C[r] - Y S[r] + 128) >> 8),
    Q1 = sat((X S[r] + Y C[r] + 128) >> 8)

which is then multiplied by j^q. The result is the rotated symbol. When
ENABLE is 0 for the beat, a is 0. Saturation to -127..127 before every
quarter turn keeps the later quarter turns exact.

The frame tracker takes hard decisions of the rotated symbols. The output is
the rotated symbol multiplied by j^F, with F the lookahead fix of its
polarization (below). The output of a beat with ENABLE 0 has F = 0 and a
zero sideband, so a disabled block passes each symbol through unchanged, with
-128 on either axis given as -127.

Frame tracker
-------------

Hard decisions and soft values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracker reads each rotated symbol of beat c with A = LEVEL held in cycle
c + 32. For each coordinate x, the sign bit's soft value is x and the
amplitude bit's soft value is 2A - |x|. A bit decides to 1 when its soft
value is negative, so the hard decisions are sI = (I < 0), aI = (|I| > 2A),
and likewise for Q.

The tracker counts positions in valid beats, so a gap of invalid beats is
invisible to it except in time. A position whose symbols include one taken
before the end of the last reset is never tested.

Header patterns
~~~~~~~~~~~~~~~

The alignment word 0x4333BB8682D831EA (data frames) or its complement (fill
frames) fills frame symbols 0..15. Polarization X carries its even symbols
and Y its odd ones, 32 bits each. For each polarization there are eight
patterns (r, tau): the word's half of type tau (data or fill), with every
symbol given r quarter turns (r = 0..3). Any two patterns of one polarization
are at least 14 bits apart.

A header position is a frame symbol 0 in slot 0 or slot 2 of a valid beat.
At a position, polarization p matches pattern (r, tau) when the Hamming
distance d between its 32 hard decisions and the pattern is at most T
(HEADER_CONFIG.THRESHOLD, at most 6). At most one pattern can match. We say:

* the header is found when at least one polarization matches,
* the polarizations agree when both match with the same tau,
* polarization p has slipped by r_p when they agree, r_p is not 0 and its
  distance is at most T_slip (HEADER_CONFIG.SLIP_THRESHOLD, at most 4).

Control word
~~~~~~~~~~~~

Frame symbols 16..23 hold the first copy of the control word and symbols
24..31 the second. Each symbol is first turned back by its polarization's
rotation (multiplied by j^-r_p, r_p the rotation of its matched pattern, 0
when it did not match), and its four soft values are taken as above. Bit j
of a copy is soft value j mod 4 of frame symbol 16 + j/4 (first copy) or
24 + j/4 (second copy). The combined word takes the sum of the two copies'
soft values bit by bit and decides each bit to 1 when the sum is negative.

The word is the first valid one of the combined word, the first copy and the
second copy, in this order, each copy decided alone. A word is valid when its
CRC-16 passes and CURRENT, NEXT and REQUEST are all 8 or less, with the CRC
and the fields of the codec's control word (``doc/interface.rst``).

Timing of a decision
~~~~~~~~~~~~~~~~~~~~

A position is decided with its last beat, the beat of frame symbol 31
(beat h + 7 for a header starting in slot 0 of beat h, h + 8 for slot 2,
counted in valid beats). With c_last the cycle of that beat, the decision is
made in cycle d = c_last + 40. The decision follows every decision made
before it and uses the settings (T, T_slip, HUNT, CORRECT) held in cycle
d - 2. The corrections K and the STATUS fields show the decision from cycle d
on. Counter increments and events of the decision fall in cycle d - 1 (see
`Counters`_).

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Behaviour
   * - HUNT (0)
     - With CONTROL.HUNT 1, every position is tested. A position is a
       candidate when the polarizations agree and the control word read
       under their rotations is valid. A candidate moves the tracker to
       PROVISIONAL, and its rotations become provisional corrections
       (K_p += -r_p for both polarizations) from its first symbol on. Its
       control word is accepted. When positions at both slot offsets end
       in the same beat and both are candidates, the earlier one (slot 2)
       is taken.
   * - PROVISIONAL (1)
     - Only the expected position (below) is tested. It confirms when both
       polarizations match rotation 0 with the same tau. A confirmation
       enters LOCKED. Otherwise the tracker returns to HUNT and tests
       positions again from the next decision on. The corrections stay.
   * - LOCKED (2)
     - Only the expected positions are tested, with the rules of
       `Lock`_.

The search in HUNT stops while CONTROL.HUNT is 0. The provisional
corrections of a candidate are always applied. A frame-less stream can make a
candidate (rarely at T = 6) but never enters LOCKED without a second header
at the first one's length.

Rate state and the expected position
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracker keeps a rate state (CURRENT, NEXT, COUNTDOWN) from the last
accepted control word, reset to (8, 8, 0). The expected rate of the next
frame is NEXT when COUNTDOWN is 0 and CURRENT otherwise. A frame without an
accepted word advances the state on its own: COUNTDOWN falls by one when it
is above 0, and otherwise CURRENT takes NEXT.

F(e) = 456 + 16e is the frame length in valid beats at rate e. For a header
at beat h (counted in valid beats) whose word is accepted, the next header is
expected at beat h + F(CURRENT), in the same slot. A word is accepted in
PROVISIONAL and LOCKED when it is valid and its CURRENT equals the expected
rate. Otherwise the frame's length is searched: the positions h + F(0), ...,
h + F(8) are tested in turn, and the next header is the first of them at
which the polarizations agree. The frame's rate is then the e found. When the
word of the header at h is valid and its CURRENT equals that e, it is accepted
as the next header is found. Otherwise the state advances on its own. When none of the nine agrees, the
next header is taken as missed at h + F(e_x), with e_x the expected rate, it
has no control word, and the state advances on its own. Every later header
is counted from there.

Lock
~~~~

In LOCKED, at a known position (the previous word accepted):

* The header is found or missed as defined above. A found header clears the
  count of consecutive misses, and a missed one adds to it.
* Each polarization that has slipped by r_p gets a correction K_p += -r_p
  (modulo 4) from the header's first symbol on, when CONTROL.CORRECT is 1.
  The slip is counted and raises the SLIP event whether or not it is
  corrected.
* Its control word is read under the matched rotations, also when the header
  is missed, and a word that is not accepted at this decision is counted as
  failed. A later acceptance after a search does not take the count back.

At a searched position the header is found when the polarizations agree. A
slip there is corrected only when its control word is also valid, and it is
counted and raises SLIP as at a known position. A
header missed after a search that found nothing counts as a miss.

The fifth consecutive miss loses lock. The tracker enters HUNT, the
corrections K stay as they are, and the rate state is kept until the next
candidate. After the confirming header, the tracker reads its word as any
header in LOCKED. Headers are only counted (found, missed, failed words) in
LOCKED, the confirming header included.

Corrections and the lookahead
-----------------------------

A decision about a header whose first symbol is in beat h acts on the output
of every beat from h on that reaches the fix stage in cycle d or later. Beat
c reaches the fix stage in cycle c + 63. Because K changes from cycle d, the
beats from h with c + 28 < d were rotated with the old K and take the fix,
the later ones already carry the new K. In beat h itself, a header starting
in slot 2 leaves slots 0 and 1 alone.

* A correction K_p += k adds k to the fix F_p of the beats above, modulo 4.
* A candidate, a confirmation, a found header in LOCKED and a header found
  by a search mark beat h with HEADER (and HEADER_SLOT 1 for slot 2), and a
  corrected slip marks it with SLIP_X or SLIP_Y.
* A confirmation sets ACQUIRED and a loss of lock clears it, on every output
  beat from h on that reaches the fix stage in cycle d or later.

Without a gap, d is 47 (slot 0) or 48 (slot 2) cycles after h, so every
header symbol is still before the fix stage. A correction starts at the
header's first symbol as long as c_last - h is at most 23 cycles, which
allows a gap of up to 15 invalid cycles inside a header that starts in slot
2, and up to 16 for slot 0. With a longer gap, the header beats that have
already passed the fix stage leave with the old rotation. The payload after
the header is always corrected.

Output sideband
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ACQUIRED
     - Lock confirmed for this beat, see `Corrections and the lookahead`_
   * - 1
     - HEADER
     - The first symbol of a header found by the tracker is in this beat
   * - 2
     - HEADER_SLOT
     - With HEADER, the header starts in slot 2
   * - 3
     - SLIP_X
     - A corrected slip of X starts with this beat's header
   * - 4
     - SLIP_Y
     - A corrected slip of Y starts with this beat's header

Registers
---------

The register conventions are the codec's (``doc/interface.rst``): 32-bit
registers, address bits 1:0 ignored, SLVERR for an unmapped address, a write
to a read-only register and a refused value, unmapped reads return zero,
strobes honoured per byte and the range check applied after the strobes are
merged, a write without strobes to a writable register answers OKAY and
changes nothing. With cycle t the later of the write's two handshakes, the
write takes effect at the end of cycle t + 1 (the new value is held from
cycle t + 2) and ``s_axil_bvalid`` rises in cycle t + 2. A read accepted in
cycle t answers in cycle t + 2 with every field as held in cycle t + 1. One
write and one read can be outstanding, and each ready stays low from its
handshake until the response has been taken. ``irq`` follows IRQ_STATUS one
cycle later.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 31:0 0x4E594B10
   * - 0x004
     - CONTROL
     - RW
     - 0 ENABLE (1), 1 LOOP (1), 2 HUNT (1), 3 CORRECT (1)
   * - 0x008
     - LEVEL
     - RW
     - 5:0 A (32)
   * - 0x00C
     - WINDOW
     - RW
     - 3:0 W (8), a value above 8 is refused
   * - 0x010
     - LOOP_GAIN
     - RW
     - 3:0 G (4)
   * - 0x014
     - HEADER_CONFIG
     - RW
     - 2:0 THRESHOLD (6), 10:8 SLIP_THRESHOLD (4); THRESHOLD above 6 or
       SLIP_THRESHOLD above 4 refuses the write whole
   * - 0x018
     - FREQUENCY
     - RW
     - 21:0 f, two's complement (0); reads sign-extend it to 32 bits, writes
       take bits 21:0
   * - 0x01C
     - STATUS
     - RO
     - 1:0 STATE, 6:4 MISSES (consecutive misses, 0..4), 9:8 QUADRANT_X,
       11:10 QUADRANT_Y (K of each polarization), 15:12 RATE (CURRENT of the
       rate state)
   * - 0x020
     - PHASE
     - RO
     - 15:0 P of X, 31:16 P of Y
   * - 0x024
     - IRQ_STATUS
     - W1C
     - sticky events (0)
   * - 0x028
     - IRQ_ENABLE
     - RW
     - event enables (0)
   * - 0x02C
     - COUNTER_CONTROL
     - WO
     - 0 SNAPSHOT, 1 CLEAR
   * - 0x100..0x11C
     - counters
     - RO
     - snapshot values

Unused bits read as zero and ignore writes. The settings act on the beats as
stated in `Processing`_, each at its own cycle, so a write in traffic changes
the processing from a known beat on. A write of FREQUENCY sets the word that
the oscillator and the loop use from cycle t + 2. The software header is
``sw/nyk_cpr_regs.h``.

Events and interrupt
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - ACQUIRED (a confirmation)
   * - 1
     - LOCK_LOST
   * - 2
     - SLIP (a slip decided in either polarization)
   * - 3
     - HEADER_MISSED (a header missed in LOCKED)

An event of a decision in cycle d sets its IRQ_STATUS bit, which is held from
cycle d. Writing 1 clears a bit. When an event and a clear of the same bit
take effect at the end of the same cycle, the bit stays set.

Counters
~~~~~~~~

Every counter is 32 bits, saturates at 0xFFFFFFFF and follows the codec's
snapshot and clear rules: reads return the snapshot taken by
COUNTER_CONTROL.SNAPSHOT, CLEAR zeroes the live counters, SNAPSHOT with CLEAR
takes the value before the clear, an increment in the cycle of a snapshot is
not in it, and an increment in the cycle of a clear is kept. The increments
of a decision in cycle d fall in cycle d - 1, so the live counter includes
them from cycle d.

.. list-table::
   :header-rows: 1

   * - Address
     - Counter
   * - 0x100
     - CANDIDATES (HUNT to PROVISIONAL)
   * - 0x104
     - ACQUISITIONS (PROVISIONAL to LOCKED)
   * - 0x108
     - HEADERS_FOUND (in LOCKED)
   * - 0x10C
     - HEADERS_MISSED (in LOCKED)
   * - 0x110
     - CONTROL_WORDS_FAILED (headers in LOCKED whose word was not accepted
       at their own decision, missed headers included)
   * - 0x114
     - SLIPS_X
   * - 0x118
     - SLIPS_Y
   * - 0x11C
     - LOCKS_LOST

Reset
-----

A reset covers the whole block. While ``rst`` is high, ``s_sym`` is ignored
and ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low.
``m_sym_valid``, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low in
every cycle in which ``rst`` is high. Reset empties the pipeline (the beats
in flight are lost, and the output is invalid for 64 cycles after ``rst``
falls), sets every register to its reset value, clears theta, P, K, the
references, the frequency loop's count, the window history and the tracker
(HUNT, rate state (8, 8, 0), no misses). The first cycle after ``rst`` falls
may carry a beat and an AXI4-Lite transfer.
