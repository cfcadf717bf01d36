Carrier-phase recovery test plan
================================

The top-level testbench of the carrier-phase recovery (``nyk_cpr_tb``) drives
the block only through its ports and compares every output cycle, every
register read and every write response with the bit-exact model. It is
SystemVerilog with plain classes and tasks, runs in Verilator with
assertions on and a random initial state, and reuses the codec's peer
transmitter at Z = 256.

Testbench
---------

The testbench models what sits around the block:

* The peer transmitter of the codec's testbench sends real data and fill
  frames with real headers, rate changes with their four-frame countdown and
  scripted header faults: the same control-word bits flipped in both copies,
  one copy corrupted, a valid word naming the previous rate, and the
  alignment symbols of one or both polarizations replaced by random symbols.
  Noise symbols can lead the line or be inserted before a frame, which moves
  the frame to the other slot offset or breaks the frame spacing.
* Each 16-bit line beat becomes one beat of four DP-16QAM symbols with the
  specification's mapping at level A (32 unless the case says otherwise).
* The symbol channel applies, per symbol time, Wiener phase noise common to
  both polarizations at 1.2 GBd, a frequency offset with steps, a static
  phase and phase steps per polarization, AWGN at an Es/N0 referred to the
  received level, a level error and 8-bit quantization with saturation.
  Every parameter follows a scripted trajectory over the frames. Regions of
  all-zero or saturated symbols and single values (-128 on either axis) can
  be forced. Invalid cycles carry random data and are scripted anywhere in
  the line, inside headers included, or drawn at random.
* A firmware model on AXI4-Lite with random delays between the channels, or
  accesses placed on an exact cycle. It sets registers in traffic, polls
  STATUS, PHASE and FREQUENCY, takes counter snapshots and, when enabled,
  services every interrupt (read and clear IRQ_STATUS, snapshot and read
  every counter and STATUS). Case files name registers through
  ``sw/nyk_cpr_regs.h``.
* Resets in traffic of any length. The last reset cycle can present a write
  and a read, so both are taken in the first cycle after reset.

Each run writes its traces to ``build/cpr/runs/<case>``. ``cpr_in.trc``,
``cpr_out.trc`` and ``cpr_axi.trc`` are the port traces that the model's
comparison (``dv/scripts/cpr_check.py``) reads. ``cpr_line.trc`` holds the
transmitted bits and the true channel phase of every valid beat,
``cpr_frames.trc`` the peer's frames and ``cpr_chan.trc`` the channel events
with the cycle at which they were applied.

Checks
------

In the simulation:

* ``m_sym_valid`` is ``s_sym_valid`` of 64 cycles earlier unless ``rst``
  was high in between, and an invalid output beat carries zero data and
  sideband.
* Readies, valids and ``irq`` are low in every cycle with ``rst`` high, the
  readies are high in the first cycle after reset, and AXI4-Lite responses
  are held until taken. Values the specification fixes (ID, refused writes,
  strobes, read-only and unmapped addresses) are checked on the spot.

After the run, ``dv/cpr/run_cpr.py`` runs the model's comparison and the
case's own targets (``dv/cpr/cpr_targets.py``). The targets come from the
transmitted line and the scripted channel, never from the block:

* Frame by frame, the hard decisions of the output symbols are compared with
  the transmitted bits. A frame is right when fewer than 10 % of the symbols
  of each polarization differ (30 % at Es/N0 12.7 dB). A quarter-turn error
  makes nearly every symbol wrong.
* Acquisition is expected at the first header of each reset segment whose
  control word is valid as received. The word is read from the block's input
  turned back by the true channel phase, with the specification's soft
  values and reading order. Every frame from there on must be right, except
  the frames lost to slips, and ACQUIRED must be set on exactly the valid
  beats from the next header on, except beats with ENABLE off.
* A quarter-turn step after acquisition must be corrected at the first
  header after it whose position is known (the word before it valid) or
  whose own word is valid. That header carries SLIP_X or SLIP_Y, the frames
  from the step to it are lost, and no other slip mark may appear unless the
  case allows slips of the block's own.
