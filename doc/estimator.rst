Estimator
=========

The estimator (``nyk_est``) measures Es/N0 once per received frame from the
magnitudes of the LLRs at the ``s_llr`` port and turns each estimate into our
rate request. This note binds the RTL bit for bit. The reference model is
``nyk.estimator``, and the constant tables come from ``model/gen_est_table.py``.

Method
------

The amplitude bits of 16QAM (b1 and b3) carry max-log LLRs proportional to
2 - \|y\| on each axis, so their mean magnitude grows with the demapper gain
and with Es/N0 alike. Their shape, the normalized variance, depends on Es/N0
alone while nothing clips, but it moves slowly: at 6 dB a 2/3 frame fixes
Es/N0 from the shape only to about 0.37 dB rms. The mean of one frame, on the
other hand, is good to about 0.05 dB once the gain is known.

We therefore split the work by time scale:

* a scale tracker learns the demapper scale slowly, from the shape of many
  frames,
* every frame then gives its own Es/N0 from its own mean and the tracked
  scale, through a two-input correction table that also handles clipping at
  15 and the rounding of the 5-bit LLRs.

The tracker compares each frame's measured log variance with the value the
table expects at that frame's estimate and the tracked scale, and moves the
scale against the difference. Near the target it is an exponential average
with weight 1/32.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - Clock and synchronous active-high reset
   * - ``s_llr_data``
     - in
     - 80
     - LLR of lane i at bits 5i+4..5i, as it arrives at the block's port
   * - ``s_llr_valid``
     - in
     - 1
     - Beat valid
   * - ``frame_end``
     - in
     - 1
     - One-cycle pulse from ``nyk_sync`` at the close of every frame, data or
       fill, while locked
   * - ``rx_locked``
     - in
     - 1
     - Receiver locked
   * - ``cfg_lane_class``
     - in
     - 16
     - EST_CONFIG.LANE_CLASS, lane i in class 1 when bit i is set
   * - ``cfg_threshold``
     - in
     - 128
     - Committed THRESHOLD[e] at bits 16e+15..16e
   * - ``cfg_hysteresis``
     - in
     - 16
     - Committed HYSTERESIS
   * - ``our_request``
     - out
     - 4
     - Recommended rate c
   * - ``estimate``
     - out
     - 16
     - ESTIMATE.ES_N0, signed, 1/256 dB
   * - ``estimate_valid``
     - out
     - 1
     - ESTIMATE.VALID

The unit has the parameter ``LIFT`` like every unit. It only sets the minimum
class count below.

The first cycle in which ``estimate`` shows a new estimate is the update
cycle of that estimate. It is marked inside the unit by ``update_reg``, which
the bound checker and the unit testbench read, so that a repeated value is
still seen as a new estimate.

Histogram
---------

Every cycle with ``s_llr_valid`` high, each of the 16 lanes adds one count
to bin (class, magnitude). The class of lane i is bit i of
``cfg_lane_class``. The magnitude of the 5-bit two's complement value v is
\|v\|, and -16 counts as 15, so there are 16 magnitudes and 32 bins. Signs
are never used, so scrambling does not matter.

A window is the set of valid beats between two honoured ``frame_end``
pulses. A pulse is honoured when ``rx_locked`` is high in the same cycle and
no pulse was honoured in the 127 cycles before it. Other pulses are ignored. The
beat of the pulse cycle belongs to the window that the pulse closes, and the
beat of the next cycle to the next window. Header beats are counted like all
others. While ``rx_locked`` is low the bins and the beat counter are held at
zero, so the first window after lock starts with the first beat after
``rx_locked`` rises.

* Bins are 16 bits and wrap.
* A 12-bit beat counter counts the window's valid beats and stops at 4095.
  A window that reached 4095 beats is skipped, so a wrapped bin is never
  used.

On an honoured pulse the 32 bins and the beat count are copied to a
snapshot and the live bins start from zero. Sync closes every frame a fixed
10 cycles after the test beat of the header that decides its length, so
legal traffic brings close pulses at least 328 cycles apart at any Z. The filter guards the
frame sequence below, which needs 69 cycles, against a pulse that breaks
that rule, and the unit bench drives it directly.

Frame processing
----------------

All arithmetic below is exact integer arithmetic on the snapshot. ">>" is an
arithmetic shift right (floor division by a power of two) and clamp(x, a, b)
limits x to a..b.

Moments
~~~~~~~

