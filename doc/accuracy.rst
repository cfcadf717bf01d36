Decoder accuracy
================

The fixed-point decoder must reach a frame error rate of 1e-2 at no more than
0.2 dB above the Es/N0 that the floating-point layered min-sum needs, with the
same schedule and iteration count, at rates 2/3, 4/5 and 6/7 (e = 8, 2 and 0)
and Z = 256. Both decoders are in the model (``nyk.decoder``), and the fixed
one follows the specification's decoding rules bit for bit.

Results
-------

These figures were measured by ``make accuracy`` with the nominal demapper
gain of 1.75.

.. list-table::
   :header-rows: 1

   * - e
     - Rate
     - Fixed point (dB)
     - Floating point (dB)
     - Penalty (dB)
   * - 8
     - 2/3
     - 10.94
     - 10.90
     - 0.04
   * - 2
     - 4/5
     - 12.17
     - 12.15
     - 0.02
   * - 0
     - 6/7
     - 13.00
     - 13.00
     - 0.00

The target is met at all three rates. The waterfall at e = 0 is shallow (FER
2e-2 at 12.75 dB, 1e-2 at 13.0 dB, 4e-3 at 13.25 dB), so with about 20 frame
errors per point near the target its crossings are only good to about 0.1 dB.
The steeper curves at e = 8 and e = 2 pin the crossing to a few hundredths of
a dB.

Channel
-------

Every frame carries random information, is encoded, scrambled and mapped to
16QAM as on the line (I = (1 - 2b0)(1 + 2b1), Q = (1 - 2b2)(1 + 2b3), average
symbol energy 10), and goes through complex AWGN at the stated Es/N0. The
receiver computes max-log LLRs with the true noise variance and descrambles
them.

* The floating-point decoder takes these LLRs as they are.
* The fixed-point decoder takes ``clip(round(NOMINAL_GAIN * scale * lambda),
  -16, 15)`` with scale 1, rounding half up.

Both decoders see the same noise at each point. The floating-point decoder
stops a frame at the first iteration whose hard decisions have a zero
syndrome. The fixed-point decoder uses the block's own early stop. A frame
error is any wrong information bit.

Demapper gain
-------------

``nyk.channel.NOMINAL_GAIN`` is 1.75 integer LLR steps per unit of max-log
LLR. Near the 2/3 threshold (about 11 dB) a noise-free inner point gives
LLRs of about 5, which land near 9 on the 5-bit scale. Near the 6/7 threshold
(about 13 dB) they are about 8 and land at 14, so most LLRs there sit at the
clip level. A lower gain clips less at 6/7 but loses resolution at 2/3.

We compared gains with the scan mode of the same script, 1,000 frames a point
and the same noise for every gain:

.. code-block:: text

    python3 model/accuracy.py --gain-scan --scan-points 8:10.75,2:12.0,0:12.75 \
        --scan-frames 1000 --gains 1.25,1.5,1.75,2.0,2.5

.. list-table:: Frame errors out of 1,000
   :header-rows: 1

   * - e
     - Es/N0 (dB)
     - 1.25
     - 1.5
     - 1.75
     - 2.0
     - 2.5
     - Floating point
   * - 8
     - 10.75
     - 131
     - 98
     - 78
     - 82
     - 110
     - 51
   * - 2
     - 12.00
     - 81
     - 68
     - 71
     - 72
     - 122
     - 61
   * - 0
     - 12.75
     - 25
     - 24
     - 23
     - 31
     - 65
     - 26

Gains from 1.5 to 2.0 are close at every rate, and 1.75 is the best or near
the best at all three, so we took it.

Method
------

``model/accuracy.py`` scans Es/N0 in 0.25 dB steps from a start value until
both decoders have one point above and one at or below FER 1e-2, then bisects
each decoder's bracket down to 0.07 dB or less. A point is 2,000 frames, or
fewer when both decoders have already made 80 frame errors. The crossing is
interpolated linearly in log FER between the highest point above the target
and the next point at or below it (a point without errors counts as half an
error). The full run takes about 10 minutes of CPU on two cores.

Estimator from one frame
------------------------

The estimate of every single frame must be within 0.3 dB of the true Es/N0
over 6 to 16 dB, with a demapper scale of 0.7 to 1.4. The grid run of
``make accuracy`` scores 200 frames at each of 55 points (the estimator note,
section Accuracy). None of its 11,000 frames was beyond 0.3 dB, but a point
with no miss in 200 frames still allows a rate of up to 1.5e-2 (3/200), so
that run gives the bias and the rms and cannot bound the rate of single
frames beyond 0.3 dB.

We therefore ran the same model on 20,000 frames at each of 32 points with
``make accuracy-est-frames`` (``model/est_frames.py``). The points are the
edges of the range (6 and 16 dB at all five scales, and scales 0.7 and 1.4
at every Es/N0 between), the three inner points that came nearest 0.3 dB in
the grid run (7, 8 and 15 dB at scale 1.2) and 11 dB at scale 1.0 in the
middle of the range. Each point is one run of data frames at rate 2/3
(e = 8) from reset, and its first 64 frames are not scored. The error is
taken against the channel's Es/N0, and the spread is its standard
deviation. The 95% upper bound is the one-sided Clopper-Pearson bound on
the rate, 3/n for a point without a miss. A point that could not be
computed, or whose frames gave no estimate, fails the run, and a skipped
window would count as a miss (none occurred).