* HEADER is set on the first beat of every header from acquisition on, with
  HEADER_SLOT for slot 2, and on no other beat.
* In a case that asks for it, every FREQUENCY read at least 20,000 cycles
  after an offset change is within 300 kHz of the channel's offset. The
  cases that ask run at 100 kHz linewidth. The frequency capture target at
  200 kHz is a mean over 6,000 cycles, measured over 500 seeds by
  ``make accuracy-cpr-freq`` (carrier-phase recovery accuracy, section
  Frequency capture).
* Counters and the final STATE read by the firmware match the case.

In the system test the output of ``nyk_cpr`` goes through a max-log 16QAM
demapper with the true noise variance and the codec's 5-bit LLR format into
``nyk_fec`` at LIFT = 256. Every data frame from the codec's lock on must be
delivered with the information the peer sent, with its last beat exactly
L(e) = 2F(e) + 128 cycles after its last LLR, which is its last input beat
plus 64 cycles. Only the frames lost to slips may be missing or wrong.

Directed and random tests
-------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Specification
   * - ``cpr_smoke``
     - Phase noise, 0.2 MHz offset, static phases, fill frames, access in
       the first cycle after reset
     - Acquisition at the first header, counters, STATE
     - Processing, States, Reset
   * - ``cpr_slip_ber``
     - Quarter and half turns in one polarization at Es/N0 12.7 dB, after
       acquisition at 18 dB
     - Each step corrected at its planned header, slips of the block's own
       only as corrected slips
     - Lock, Control word
   * - ``cpr_step_opposite``
     - Steps in both polarizations in opposite senses, frames in slot 2
     - Both slips corrected at the same header
     - Lock, Output sideband
   * - ``cpr_step_in_header``
     - Steps inside the alignment word, inside either control-word copy and
       at the header's first symbol
     - Correction at the same header or at the searched one after it
     - Header patterns, Control word, Lock
   * - ``cpr_slip_cw_fail``
     - Slips whose correcting header fails CRC, at a known and at a searched
       position
     - Correction at the known position, deferred at the searched one
     - Lock
   * - ``cpr_acquire_rotations``
     - Four reset segments covering every rotation of each polarization, in
       data and fill frames, in slot 0 and slot 2
     - Acquisition in every segment
     - States, Corrections and the lookahead
   * - ``cpr_rate_lost_announce``
     - Rate changes with every or all but the last announcement lost
     - No miss, every frame right, headers found by the nine-length search
     - Rate state and the expected position
   * - ``cpr_lock_loss``
     - Five missed headers, then four
     - Lock lost at the fifth miss, ACQUIRED cleared and set again,
       corrections kept
     - Lock, Counters
   * - ``cpr_reset_traffic``
     - A one-cycle and a 30-cycle reset in traffic, access in the first
       cycle after each
     - Pipeline emptied, acquisition in every segment
     - Reset
   * - ``cpr_reset_repeated``, ``cpr_second_reset_repeated``
     - Eight pairs of resets in traffic, the second 1 to 8 cycles after the
       first falls, each of 1 to 3 cycles, no access after them. The second
       name runs it in the second simulator from an unknown start
     - Every output cycle as the model gives it, no checker assertion
       across either reset
     - Reset
   * - ``cpr_freq_plus5``, ``cpr_freq_minus5_step``
     - +5 MHz and -5 MHz from reset, a 1 MHz step in traffic, at 17 dB,
       100 kHz linewidth, input amplitude and LEVEL 32
     - Every FREQUENCY read from 20,000 cycles after reset or the step on
       within 300 kHz, acquisition within one header, every slip corrected,
       the first frame not judged
     - Frequency loop
   * - ``cpr_regs_traffic``
     - LEVEL, LOOP_GAIN, HEADER_CONFIG, FREQUENCY and every CONTROL bit
       written in traffic, refused values, strobes, read-only and unmapped
       addresses
     - A slip left uncorrected while CORRECT is 0, zero sideband while
       ENABLE is 0, recovery afterwards
     - Registers, Rotation
   * - ``cpr_zero_sat``
     - All-zero and saturated symbols, a header of zeros
     - The header missed, every other frame right
     - Blind phase search
   * - ``cpr_gaps``
     - Random and long valid gaps, gaps inside headers within the limit
     - Gaps invisible to the tracker and the loop
     - Processing, Frame tracker
   * - ``cpr_frameless_candidates``
     - Single frames at irregular spacing
     - A candidate for every frame and never a confirmation
     - States
   * - ``cpr_cov_rotations_data``, ``cpr_cov_rotations_fill``
     - Sixteen reset segments each, with static phases that give every pair
       of rotations of X and Y, in data and in fill frames, and no phase
       noise, so the rotation of a segment does not drift
     - Acquisition in every segment
     - States, Header patterns
   * - ``cpr_cov_registers``
     - Every register read, writes without the low byte's strobe or with no
       strobe, and LEVEL, WINDOW, LOOP_GAIN, HEADER_CONFIG, FREQUENCY and
       each CONTROL bit changed and restored in traffic
     - As ``cpr_regs_traffic``
     - Registers
   * - ``cpr_cov_search_miss``
     - A failed control word followed by a header without its alignment
       word, twice, at rate 0
     - The search misses and the tracker goes on at the expected length
     - Lock, Rate state and the expected position
   * - ``cpr_random_201`` to ``cpr_random_203``
     - Random channel, offsets, steps, gaps, fill and rate changes
     - All of the above
     - All
   * - ``cpr_system_phase_noise``
     - Phase noise, offset, fill frames and a rate change, through the codec
     - Every data frame delivered right and on time
     - Rotation, codec Frame buffers and release
   * - ``cpr_system_freq_step``
     - A 1 MHz step in traffic, through the codec
     - As above
     - Frequency loop
   * - ``cpr_system_slips``
     - Slips in either and both polarizations, through the codec
     - Only the frame of each slip lost
     - Lock