For each class c = 0, 1, over the bins h_c[k], k = 0..15:

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
     - Bits
   * - n_c
     - sum of h_c[k]
     - 16
   * - S1_c
     - sum of k h_c[k]
     - 20
   * - S2_c
     - sum of k\ :sup:`2` h_c[k]
     - 24
   * - D_c
     - 15 n_c - S1_c
     - 20

The window is skipped when the beat count reached 4095, when n_0 or n_1 is
below 4 LIFT (1,024 at Z = 256), or when any S1_c or D_c is zero (all LLRs
zero or all saturated in a class).

Logarithm
~~~~~~~~~

Lg(v), for an integer 1 <= v < 2\ :sup:`41`, is log2(v) in units of 1/1024
octave as an unsigned 16-bit value:

* p is the position of the leading one of v (0..40),
* f is the 7 bits of v just below the leading one, with zeros below bit 0
  when p < 7, that is f = floor(v 2\ :sup:`7` / 2\ :sup:`p`) - 128,
* Lg(v) = 1024 p + LOG[f].

LOG[f] = round(1024 log2(1 + (f + 0.5)/128)) for f = 0..127, a 10-bit
value. It is the ``log_value`` output of ``nyk_est_table`` and the
``LOG_TABLE`` tuple of ``nyk.est_table``. The first entries are 6, 17, 29,
40 and the last is 1021.

Features
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
     - Meaning
   * - z_c
     - Lg(S1_c) - Lg(D_c)
     - log2 odds of the mean magnitude against 15
   * - a
     - 1 when z_1 <= z_0, else 0
     - amplitude class
   * - V
     - n_a S2_a - S1_a\ :sup:`2` (40 bits, never negative)
     - n\ :sup:`2` times the variance
   * - z
     - z_a
     -
   * - r
     - Lg(V) - 2 Lg(S1_a)
     - log2 normalized variance

The window is skipped when V is zero. The amplitude class is the one with
the lower mean because amplitude-bit LLRs are always smaller on average than
sign-bit LLRs. This makes the estimate independent of which lane the frames
start on: at an odd lane offset the port's lanes swap roles against
EST_CONFIG.LANE_CLASS, and the class with the lower mean is still the right
one.

Tracker state
~~~~~~~~~~~~~

The tracker holds the log2 scale T, signed, in units of 2\ :sup:`-18` octave
(19 bits), and an update count m of 5 bits. Reset sets both to
zero. Lock loss leaves them alone, because the demapper scale does not change
with lock.

Correction table
~~~~~~~~~~~~~~~~

The table is a grid of 11 rows by 79 columns, 869 grid points. Row i stands
for log2 scale -640 + 128 i, and column j for an unscaled log odds of
-2816 + 128 j, both in 1/1024 octave. Each point holds three signed 16-bit
entries:

.. list-table::
   :header-rows: 1

   * - Entry
     - Unit
     - Meaning
   * - SNR
     - 1/256 dB
     - Es/N0 at which the log odds reach the point's value plus its scale
   * - VARIANCE
     - 1/1024 octave
     - Expected r at that Es/N0 and scale
   * - GAIN
     - 1/256
     - Tracker gain, the inverse slope of the expected r against the scale
       along a line of constant z

Point (i, j) has index 79 i + j. ``nyk_est_table`` gives its three entries
for ``cell_index``, and ``nyk.est_table`` holds the same values as
``SNR_TABLE``, ``VARIANCE_TABLE`` and ``GAIN_TABLE``. The generator solves
the exact amplitude-bit LLR distribution of the AWGN channel and the 5-bit
demapper (gain 1.75 times the scale) for each point.

Lookup
~~~~~~

With U = T >> 8 (1/1024 octave) and w = z - U:

* row offset R = clamp(U + 640, 0, 1279), row i = R >> 7, fraction
  rf = R mod 128,
* column offset C' = w + 2816 and C = clamp(C', 0, 9983), column j = C >> 7,
  fraction cf = C mod 128, and the point is outside when C differs from C',
* blend(x, y, f) = x + (((y - x) f + 64) >> 7),
* for X = SNR and VARIANCE, with k = 79 i + j:
  X(w, U) = blend(blend(X[k], X[k+1], cf), blend(X[k+79], X[k+80], cf), rf),
* G = GAIN[k], the lower-left point, without interpolation.

Output and tracker update
~~~~~~~~~~~~~~~~~~~~~~~~~

The frame's estimate is x = SNR(w, U). It is written to ``estimate``, and
``estimate_valid`` is set, even when the point is outside.

Then, unless the point is outside:

* s = min(5, floor(log2(m + 1))), so the weight is 1, 1/2, 1/2, 1/4 (m = 3
  to 6) and so on, and 1/32 from m = 31,