.. list-table:: One-frame error at e = 8 after 64 settling frames, 20,000 frames a point
   :header-rows: 1

   * - Es/N0 (dB)
     - Scale
     - Frames
     - Beyond 0.3 dB
     - Rate
     - 95% upper bound
     - Worst error (dB)
     - Mean (dB)
     - Spread (dB)
   * - 6
     - 0.70
     - 20,000
     - 1
     - 5.0e-5
     - 2.4e-4
     - 0.305
     - -0.019
     - 0.071
   * - 6
     - 0.85
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.297
     - 0.001
     - 0.071
   * - 6
     - 1.00
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.297
     - 0.038
     - 0.068
   * - 6
     - 1.20
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.270
     - -0.009
     - 0.070
   * - 6
     - 1.40
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.285
     - -0.004
     - 0.069
   * - 7
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.297
     - -0.021
     - 0.065
   * - 7
     - 1.20
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.262
     - 0.033
     - 0.063
   * - 7
     - 1.40
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.285
     - -0.007
     - 0.065
   * - 8
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.258
     - -0.001
     - 0.062
   * - 8
     - 1.20
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.246
     - 0.009
     - 0.062
   * - 8
     - 1.40
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.262
     - -0.000
     - 0.064
   * - 9
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.234
     - -0.018
     - 0.053
   * - 9
     - 1.40
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.254
     - -0.025
     - 0.059
   * - 10
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.211
     - -0.008
     - 0.046
   * - 10
     - 1.40
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.250
     - -0.003
     - 0.056
   * - 11
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.160
     - 0.005
     - 0.041
   * - 11
     - 1.00
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.195
     - -0.006
     - 0.046
   * - 11
     - 1.40
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.262
     - 0.001
     - 0.056
   * - 12
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.184
     - -0.004
     - 0.039
   * - 12
     - 1.40
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.227
     - -0.001
     - 0.056
   * - 13
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.160
     - -0.004
     - 0.038
   * - 13
     - 1.40
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.258
     - 0.003
     - 0.059
   * - 14
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.176
     - -0.000
     - 0.037
   * - 14
     - 1.40
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.281
     - 0.008
     - 0.066
   * - 15
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.164
     - 0.002
     - 0.039
   * - 15
     - 1.20
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.266
     - 0.011
     - 0.065
   * - 15
     - 1.40
     - 20,000
     - 2
     - 1.0e-4
     - 3.2e-4
     - 0.363
     - 0.016
     - 0.077
   * - 16
     - 0.70
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.176
     - 0.001
     - 0.045
   * - 16
     - 0.85
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.230
     - 0.004
     - 0.056
   * - 16
     - 1.00
     - 20,000
     - 0
     - 0
     - 1.5e-4
     - 0.266
     - 0.011
     - 0.069
   * - 16
     - 1.20
     - 20,000
     - 7
     - 3.5e-4
     - 6.6e-4
     - 0.340
     - 0.023
     - 0.082
   * - 16
     - 1.40
     - 20,000
     - 68
     - 3.4e-3
     - 4.2e-3
     - 0.445
     - 0.017
     - 0.100

The one-frame target is missed at four points, all on the edge of the
range: 16 dB at scales 1.4 and 1.2, 15 dB at scale 1.4 and 6 dB at scale
0.7. The worst is 16 dB at scale 1.4, with 68 frames of 20,000 beyond
0.3 dB (3.4e-3, at most 4.2e-3 at 95%) and a worst error of 0.445 dB.

No frame at the other 28 points was beyond 0.3 dB, which bounds their rate
to 1.5e-4 at 95%. The mean error stays within 0.04 dB at every point, so the
misses come from the spread of single frames. The spread is largest where
the amplitude LLRs clip most, with 0.077, 0.082 and 0.100 dB at 15 dB and
scale 1.4, 16 dB and scale 1.2 and 16 dB and scale 1.4, against 0.04 to
0.07 dB elsewhere.

The frames of a point are consecutive and share the slowly moving scale
tracker, so they are not quite independent, and the bounds, which assume
independent frames, are somewhat optimistic. The run takes about 45 minutes
of CPU and 26 minutes on three cores.

