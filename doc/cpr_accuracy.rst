Carrier-phase recovery accuracy
===============================

The carrier-phase recovery is held to five figures at 200 kHz combined
linewidth (1.67e-4 of the 1.2 GBd symbol rate):

* its floating-point algorithm needs at most 1.0 dB more Es/N0 than
  known-phase detection for a pre-FEC BER of 2e-2, with a residual frequency
  offset of up to +-5 MHz,
* the bit-exact model needs at most 0.2 dB more than the floating-point one,
* no false correction in 10^5 frames at Es/N0 = 10 dB,
* no acquisition of a frame-less stream at T = 6, over a run longer than
  the mean interval between two candidates,
* frequency capture at Es/N0 = 17 dB and LEVEL 24: +-5 MHz from reset and a
  1 MHz step settled within 20,000 cycles, without an uncorrected slip (see
  `Frequency capture`_ for the definition of settled).

The first four are runs of the models. ``make accuracy`` runs
``model/cpr_accuracy.py`` after the codec's accuracy scripts. It prints
each figure with its target and PASS or FAIL and exits non-zero when one
fails. The full run took 18 minutes on a loaded machine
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
   * - (e) Frequency capture at 17 dB, worst 6,000-cycle mean of the
       frequency word from 20,000 cycles after reset or a 1 MHz step
     - 186.5 kHz after reset, 218.5 kHz after the step, 500 runs; the
       first frame lost with no slip mark in 6 runs
     - within 300 kHz of the offset, no uncorrected slip
     - FAIL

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

Frequency capture
~~~~~~~~~~~~~~~~~

We measure the capture on the RTL. ``make accuracy-cpr-freq`` runs
``dv/cpr/freq_capture.py``, which writes cases of the carrier-phase recovery
bench into the build folder and runs each through ``run_cpr.py``. There are
500 runs, and each has its own seed. Every run has:

* Es/N0 17 dB and 200 kHz combined linewidth (Wiener phase noise, the same
  on both polarizations)
* an input amplitude of 24 and LEVEL written to 24
* data and fill frames at rate 8
* +5 MHz from reset stepping to +4 MHz, or -5 MHz stepping to -4 MHz, in
  250 runs each, with the step 32,000 cycles after reset
* a read of FREQUENCY every 100 cycles, judged up to 32,000 cycles after
  reset or the step

Each run must pass its simulation, the bit-exact comparison with the model
of every output beat, sideband and register access, and the bench's targets.
Every frame from acquisition on must be right, except the frame before each
header that carries a slip mark. A wrong frame is counted as a miss of the
target, and the run is still measured. Acquisition may come up to eight
headers late here, and its header is reported, because acquisition is a
target of its own.

Settled means that, from 20,000 cycles after reset or the step on, the mean
of the frequency word over every sliding window of 60 consecutive reads
(6,000 cycles) is within 300 kHz of the offset. The window is that long
because at 200 kHz the channel's own mean frequency over a short window is
often far from the nominal offset. The script measures this wander from the
bench's phase trace, over the same windows as the reads.

.. list-table::
   :header-rows: 1

   * - Worst per run, 20,000 to 32,000 cycles after
     - After reset (500 runs)
     - After the step (500 runs)
   * - Mean of 60 reads off the offset (target)
     - 8.8 to 186.5 kHz, median 70.3
     - 13.8 to 218.5 kHz, median 67.5
   * - Mean of 20 reads (2,000 cycles) off the offset
     - 36.8 to 295.6 kHz, median 134.0
     - 54.2 to 366.7 kHz, median 133.7, beyond 300 kHz in 2 runs
   * - Single read off the offset
     - 111.1 to 413.2 kHz, median 239.3, beyond 300 kHz in 70 runs
     - 133.6 to 461.5 kHz, median 234.3, beyond 300 kHz in 54 runs
   * - The channel's mean frequency over 6,000 cycles, off the offset
     - 20.6 to 213.9 kHz, median 92.5
     - 28.4 to 231.7 kHz, median 88.8
   * - The channel's mean frequency over 2,000 cycles, off the offset
     - 102.8 to 386.2 kHz, median 212.6
     - 101.9 to 459.5 kHz, median 216.1