* e = clamp(r - VARIANCE(w, U), -32767, 32767),
* T = clamp(T + ((e G) >> s), -163840, 163840), that is U stays within -640
  to 640,
* m = min(31, m + 1).

An outside point (Es/N0 above about 17 dB, or below about 4 dB) leaves T
and m unchanged, because the table cannot tell the scale there. A skipped
window changes nothing at all. It has no update cycle, and the recommender
does not act.

Timing
------

``estimate`` and ``estimate_valid`` change together in the update cycle, at
most 96 cycles after the honoured ``frame_end`` pulse. ``our_request``
changes in the same cycle or the next. The frame processing may hold at most
one 16 by 16 multiply per stage, with no add wider than about 32 bits after
it, and the moments, the five logarithms and the four grid points can be
taken in turn, since a window lasts at least 456 cycles.

``estimate_valid`` is low after reset and goes high with the first
estimate. In every cycle in which ``rx_locked`` is low it is cleared, and c
is set to 8. An estimate whose update cycle falls in such a cycle is still
written to ``estimate`` and still updates the tracker, but it sets neither
``estimate_valid`` nor c. ``estimate`` keeps its last value.

Recommender
-----------

The recommender keeps the recommendation c, which is ``our_request``. After
each estimate x it takes, for e = 0..7, the threshold t(e) = THRESHOLD[e] +
(e < c ? HYSTERESIS : 0) and sets c to the smallest e with x >= t(e), or 8
if there is none. THRESHOLD[e] and x are signed 16-bit values, HYSTERESIS is
unsigned, and the sums are formed in 18 bits, so nothing wraps. A skipped
window leaves c alone. Since c is 8 while out of lock, the first estimate
after lock compares against every threshold plus the hysteresis.

Reset
-----

Reset clears the bins, the snapshot, the beat counter, T and m, sets
``estimate`` to zero, ``estimate_valid`` low and c to 8. Beats and pulses
in reset cycles are ignored. A frame still being processed when reset comes
is dropped, with no update and no change of T.

The recommender uses the committed thresholds and hysteresis of the update
cycle, and a beat is counted in a cycle where both ``s_llr_valid`` and
``rx_locked`` are high.

Frame processing in the RTL
---------------------------

The snapshot is taken 4 cycles after the honoured pulse, and the frame
processing (``nyk_est_frame``) then runs a fixed sequence of 64 steps, one a
cycle. Every step holds at most one add, subtract or compare per value, of
27 bits at most. The only product formed within a step is the 4-bit row
times the 79 columns of the table. The sequence has three parts:

* The 16 levels are read from 15 down to 0, two classes at a time, into
  three running sums that each lag the one before by a step: the count
  T_k of levels k and above, W_k = T_15 + ... + T_k, and the sum of W_15 to
  W_1. Then n = T_0, S1 = W_1, and the last sum is (S2 + S1)/2.
* n_a S2_a, S1_a\ :sup:`2`, the blends and e G come from a sequential
  radix-4 Booth multiplier (``nyk_est_multiply``), one digit and one add a
  cycle. V is then subtracted in two 20-bit halves.
* The four grid points are read from the one table in turn, both rows are
  blended at once and the row blend follows.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles after the honoured pulse
   * - Snapshot
     - 4
   * - Update cycle (``estimate`` written)
     - 55
   * - ``our_request`` moved
     - 56
   * - Tracker written, frame processing done
     - 69

The tracker is therefore written long before the next honoured pulse, which
comes at least 128 cycles later.

Default thresholds
------------------

The reset values of THRESHOLD[e] should follow the decoder's FER 1e-2 points
(10.94 dB at e = 8, 12.17 dB at e = 2 and 13.00 dB at e = 0, from the
decoder accuracy note), interpolated linearly in code rate 24/(28 + e), plus
a margin of 0.5 dB. The margin covers the 0.3 dB estimator target, which no
frame of the runs below exceeded from 7 to 14 dB, and about 0.2 dB for the
frame error rate to fall well below 1e-2.

.. list-table::
   :header-rows: 1

   * - e
     - Rate
     - FER 1e-2 point (dB)
     - THRESHOLD (dB)
     - Register value
   * - 0
     - 24/28
     - 13.00
     - 13.50
     - 0x0D80
   * - 1
     - 24/29
     - 12.57
     - 13.07
     - 0x0D12
   * - 2
     - 24/30
     - 12.17
     - 12.67
     - 0x0CAC
   * - 3
     - 24/31
     - 11.93
     - 12.43
     - 0x0C6F
   * - 4
     - 24/32
     - 11.71
     - 12.21
     - 0x0C35
   * - 5
     - 24/33
     - 11.50
     - 12.00
     - 0x0C00
   * - 6
     - 24/34
     - 11.30
     - 11.80
     - 0x0BCD
   * - 7
     - 24/35
     - 11.12
     - 11.62
     - 0x0B9E