Review findings
---------------

.. list-table::
   :header-rows: 1

   * - Finding
     - Test
     - Drives and checks
   * - CR-01
     - ``cpr_cr01_slip_ber``
     - Slips at Es/N0 12.7 dB through the codec. A slip is decided from the
       alignment word within T_slip, the word is read soft and the next
       length is predicted, so only the frame of each slip is lost.
   * - CR-02
     - ``cpr_cr02_window_write``
     - WINDOW written up and down in traffic, to 0 and back, a refused
       value, byte strobes and no strobes. The window sums stay exact across
       every write.
   * - CR-03
     - ``cpr_cr03_min_value``
     - -128 on either axis inside the correction windows of a candidate and
       of a slip in both polarizations, and while ENABLE is 0, where it
       leaves as -127.
   * - CR-04
     - ``cpr_cr04_frameless``
     - 40,000 cycles of random symbols. ACQUIRED never set, no header found.
   * - CR-05
     - ``cpr_cr05_gap_header``, ``cpr_cr05_gap_header_slot2``
     - Valid gaps inside headers at the allowed length (16 for slot 0, 15
       for slot 2) and beyond it. At the limit the correction and the marks
       start at the header's first beat. Beyond it the first beats leave
       unmarked with the old rotation and the rest of the frame is
       corrected.

Running
-------

``python3 dv/cpr/run_cpr.py <case>`` builds the bench once per source hash
under ``$NYK_BUILD_DIR/cpr`` (``build`` by default), with line coverage of
the block bench when ``NYK_COVERAGE`` is set, and runs the case under a
time-out. A case with a
``system`` section builds the system bench from ``rtl/nyk_fec_z256.f`` and
``rtl/nyk_cpr_units.f``. The runner exits non-zero when the simulation, the
model's comparison or a target fails, or when one of them cannot run. It
also prints a result line for each of its checks, in the format given in the
top-level test plan, section Known failures. The tests are registered in
``dv/tests/suite.d/cpr.txt`` and ``dv/tests/suite.d/cpr_coverage.txt``.

Known failures
--------------