The frequency word met the settled target in every run. Every 6,000-cycle
mean was within 300 kHz for windows starting 1,804 cycles after reset or
later, and from 398 cycles after the step.

The slip clause was missed in 6 runs. All 500 runs had their first valid
control word in the first frame. The phase was right at the first header in
28 runs, at the second in 134, at the third in 321, at the fourth in 13 and
at the fifth in 4. In 6 of the 28 runs that acquired at the first header,
the first frame was lost with no slip mark. We compared the quadrant of the
output with the sent symbols through those six frames. While the frequency
loop was still pulling in, the phase of one or both polarizations fell
behind by four quarter turns in the sense of the offset, a whole turn (two
in one polarization of one run). A whole turn leaves the quadrant right, so
the second header had nothing to correct. Every other frame from
acquisition on was right, except the frames before the 35 headers that
carried slip marks. The late acquisitions and the lost first frames are
listed in the README's known issues.

The run took 731 seconds on 8 cores.

A single read is not a settled value at this linewidth. Firmware that
reports the offset should average the word over 6,000 cycles or longer.

The top-level cases ``cpr_freq_plus5`` and ``cpr_freq_minus5_step`` in
``make test`` run the same offsets at 100 kHz, with an input amplitude and
LEVEL of 32, on one seed each. They check single reads within 300 kHz from
20,000 cycles on and acquisition within one header of the first, and leave
the first frame unjudged. They are regression checks of the loop and do not
measure this figure.

Joint-polarization phase search
-------------------------------

The laser's phase noise is common to both polarizations, so we compared the
present search, in which each polarization's search sees only its own 34
symbols, with a joint search in the floating-point model
(``search="joint"``). The joint search shifts Y's window sums by Y's tracked
offset from X, adds them to X's and takes one common estimate from the 68
symbols. The offset loop follows the difference of the per-polarization
estimates in every beat with gain 2^-6. The unwrap follows the common
estimate, Y's P adds the rounded offset, and the tracker and its
corrections stay per polarization. The offset is applied as a shift of Y's
test-phase index. Applying it in the oscillator was not modelled.

``make accuracy-cpr-search`` runs ``model/cpr_search.py`` with seed 1 and
took about 10 minutes with four worker processes on a loaded machine. Both
searches run on the same streams. The penalty is found as for (a), at the
same points, on 48 streams of 40,000 beats a point. We ran the penalty part
again with ``python3 model/cpr_search.py --seed 2 --part p`` to check the
spread.

.. list-table:: Penalty over known-phase detection at BER 2e-2 (dB)
   :header-rows: 1

   * - Offset
     - Per polarization, seed 1
     - Per polarization, seed 2
     - Joint, seed 1
     - Joint, seed 2
   * - -5 MHz
     - 0.98
     - 0.98
     - 0.48
     - 0.49
   * - 0
     - 0.95
     - 0.97
     - 0.45
     - 0.45
   * - +5 MHz
     - 1.00
     - 0.98
     - 0.46
     - 0.46

The two seeds agree within 0.02 dB. The present search misses the 1.0 dB
target or meets it with no margin, as in (a), and the joint search meets it
with about 0.5 dB to spare at every offset. Without the slip bursts the
crossing falls from 12.99 to 13.00 dB to 12.83 to 12.84 dB, so the joint
search also more than halves the penalty of the estimate's own phase error
(0.12 to 0.13 dB against 0.28 to 0.29 dB).

A slip is counted where the majority quadrant of the unwrap's output
against the sent symbols, taken over blocks of 32 beats, changes from one
block to the next, in each polarization from beat 4,000 on. At 13.5 dB each
point gives 3.46 million polarization beats.