Accuracy
--------

We measured the model with real frames (random information, encoded,
scrambled, header included) at rate 2/3, so a frame has 4,672 amplitude-bit
LLRs. Each point starts from reset, and its first 64 frames are not scored.

.. code-block:: text

    python3 model/est_accuracy.py --snr 6:16:1 --scales 0.7,0.85,1.0,1.2,1.4 \
        --frames 200 --settle 64

.. list-table:: One-frame error over scales 0.7, 0.85, 1.0, 1.2 and 1.4, 200 frames each
   :header-rows: 1

   * - Es/N0 (dB)
     - Bias range (dB)
     - Largest rms (dB)
     - Largest error (dB)
   * - 6
     - -0.01 to 0.01
     - 0.09
     - 0.21
   * - 7
     - -0.03 to 0.03
     - 0.08
     - 0.25
   * - 8
     - 0.00 to 0.04
     - 0.07
     - 0.21
   * - 9
     - -0.01 to 0.05
     - 0.06
     - 0.16
   * - 10
     - -0.03 to 0.01
     - 0.06
     - 0.18
   * - 11
     - -0.03 to 0.03
     - 0.06
     - 0.20
   * - 12
     - -0.01 to 0.01
     - 0.06
     - 0.16
   * - 13
     - -0.01 to 0.01
     - 0.06
     - 0.17
   * - 14
     - 0.00 to 0.02
     - 0.07
     - 0.18
   * - 15
     - 0.00 to 0.03
     - 0.08
     - 0.24
   * - 16
     - -0.01 to 0.02
     - 0.09
     - 0.24

None of the 11,000 frames of this run was beyond 0.3 dB. With 200 frames a
point it shows the bias and the rms, but it cannot bound the rate of single
frames beyond 0.3 dB below 1.5e-2 (3/200) at any point.

The one-frame target is missed at the top of the range with a high
demapper scale, and barely at 6 dB with scale 0.7. A run of the same model
with 20,000 frames at each of 32 points on the edges of the range
(``make accuracy-est-frames``, the decoder accuracy note, section Estimator
from one frame) found these frames beyond 0.3 dB:

.. list-table:: Points with frames beyond 0.3 dB, 20,000 frames each
   :header-rows: 1

   * - Es/N0 (dB)
     - Scale
     - Beyond 0.3 dB
     - Rate
     - Worst error (dB)
   * - 16
     - 1.4
     - 68
     - 3.4e-3
     - 0.445
   * - 16
     - 1.2
     - 7
     - 3.5e-4
     - 0.340
   * - 15
     - 1.4
     - 2
     - 1.0e-4
     - 0.363
   * - 6
     - 0.7
     - 1
     - 5.0e-5
     - 0.305

No frame at the other 28 points was beyond 0.3 dB. The error is mostly the
noise of the frame's own mean, and the mean error is within 0.04 dB at
every point. At 16 dB and scale 1.4, 96% of the amplitude LLRs clip, and the
mean then fixes Es/N0 to only about 0.09 dB rms even with the scale known.
The measured spread there is 0.10 dB, which puts a few frames in 1,000
beyond 0.3 dB.

Settling was measured with ``python3 model/est_accuracy.py --settling``
(60 runs from reset at each corner). After 16 frames at least 93% of
estimates are within 0.3 dB, and from frame 24 on the fraction is the
settled one (98% to 100% in 60 runs). We take the tracker as settled after
32 frames.

An idle source sends only fill frames. Their information bits run on through
the fill sequence (``interface.rst``), so the symbols change from frame to
frame as they do for data
(``python3 model/est_accuracy.py --fill --snr 6:16:2 --scales 0.7,1.0,1.4
--frames 100``):

.. list-table:: Idle source, bias over scales 0.7, 1.0 and 1.4
   :header-rows: 1

   * - Es/N0 (dB)
     - Bias (dB)
     - Largest error (dB)
   * - 6
     - -0.06 to 0.07
     - 0.21
   * - 8
     - 0.00 to 0.02
     - 0.17
   * - 10
     - -0.01 to 0.05
     - 0.15
   * - 12 to 16
     - -0.02 to 0.02
     - 0.28

None of the 1,800 frames was beyond 0.3 dB, and the unit test at 7, 11 and
15 dB (``estimator_idle_source``) passes.