The run calls the scoring loop of ``model/est_accuracy.py``, which passes
each frame's histogram to ``nyk.estimator.Estimator``. The unit testbench
(``dv/unit/est/prep.py``) and the top-level checker
(``dv/scripts/est_check.py``) compare the RTL's estimates bit for bit with
the same class. We checked this by following the calls and by running
``estimator_beats_and_arrays_agree`` (the histogram from LLR arrays, which
the accuracy runs use, equals the one from port beats, which the benches
use) and the unit cases ``est_steady_16db`` and ``est_scale_high`` (every
estimate of the RTL equal to the model's). All three passed.

Estimator in shaped mode
------------------------

In the shaped line order the estimator subtracts SHAPE_OFFSET from each
estimate, and the estimate must still be within 0.3 dB of the true Es/N0
over 6 to 16 dB with a demapper scale of 0.7 to 1.4. We measured the model
with shaped data frames whose information columns 0..13 hold blocks of
W ones per N = 128 bits, at W = 28, 37 and 46 (p = 0.22, 0.29 and 0.36),
each with OFFSET = round(256 * 10 log10(5/(1 + 8p))) (665, 458 and 283).
The true Es/N0 of a frame is the mean energy of the symbols it sends over
the noise density. The rows give the Es/N0 of a fully shaped signal, which
is the channel's Es/N0 of the uniform grid less the offset. Every point
starts from reset and scores 100 frames after 64 settling frames, at each
of the scales 0.7, 0.85, 1.0, 1.2 and 1.4. The figures were measured by
``make accuracy`` (``model/est_accuracy.py --shaped W --rate e --frames
100`` for each W and e).

.. list-table:: Shaped mode at e = 0, largest error over the five scales in dB, with the frames beyond 0.3 dB of 500
   :header-rows: 1

   * - Es/N0 (dB)
     - W = 28
     - W = 37
     - W = 46
   * - 6
     - 1.09 (401)
     - 1.15 (411)
     - 0.95 (433)
   * - 7
     - 0.68 (211)
     - 0.77 (394)
     - 0.71 (436)
   * - 8
     - 0.39 (34)
     - 0.55 (192)
     - 0.53 (277)
   * - 9
     - 0.21 (0)
     - 0.36 (3)
     - 0.34 (12)
   * - 10
     - 0.22 (0)
     - 0.21 (0)
     - 0.26 (0)
   * - 11
     - 0.19 (0)
     - 0.18 (0)
     - 0.16 (0)
   * - 12
     - 0.23 (0)
     - 0.23 (0)
     - 0.18 (0)
   * - 13
     - 0.25 (0)
     - 0.21 (0)
     - 0.19 (0)
   * - 14
     - 0.47 (3)
     - 0.23 (0)
     - 0.22 (0)
   * - 15
     - 0.45 (400)
     - 0.49 (3)
     - 0.32 (1)
   * - 16
     - 1.43 (500)
     - 0.61 (400)
     - 0.52 (18)

.. list-table:: Shaped mode at e = 8, largest error over the five scales in dB, with the frames beyond 0.3 dB of 500
   :header-rows: 1

   * - Es/N0 (dB)
     - W = 28
     - W = 37
     - W = 46
   * - 6
     - 0.61 (103)
     - 0.45 (158)
     - 0.60 (213)
   * - 7
     - 0.81 (386)
     - 0.35 (3)
     - 0.35 (6)
   * - 8
     - 0.87 (500)
     - 0.57 (209)
     - 0.32 (1)
   * - 9
     - 0.92 (500)
     - 0.63 (438)
     - 0.38 (38)
   * - 10
     - 0.97 (500)
     - 0.71 (498)
     - 0.46 (132)
   * - 11
     - 0.95 (500)
     - 0.67 (500)
     - 0.48 (206)
   * - 12
     - 0.94 (500)
     - 0.66 (498)
     - 0.44 (175)
   * - 13
     - 0.95 (500)
     - 0.66 (498)
     - 0.42 (168)
   * - 14
     - 1.12 (500)
     - 0.74 (498)
     - 0.51 (198)
   * - 15
     - 1.25 (500)
     - 0.85 (489)
     - 0.56 (174)
   * - 16
     - 2.26 (500)
     - 1.16 (500)
     - 0.50 (110)

The target is not met at any of the three compositions. At e = 0 the
estimate is within 0.3 dB from 9 or 10 dB up to 14 or 15 dB, and it misses
at both ends of the range:

* Below about 9 dB it reads high, with a bias of up to 1.02 dB. The
  correction table is solved for equiprobable amplitude bits, and we have
  not isolated which part of the estimate the biased amplitude lanes move.
* At 16 dB the grid's Es/N0 is 16 dB plus the offset, above the top of the
  correction table (about 17 dB), so the estimate stops at the table's top
  and reads low by 1.43, 0.61 and 0.25 dB at W = 28, 37 and 46.

At e = 8 every estimate also reads low, by 0.77, 0.50 and 0.29 dB at
W = 28, 37 and 46 from 10 to 15 dB. The header and the eight extension
columns, 136 of the frame's 584 beats, are sent on the uniform grid, so the
frame carries more energy than a fully shaped signal, which the offset
assumes. Note that 10 log10(0.767 + 0.233 * 10/(2 + 16p)) gives 0.76, 0.49
and 0.29 dB, which accounts for the measured bias. Scored against a fully
shaped signal instead (``--reference shaped``), the bias at 10 to 14 dB was
within 0.08 dB at W = 37 in a shorter run of 20 frames a point.

The RTL case ``shaped_estimator_z256`` checks that the block's estimates
equal the model's with the offset, bit for bit. It does not score accuracy.
