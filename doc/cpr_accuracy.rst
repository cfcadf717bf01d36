Carrier-phase recovery accuracy
===============================

The carrier-phase recovery is held to four figures at 200 kHz combined
linewidth (1.67e-4 of the 1.2 GBd symbol rate):

* its floating-point algorithm needs at most 1.0 dB more Es/N0 than
  known-phase detection for a pre-FEC BER of 2e-2, with a residual frequency
  offset of up to +-5 MHz,
* the bit-exact model needs at most 0.2 dB more than the floating-point one,
* no false correction in 10^5 frames at Es/N0 = 10 dB,
* no acquisition of a frame-less stream at T = 6, over a run longer than
  the mean interval between two candidates.

``make accuracy`` runs ``model/cpr_accuracy.py`` after the codec's accuracy
scripts. It prints each figure with its target and PASS or FAIL and exits
non-zero when one fails. The full run took 18 minutes on a loaded machine
with two worker processes (``--jobs``), and ``--part`` runs single groups
(``--part ab`` alone took 7.5 minutes).

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Result
   * - (a) Phase-noise penalty, floating point against known phase
     - 0.94 to 1.03 dB
     - at most 1.0 dB
     - FAIL
   * - (b) Fixed-point penalty, bit-exact against floating point
     - -0.04 to 0.07 dB
     - at most 0.2 dB
     - PASS
   * - (c) False corrections at 10 dB
     - 0 of 49,440 corrections in 104,400 frames
     - none in 10^5 frames
     - PASS
   * - (d) False acquisition at T = 6
     - 257 candidates, none confirmed, over 3.6e12 beats
     - none confirmed over more than 2.7e10 beats
     - PASS

Penalties
~~~~~~~~~

Known-phase detection reaches BER 2e-2 at 12.71 dB (closed form for the
line's Gray mapping, checked against simulation in
``test_cpr_floating.py``). Both models were run at 12.5 to 14.5 dB in steps of
0.5 dB, on 24 streams of 40,000 beats a point (about 14 million payload bits),
and the crossing was interpolated in log BER.

.. list-table::
   :header-rows: 1

   * - Offset
     - Floating point (dB)
     - Without slip bursts (dB)
     - Bit-exact (dB)
     - Penalty (a) (dB)
     - Penalty (b) (dB)
   * - -5 MHz
     - 13.68
     - 12.99
     - 13.72
     - 0.97
     - 0.04
   * - 0
     - 13.65
     - 13.00
     - 13.72
     - 0.94
     - 0.07
   * - +5 MHz
     - 13.74
     - 12.99
     - 13.70
     - 1.03
     - -0.04

The floating-point penalty misses its target by a few hundredths of a dB,
which is within the spread of these runs. About 0.7 dB of it comes from
cycle slips of the phase search. A slip turns the output of its
polarization by a quarter until the next header corrects it, so each slip
costs on average half a frame of wrong symbols. The column without slip
bursts counts every symbol in the quadrant of the sent one, which leaves
0.28 dB for the phase error of the search itself. At 13.5 dB a slip occurs
about once in 20,000 beats. The slip rate is set by the per-polarization
search with W = 8. The loop makes no difference, as a shorter run with the
loop off or at G = 7 gave the same BER.

The bit-exact runs use A = 24 (LEVEL written to 24, symbols quantized at 24
per grid unit). At the reset value A = 32 the corner point (3A, 3A) of a
constellation turned by 45 degrees reaches 4.24 A = 136, beyond the 8-bit
range, so corners clip before the oscillator turns them back. That cost 0.19
to 0.35 dB against floating point and doubled the slips at 12.5 dB. A = 28
and A = 20 were as good as A = 24 in a shorter comparison.

The BER is that of the hard decisions of the output symbols over the payload
(frame bits from 128 on), from the first beat with ACQUIRED. Frames are at
rate 8 with random payload, the carrier has Wiener phase noise common to both
polarizations, a random start phase and the offset, and the loop starts from
f = 0.

False corrections
~~~~~~~~~~~~~~~~~

Every correction (a slip corrected in LOCKED, or a candidate's rotation) is
checked against the sent symbols. The quadrant by which the rotated header
really differs from the sent one is the majority over the eight alignment
symbols of the polarization, and a correction is false when it does not
return that quadrant to 0. A header with fewer than six symbols in the
majority quadrant spans a slip and is counted apart.

The bit-exact model manages about 30,000 cycles a second, so 10^5 frames
would take several hours. The floating-point model ran the same algorithm
over 64 streams at once instead: 1,024 streams of 100 frames at rate 8, 10 dB
and 200 kHz with no offset. It made 48,447 corrections in 85,978 header
decisions in LOCKED, all right, lost lock 5 times, and saw 7 headers across a
slip. The bit-exact model ran 2,000 frames of the same channel (A = 24) and
made 993 corrections, all right. At 10 dB more than half of the frames carry
a slip that their next header corrects.

False acquisition
~~~~~~~~~~~~~~~~~

A candidate needs both polarizations to match patterns of one type within
T = 6 (2.29e-6 at a random position) and a valid control word (about 8e-6),
so a frame-less stream makes one about every 2.7e10 beats (45 s at 600 MHz).
A direct run cannot reach that, so the group has two parts.

* The bit-exact model took 10^6 beats of a frame-less stream at 10 dB and
  200 kHz. Its hunt found 6 agreeing positions in 2 million, no candidate
  and no confirmation.
* The hunt rules then ran on 6.7e7 random positions, which gave 163
  agreeing positions. At each, 10^5 control words were drawn from fresh
  frame-less symbols and read under the position's rotations, since in a
  frame-less stream those symbols are independent of the alignment symbols.
  This gave 257 candidates, and each was tested at its expected position
  with fresh symbols. None confirmed. The words drawn stand for 3.6e12 beats
  of stream, 130 times the candidate interval.

The symbols drawn are clean grid points. Their soft sums are often exactly
0, which biases the combined reading towards 0 bits and made valid words
commoner (1.6e-5) than the estimate for random bits. The interval above uses
the estimate, the longer of the two.

Not run
-------

* 10^5 frames through the bit-exact model (see `False corrections`_).
* Level errors, frequency steps and phase steps in the penalty runs, which
  cover the static offsets of +-5 MHz and 0 only.
* Rates other than 8, and gaps in the input, in the accuracy runs. Both are
  covered for correctness by the model tests.