The accuracy corners ``cpr_corner_200k_0``, ``cpr_corner_200k_plus5`` and
``cpr_corner_200k_minus5`` run 30,000 cycles at a linewidth of 200 kHz,
Es/N0 13.7 dB and level 24, from reset at 0, +5 and -5 MHz. They are the
only top-level runs at these points with a frequency offset, and each
allows acquisition up to two headers after the first valid one. While the
frequency loop pulls in, the block acquires at the fourth header at +5 MHz
and at the fifth at -5 MHz. Both are therefore listed in
``dv/tests/known_failures.txt`` for their ``acquisition`` check alone. Their
simulation, the model's comparison of every output beat, sideband and
register access, and every other target must still pass.

The runner reports these checks. A case reports only the checks that apply
to it, and every check that cannot run because the simulation failed is
reported as failed.

.. list-table::
   :header-rows: 1

   * - Check
     - Fails when
   * - ``simulation``
     - The simulator exits non-zero (a failed assertion of a bound checker
       or a fatal error of the testbench) or times out, or the
       ``TB_RESULT`` line, and in the system bench the ``SYSTEM_RESULT``
       line, is missing, repeated or reports errors
   * - ``model``
     - ``dv/scripts/cpr_check.py`` finds a mismatch with the model or cannot
       compare
   * - ``cover``
     - Under coverage only, the cover points of the run are not counted
   * - ``stream``
     - ``m_sym_valid`` is not ``s_sym_valid`` of 64 cycles earlier, or an
       invalid beat carries data or sideband
   * - ``acquisition``
     - In cases that allow a delayed acquisition, the block acquires more
       headers after the first valid one than the case allows
   * - ``marks``
     - HEADER or HEADER_SLOT is missing, misplaced or stray
   * - ``slips``
     - Slip marks differ from the planned corrections
   * - ``frames``
     - A frame from acquisition on leaves with wrong hard decisions
   * - ``acquired``
     - ACQUIRED differs from the expected lock, or never rises on a header
   * - ``frequency``
     - A FREQUENCY read after the settling time is off the channel
   * - ``registers``
     - A counter or the final STATE differs, or nothing was read
   * - ``system``
     - A data frame through the codec is missing, wrong or late

ACQUIRED that never rises fails ``acquired`` and not ``acquisition``, so
that an excused late acquisition does not excuse a missing one.

Planted runs
~~~~~~~~~~~~

``dv/scripts/planted_known_failure.py`` copies the tree into
``build/planted_known_failure``, applies one deliberate test bug to the
copy at a time and runs the copy's suite runner on a corner. The copy builds
its own bench and runs without coverage. The script fails unless the runner
prints the expected outcome, reason and summary line for every bug.
``runner_known_failure_unit`` checks the judgement of ``dv/run_tests.py``
on made-up run logs (crashes, time-outs, missing, repeated, unplanned and
unparsable lines, other failed checks, excused checks that pass and
malformed entries) and reads back the result lines of ``run_cpr.py``.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug in the copy
     - Test run
     - Outcome
   * - None
     - ``cpr_corner_200k_plus5``
     - KNOWN-FAIL, ``acquisition`` failed and the other eight checks passed
   * - The model's frequency loop closes every 65 valid cycles instead of 64
     - ``cpr_corner_200k_plus5``
     - FAIL on ``model`` (29,804 mismatches)
   * - The fixed-latency assertion of ``nyk_cpr_checker`` inverted
     - ``cpr_corner_200k_plus5``
     - FAIL on ``simulation`` and every check after it
   * - The testbench's error count starting at 1
     - ``cpr_corner_200k_plus5``
     - FAIL on ``simulation`` (``TB_RESULT errors=1``)
   * - A simulation time-out of 1 s in the case, which is made a hundred
       times longer
     - ``cpr_corner_200k_plus5``
     - FAIL on ``simulation`` (time-out)
   * - A runner time-out of 2 s, with the case made a hundred times longer
     - ``cpr_corner_200k_plus5``
     - FAIL (time-out)
   * - A crash of the target checks
     - ``cpr_corner_200k_plus5``
     - FAIL, checks not reported and no closing line
   * - ``cpr_corner_200k_0`` listed for ``acquisition``, which it passes
     - ``cpr_corner_200k_0``
     - FAIL, the excused check passed