.. list-table:: Slips at 13.5 dB in 3.46 million polarization beats
   :header-rows: 1

   * - Offset
     - Per polarization, seed 1
     - Per polarization, seed 2
     - Joint, seed 1
     - Joint, seed 2
   * - -5 MHz
     - 103
     - 118
     - 8
     - 2
   * - 0
     - 100
     - 110
     - 0
     - 4
   * - +5 MHz
     - 125
     - 108
     - 0
     - 0

The present search slips about once in 30,000 polarization beats, and its
slips are almost never in both polarizations at once. The joint search
slips about 50 times less often. Its 14 slips were 7 common slips, each in
both polarizations at once (one pair fell into adjacent blocks), which the
next header corrects in both.

.. list-table:: Offset loop following a step in Y alone (beats to 90 % of the step)
   :header-rows: 1

   * - Gain
     - 10 degrees, 13.5 dB
     - 30 degrees, 13.5 dB
     - 30 degrees, 20 dB
     - Offset jitter at 13.5 dB (1/64 turn rms)
   * - 2^-5
     - 100
     - 81
     - 77
     - 0.29
   * - 2^-6
     - 177
     - 153
     - 150
     - 0.20
   * - 2^-8
     - 597
     - 605
     - 611
     - 0.10

The loop behaves as a first-order loop, reaching 90 % of a step in about
2^G ln 10 beats (147 at 2^-6) whatever the step's size. Each figure is the
mean trace of 8 streams at 200 kHz. The penalty runs used 2^-6.

Phase steps show what the joint search costs. At 16 dB, 16 streams a case
and the step at beat 10,000, the BER over the 300 beats after the step was
as follows (X / Y). Before the step and 2,000 beats after it both searches
stay at 0.0033 to 0.0040.

.. list-table:: BER in the 300 beats after a phase step at 16 dB (X / Y)
   :header-rows: 1

   * - Step (degrees)
     - Per polarization
     - Joint
   * - Y +30
     - 0.0037 / 0.0041
     - 0.0100 / 0.0158
   * - X +15, Y -15
     - 0.0039 / 0.0039
     - 0.0111 / 0.0134
   * - X +25, Y -25
     - 0.0038 / 0.0048
     - 0.1371 / 0.2279
   * - X +50, Y +50
     - 0.3740 / 0.3743
     - 0.4054 / 0.4040

A step in one polarization now disturbs both until the offset loop
follows it. A change of the difference between the polarizations by more
than 1/8 turn leaves Y a quarter turn out until the next header, where the
present search follows each step alone. An equal step beyond 1/8 turn is a
common slip for both searches. These are CPR-07 and CPR-08 of the design
review.

We recommend the joint search. It halves the penalty to 0.45 to 0.49 dB,
which meets (a) with margin at every offset, because it slips about 50
times less often and estimates the phase from twice the symbols. The price
is the offset loop, one shifted add of the two polarizations' sums before
the argmin, and the transients above, which matter only for steps of the
difference between the polarizations. The latency of 64 cycles has no
spare cycle, so the add must fit within the phase search's 21 cycles.
Because the joint search met the target, we did not try a slip-resistant
unwrap or a longer window.

Not run
-------

* 10^5 frames through the bit-exact model (see `False corrections`_).
* Level errors, frequency steps and phase steps in the penalty runs, which
  cover the static offsets of +-5 MHz and 0 only.
* Frequency capture at any Es/N0 other than 17 dB, at any linewidth other
  than 200 kHz, at any LEVEL other than 24, at offsets between -5 and
  +5 MHz, with steps away from zero or with gaps in the input.
* Rates other than 8, and gaps in the input, in the accuracy runs. Both are
  covered for correctness by the model tests.
* The joint search in the bit-exact model, with invalid beats or with writes
  of W in traffic. The floating-point model takes every beat valid and a
  constant W.
