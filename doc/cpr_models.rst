Carrier-phase recovery models
=============================

The carrier-phase recovery has two models in ``model/cpr/``. The bit-exact
transaction model gives every port of ``nyk_cpr`` cycle by cycle from the
inputs and the AXI4-Lite transfers, as ``doc/cpr_interface.rst`` defines
them. The floating-point model runs the same algorithm without quantization
and backs the accuracy figures in ``doc/cpr_accuracy.rst``. Both use NumPy
only, and neither looks at the RTL.

Bit-exact model
---------------

The package follows the sections of the specification.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``tables.py``
     - Sine table, rotation table and test phases, quarter turns, the eight
       header patterns of each polarization, CRC-16 and control-word check
   * - ``datapath.py``
     - Oscillator, phase search with window sums and estimates, unwrap,
       frequency loop
   * - ``tracker.py``
     - Frame tracker: hard decisions and soft values, pattern distances,
       control word, hunt, confirmation, lock, slips, rate state and the
       nine-length search
   * - ``model.py``
     - Rotation by P and K, the lookahead fix, marks and ACQUIRED, the
       output beats, ``irq`` and the register reads
   * - ``registers.py``
     - Register writes and responses, settings per cycle, counters with
       snapshot and clear, sticky events
   * - ``traces.py``, ``observe.py``
     - Trace files, and the summary written for the testbench

``model.run(rst, valid, data, transfers)`` takes per-cycle arrays and a list
of transfers (cycle t of the later handshake, kind, address, data and
strobes) and returns a result with ``out_valid``, ``out_data``, ``out_user``
and ``irq`` per cycle, the response of every transfer (``None`` when a reset
swallows it), and the internal values: per-beat metrics, window sums,
estimates and P, f per cycle, the loop closes, K, the tracker state and every
decision with its cycle, position, matches, word, increments and events.

The model is fast enough for tests of 100,000 cycles (about 30,000 cycles a
second) because it vectorizes wherever the feedback allows:

* Every run of cycles without reset is an independent epoch, since a reset
  clears all state and empties the pipeline.
* The frequency word changes only 31 cycles after a closing beat, so the
  oscillator and the phase search run as NumPy blocks from one update to the
  next. The estimates and P then follow to eight beats before the end of the
  block.
* K does not reach P. Because saturation comes before the quarter turns, the
  rotation by P + 16K equals the rotation by P followed by j^K, so the
  tracker applies K to stored symbols.
* The hunt tests all positions of a long stretch at once, since K cannot
  change until a candidate. Positions in pol-symbol order are already in
  decision order, slot 2 before slot 0 within a beat.

A cycle-by-cycle reference written separately in
``model/tests/test_cpr_datapath.py`` checks the blocked datapath (estimates,
P, f and output) over 2,600 cycles with gaps and writes of every setting.

Readings
~~~~~~~~

The model takes these readings where the specification leaves a choice.

* A header missed at a known position still has its word read (rotation 0
  where nothing matched), and the word can be accepted.
* CONTROL_WORDS_FAILED counts each header decided in LOCKED whose word is not
  accepted at its own decision, so a valid word with another CURRENT counts
  even when the search accepts it later. A header taken as missed after a
  search counts a failed word. Every counter moves by at most one a decision.
* A slip at a searched position is counted and raises SLIP whether or not
  the word is valid. Only its correction needs the valid word.
* The fifth miss first does the usual work of the header (counts, word,
  rate state), then enters HUNT with MISSES 0.
* A candidate's correction is not a slip and marks no SLIP bit.
* Marks and ACQUIRED changes apply only to beats that reach the fix stage in
  cycle d or later. ACQUIRED covers beat h whatever the slot.
* A FREQUENCY write with any strobe set is a write of the word (and wins over
  the loop in its cycle). A write without strobes changes nothing.
* A transfer whose t + 1 or t + 2 falls in reset has no effect and no
  response.

Floating-point model
--------------------

``floating.py`` runs many streams at once with every beat valid. The
oscillator turns each symbol back by the exact angle, the phase search uses
the same sixteen test phases, window and decisions (A = 1 on the grid) with
unclipped squared distances, and the unwrap, loop, rotation and tracker are
those of the bit-exact model, with f in floating point. ``floating.run``
returns the datapath and, for each stream, the decisions and the output
symbols.