The suite runs the first row with the model, time-out, crash and
excused-check rows (``runner_known_failure_planted``) and the assertion row
on its own (``runner_known_failure_assertion``), because each changed
bench needs a build of its own. The error-count row is run by hand with
``python3 dv/scripts/planted_known_failure.py tb_result``.

Coverage
--------

``make coverage`` runs the top-level cases again on a block bench built
with Verilator line and branch coverage and the checkers' cover properties,
and ``dv/scripts/coverage_report.py`` merges the data over the suite. The
carrier-phase recovery (``rtl/nyk_cpr*.v``) is reported apart from the
codec, each against 90 % of its lines and 90 % of its branches, and the
target fails when either block misses. The generated sine table is left
out, as the codec's tables are.

The system cases run on the suite's own build without coverage. A coverage
build of the codec at full size beside the block takes many minutes, and
the block reaches every line and branch without them. The unit benches are not part of the figures.

Every excluded line stands in ``dv/coverage/exclusions.txt`` with its
reason. The only exclusions are the bodies of three constant functions (the
rotation table of the phase search, the depth of its comparator tree and
the signed-digit recoding of the test rotations), which are evaluated at
elaboration and never run.

Cover points
~~~~~~~~~~~~

For every case under coverage, ``dv/cpr/cpr_cover.py`` counts the cover
points from the model's decisions (``model_events.json``) and the port
traces, and the report sums them over the runs. Each point in
``dv/coverage/cpr_cover_points.txt`` must be reached at least once.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted from
     - Reached by
   * - Acquisition at each of the 16 pairs of rotations of X and Y, in a data
       and in a fill header (32 points)
     - A confirmed candidate's corrections, the frame type from the peer
     - ``cpr_cov_rotations_data``, ``cpr_cov_rotations_fill``
   * - Slips of 1, 2 and 3 quarter turns in X and in Y, corrected and kept
     - The model's slips
     - ``cpr_slip_ber``, ``cpr_step_opposite``, ``cpr_cr03_min_value``,
       ``cpr_cov_registers``
   * - Candidate not confirmed, header missed, header found by the search,
       lock lost
     - The model's decisions
     - ``cpr_lock_loss``, ``cpr_frameless_candidates``, ``cpr_slip_cw_fail``
   * - LEVEL, WINDOW up and down, LOOP_GAIN, HEADER_CONFIG and FREQUENCY
       written, each CONTROL bit cleared and set, in traffic
     - Accepted writes that change the register, with valid beats within 64
       cycles on both sides and no reset
     - ``cpr_cov_registers``, ``cpr_cr02_window_write``
   * - A valid gap, a gap of 17 cycles or more, a gap inside a found header
       within, at and beyond the allowed length
     - The input trace, and the cycles from a found header's first beat to
       its decision
     - ``cpr_gaps``, ``cpr_cr05_gap_header``, ``cpr_cr05_gap_header_slot2``

Every cover property of ``nyk_cpr_checker`` and ``nyk_cpr_csr_checker``
must be hit as well.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Lines of ``rtl/nyk_cpr*.v``
     - at least 90 %
     - 100 % (235 of 235)
   * - Branches of ``rtl/nyk_cpr*.v``
     - at least 90 %
     - 100 % (262 of 262)
   * - Excluded lines
     - each with its reason
     - 42, all in the three constant functions
   * - Cover points of the block
     - every point reached
     - all 63 reached, and every cover property of the two checkers hit
   * - Codec, for comparison
     - at least 90 % each
     - 99.0 % of lines (508 of 513), 99.4 % of branches (805 of 810), as
       before

The figures are from a run of ``.ci/run`` on a clean clone of this
release, where ``make coverage`` took 959 s for both blocks on 8 cores.
Without the exclusions the block's lines stand at 85 % (235 of 277). The
block bench's coverage build splits its evaluation into small functions and
compiles at -O1, because one function grew too large for the compiler at
its usual optimisation once the checkers were bound. A coverage build of
the system bench had run for more than 9 minutes without finishing when it
was stopped, which is why the system cases keep the suite's build.
