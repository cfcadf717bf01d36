Shaping gain
============

The distribution matcher must save at least 0.2 dB of Es/N0 at a frame error
rate of 1e-2 against uniform 16QAM at a net rate within 3% of its own. We
measure it with the models alone: the matcher of ``model/dm``, the codec's
encoder and the floating-point layered min-sum decoder of ``nyk.decoder``
(eight iterations, stopping at a zero syndrome), at Z = 256.

Results
-------

These figures were measured by ``make accuracy-dm``, the last step of
``make accuracy``, which runs ``model/dm_accuracy.py`` and writes its log to
``dm_accuracy.txt`` in the build folder. The script took 3.5 minutes with
eight worker processes on an idle machine and 9 minutes on a loaded one. It
exits non-zero when the gain is below 0.2 dB, the rates differ by more than
3%, or a correctly decoded frame fails to dematch to its client bits.

.. list-table::
   :header-rows: 1

   * - Signal
     - Frame
     - Client bits a cycle
     - Es/N0 at FER 1e-2 (dB)
   * - Shaped, W = 37, e = 0 (rate 6/7)
     - 5,528 bits in 456 cycles
     - 12.12
     - 11.15
   * - Uniform, e = 3 (rate 24/31)
     - 6,144 bits in 504 cycles
     - 12.19
     - 11.81

The shaped signal needs 0.66 dB less Es/N0, so the target is met, and it
does so at a net rate 0.6% below that of the uniform one. A second run of the
script with ``--seed 2`` gave 11.15 and 11.82 dB (a gain of 0.67 dB). Each point near
the crossing holds 4,000 frames (20 to 50 errors). The script takes the
crossing from a straight-line fit of log FER over the points from 2e-3 to
5e-2, weighted by their error counts, because the bisection's last points
alone can land on the wrong side of the target. The bracket's own
interpolation gave 11.14 and 11.80 dB. Every correctly decoded shaped frame
dematched to its client bits in both runs.

For the codec's estimator the shaped signal at W = 37 has
10 log10(5 / (1 + 8p)) = 1.79 dB less energy than uniform 16QAM on the same
grid (p = 37/128), which is 458 in the 1/256 dB units of
SHAPE_OFFSET.OFFSET. The prior ln((1 - p) / p) is 0.90 in natural units.

Channel
-------

Shaped frames carry random client bits, matched at W = 37 into the 28 blocks
of the information frame and encoded at e = 0. The code bits are placed on
the line in the codec's shaped line order (amplitude lanes carry information
columns 0..13 and sign lanes carry columns 14..27), the sign lanes are
scrambled and the amplitude lanes are not. Uniform frames carry random
information bits in the standard order, all scrambled. Both map to the
line's 16QAM (I = (1 - 2b0)(1 + 2b1), Q = (1 - 2b2)(1 + 2b3)) and go through
complex AWGN.

Es/N0 is taken against each signal's true average energy, which is 10 for
uniform 16QAM and 2(1 + 8p) for the shaped frame, whose every amplitude bit
is shaped at e = 0. The receiver computes max-log LLRs with the true noise
variance and descrambles them. On the shaped amplitude lanes it adds the
prior ln((1 - p) / p), and the decoder takes the LLRs in floating point. A
frame is in error when any decoded information bit differs.

The uniform rate index is the one whose net rate, with the header's eight
cycles, is closest to the shaped frame's. Rate index 3 is 0.6% above it and
rate index 4 would be 2.5% below it, so the comparison is made against the
faster uniform signal.