With ``search="joint"`` the model runs the joint-polarization phase search
instead, which the specification does not have yet. Y's window sums are
shifted by the rounded offset of Y from X and added to X's, and the argmin
of the sum is the common estimate. The offset follows the per-polarization
estimates in every beat with gain 2^-G_o (``offset_gain``, 6 by default) on
their difference taken within +-8, and is held without wrapping. The common
estimate is unwrapped once. X's P is the unwrapped common phase and Y's
adds the rounded offset, whole quarters included. The tracker stays per
polarization.

``channel.py`` builds the test streams: codec frames with their headers and
control words, the line mapping onto the four slots, Wiener phase noise per
linewidth common to both polarizations at 1.2 GBd, a frequency offset with
steps, phase steps and a static phase per polarization, AWGN at a given
Es/N0, a level error and 8-bit quantization.

Trace comparison
----------------

``dv/scripts/cpr_check.py RUN`` reads ``cpr_in.trc`` and ``cpr_axi.trc``
from a testbench run folder, runs the bit-exact model and compares every
cycle of ``cpr_out.trc`` (valid, data, user, irq), every read (data and
response) and every write response. It prints the first 20 mismatches as
``cycle C: FIELD expected E seen S`` and one summary line, and exits 0 only
when nothing differs and at least one valid output beat and one read were
compared. A missing file or an untraced cycle fails.

It also writes ``model_events.json`` into the run folder, so that the
testbench's own checks can take their expected values from the model.

.. list-table::
   :header-rows: 1

   * - Key
     - Contents
   * - ``decisions``
     - One record per decision (cycle, kind, header cycle, slot, state,
       misses, rate, word), plus records of kind ``slip`` and
       ``correction`` with the polarization and the quarter turns
   * - ``acquired``
     - ACQUIRED on ``m_sym_user`` as [cycle, value] at every change
   * - ``state``, ``quadrant_x``, ``quadrant_y``, ``frequency``,
       ``irq_status``
     - The held value per cycle as [cycle, value] at every change
   * - ``figures``
     - Epochs, the final frequency word, the cycle from which f stays
       within 16 to 2048 of it, the loop closes (cycle, E, new f), the first
       confirmation, the first output beat with ACQUIRED and the live
       counters at the end

Decision kinds are ``candidate``, ``not_confirmed``, ``confirmed``,
``found``, ``missed``, ``search_found`` and ``search_missed``, with
``_lock_lost`` appended to the one that loses lock.

Tests
-----

The tests are in ``model/tests/test_cpr_*.py`` and are registered as
``cpr_model_*`` in ``dv/tests/suite.d/cpr_model.txt``.

.. list-table::
   :header-rows: 1

   * - File
     - Checks
   * - ``test_cpr_tables.py``
     - Sine and rotation tables against their definitions, patterns 14 bits
       apart and equal to the alignment word's halves, the quarter turn on
       bits, CRC and control-word check equal to the codec's model
   * - ``test_cpr_datapath.py``
     - The cycle reference, identity at angle 0, the oscillator's angle,
       estimate 0 for zero symbols, estimates of a static phase, window
       sums against masked sums across WINDOW writes, loop settling, a
       FREQUENCY write winning over the loop, ENABLE 0, latency, reset, the
       PHASE register's timing
   * - ``test_cpr_tracker.py``
     - Acquisition at the second header (slots, gaps, rates), slips in X and
       Y corrected from the next header, slips kept with CORRECT 0, no
       acquisition of a frame-less stream, loss of lock at the fifth miss,
       rate changes, the search after a failed word, a missed header, HUNT
       0, the threshold read in d - 2, a gap inside a header that outlasts
       the lookahead
   * - ``test_cpr_registers.py``
     - Register map and reset values, refused and partial writes, write
       timing, counter snapshot and clear edges, events and ``irq``, STATUS
       from d
   * - ``test_cpr_floating.py``
     - Same decisions as the bit-exact model on a clean stream, loop
       settling, the known-phase BER formula, the judge of false
       corrections
   * - ``test_cpr_search.py``
     - Joint search: the offset loop settling on a static Y offset and
       following a step in Y, Y turning only with X while the rounded
       offset crosses a wrap of the shift, a common slip corrected in both
       polarizations, a quarter turn in Y alone corrected in Y
   * - ``test_cpr_check.py``
     - The comparison passes on the model's own traces and fails on a
       flipped data bit, a wrong response, a wrong ``irq``, a run without
       reads and a missing trace
