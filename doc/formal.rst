Formal proofs
=============

The proofs cover the control rules that a simulation reaches only by
chance: ownership of the frame buffers, the order of releases, the decoder's
scoreboard, the frame period of the line, the register block's response time
the sideband of delivered frames and the check engine's uncorrectable flag.
Each proof runs on one unit, or on two units of the decoder, at LIFT = 32 with
free inputs. The architecture's rules on those inputs are written as
assumptions. Apart from the check engine, the datapaths either fall out of the
cone of influence or are cut off, as noted below.

``make formal`` runs every ``formal/*.sby`` file with SymbiYosys, writes its
work and log to ``build/formal/``, prints one line a proof and fails if any
proof fails, stays undecided or passes its time limit. Every proof has a limit
of 300 seconds, except ``check_flag`` with 900. The whole target takes about
11 minutes (10 min 45 s in one run), most of it in ``check_flag``.
``make formal PROOFS="csr_response out_flag"`` runs a subset.

The RTL is read with ``read_slang``, which takes only immediate assertions
and clocked assertions of one expression. The wrappers therefore build their
own history registers and assert plain expressions. Every property is also
written as concurrent SVA in the bound checkers, so the simulators check it in
the top-level and unit tests.

Proofs
------

.. list-table::
   :header-rows: 1

   * - File
     - Top
     - Engine
     - Result
     - Run time
   * - ``csr_response.sby``
     - ``nyk_csr``
     - abc pdr
     - Proved, unbounded
     - 1 s
   * - ``buf_ownership.sby``
     - ``nyk_buf``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 1 s
   * - ``buf_order.sby``
     - ``nyk_buf``
     - smtbmc k-induction
     - Proved, induction depth 4
     - 24 s
   * - ``dec_scoreboard.sby``
     - ``nyk_dec_issue`` with ``nyk_dec_frame``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 59 s
   * - ``enc_period.sby``
     - ``nyk_enc_line``
     - smtbmc k-induction
     - Proved, induction depth 6
     - 1 s
   * - ``out_flag.sby``
     - ``nyk_out``
     - abc pdr
     - Proved, unbounded
     - 3 s
   * - ``check_flag.sby``
     - ``nyk_dec_check``
     - smtbmc k-induction
     - Proved, induction depth 10, rates 0 to 8
     - 9 min 17 s

Run times are from one run of ``make formal`` on a shared 8-core machine,
with at most two cores busy for it. ``check_flag`` took 7 min 4 s in an
earlier run on its own, so its time varies with the load. Where k-induction
is used, the wrapper adds strengthening assertions that tie the wrapper's own
registers to the unit's registers. These are proved along with the
properties and are not assumptions.

Register block
~~~~~~~~~~~~~~

``formal/csr_response.sv`` drives every input of ``nyk_csr`` freely, the
master's handshakes included, after reset in the first cycle.

* A read accepted in cycle t raises ``s_axil_rvalid`` in cycle t + 2, and
  ``s_axil_rvalid`` rises at no other time.
* A write whose later handshake is in cycle t raises ``s_axil_bvalid`` in
  cycle t + 2, and ``s_axil_bvalid`` rises at no other time.
* ``s_axil_arready``, ``s_axil_awready`` and ``s_axil_wready`` are high in
  every cycle out of reset in which no request of their channel is open.

An access to an idle channel is thus accepted at once and answered two
cycles later, whatever the master does with ``bready`` and ``rready``.

Frame buffers
~~~~~~~~~~~~~

``formal/buf_ownership.sv`` wraps ``nyk_buf``. The frame stores are replaced
by ``formal/ram_free.v``, whose read data are free, because no property reads
them. Three assumptions come from the architecture:

* a close never finds three buffers already out of FILL and FREE,
* a buffer in DECODE has its ``decode_done`` by its check slot,
* every write of a frame has landed by its ``decode_done``. A write lands in
  the cycle after its control, so no lane gives write control with enables
  for a buffer in the cycle of that buffer's ``decode_done``.

The decoder's side of the last rule is not proved. ``write_lane0_before_done``
and ``write_lane1_before_done`` in ``nyk_dec_checker`` check it in simulation.

The proved properties are:

* every buffer is in exactly one of the six states,
* a buffer in DECODE holds a slot below 3, two buffers in DECODE never hold
  the same slot, and the busy slots are exactly the slots of the buffers in
  DECODE,
* the column, write-lane and read ports reach only a buffer of their owner.
  For the write lanes this is checked in the cycle the write lands, from the
  control that ``nyk_buf`` registered a cycle earlier.

``buf_order.sby`` reads the same wrapper with ``RELEASE_ORDER`` defined and
adds the frame timing:

* a closing frame's release time lies 202 to 1296 cycles ahead of
  ``time_now``,
* its release time is 200 to 1296 cycles after that of the frame closed
  before it, while that frame is still held,
* the check engine's ``check_done`` arrives before the release slot.

The wrapper numbers the closes and the releases. It proves that every
release (``release_fire``, the cycle before ``release_start``) is of the
oldest closed frame not yet released, that no frame is released twice, that
no buffer is freed before its frame was released, that two releases never
fire in one cycle, that an abort never frees a closed frame, and that
``ev_frame_dropped`` follows only a ``fill_start`` that found no FREE buffer.
It also proves that a frame in DECODE or WAIT moves to CHECK exactly at its
check slot R - 170, and that a checked frame is released exactly at its
release slot (``release_start`` at R - (3Z/8 - 1) - 8). The 16-bit timebase is
modelled in full, wrap-around included.

Decoder issue
~~~~~~~~~~~~~

``formal/dec_scoreboard.sv`` joins ``nyk_dec_issue`` and ``nyk_dec_frame``.
The write lanes are left out. Their status, the commits and the row ends are
free inputs, under these rules:

* a lane ends only rows it was given and holds at most eight,
* a commit names a column below 36,
* a buffer enters DECODE with ``decode_start`` and leaves it the cycle after
  its ``decode_done``.

The wrapper keeps its own pending bit for each buffer and column, set when a
pair that reads the column issues and cleared by the commit of its
write-back. It proves that no pair issues while one of its columns is
pending, that a row of a frame is never queued on one lane while the other
lane still holds rows of that frame, that one row is queued a cycle, and
that a frame issues no further pair from the cycle of its
``decode_deadline``. With one lane a frame, the two write lanes never write
one buffer at the same time.

Line framer
~~~~~~~~~~~

``formal/enc_period.sv`` wraps ``nyk_enc_line`` with every input free,
including the policy inputs, the buffer status and the read data. It proves
that the first beat is on the line 4 cycles after ``rst`` falls, that each
later frame starts F(e) = 456 + 16e cycles after the one before, e being the
rate on the earlier frame's first beat, and that ``m_code_valid`` is high for
the first 8 + (28 + e)Z/16 cycles of a frame and low for the rest of F(e).

Output
~~~~~~

``formal/out_flag.sv`` wraps ``nyk_out``. Releases are at least 200 cycles
apart, a released buffer is not checked again while its beats leave, and a
frame is released only after a check result for its buffer. The wrapper
latches the last result of each buffer from ``check_done`` and proves that
every beat carries ``m_info_tuser`` equal to {uncorrectable flag, iterations,
rate} of that result, that ``m_info_tlast`` marks beat 24Z/64, and that
``ev_frame_uncorrectable`` pulses exactly with a delivered frame whose flag is
set.

Check engine
~~~~~~~~~~~~

``formal/check_flag.sv`` wraps ``nyk_dec_check`` alone. The frame is
symbolic and held for the whole run: the hard decision of every lane of every
word in both banks and the stored rotation of every column. The wrapper
answers the engine's reads two cycles later and its rotation lookups at once,
storing a 1 as -1 and a 0 as +1. It computes its own syndrome from the code
table, row by row over every pair, taking bit (i + s - r) mod Z of the stored
word for check lane i of an edge with shift s on a column with rotation r. At
``check_done`` the engine's ``check_uncorrectable`` must equal the OR of the
active rows' syndromes.

The rate is free and held with the frame, so one run covers all nine rates.
Reset is held in the first cycle and ``check_start`` given in the second. The
engine requests one pair a cycle, so a check over P pairs ends with
``check_done`` P + 6 cycles after ``check_start``. P is 38 at rate 0 and grows
by 2 a rate to 54 at rate 8, so a whole check takes 44 to 60 cycles. The
wrapper asserts that ``check_done`` comes exactly then and at no other time.

The proof is by k-induction at depth 10. The wrapper counts the cycles since
``check_start`` and maps that count to the pair being requested and the pair
leaving the syndrome stage, using the row lengths of the code table. Its
strengthening assertions are:

* the engine is busy exactly while pairs remain, and its ``row_reg`` and
  ``pair_reg`` name the pair the count gives,
* ``rate_reg`` holds the rate,
* ``syndrome_reg`` equals the wrapper's partial syndrome of the current row
  over the pairs that have left the pipeline, which is six cycles behind the
  requests,
* ``uncorrectable_reg`` is the OR of the syndromes of the rows whose last pair
  has left the pipeline,
* in the cycle of ``check_start`` the engine is idle with an empty pipeline.

The pipeline registers between the sequencer and the syndrome stage need no
assertion of their own, because they are filled from the sequencer within
the induction depth. The count stops at 255, and the idle cycles after the
check are covered however long they last. Registers without reset start free, so the result holds
for a check that starts after earlier ones as well, provided the earlier
check is over. The flag is cleared by ``check_start``, so one check is one
complete case.

How each proof was shown to fail
--------------------------------

Every proof was run against a planted fault in a copy of the RTL under
``build/``, and each run failed.

.. list-table::
   :header-rows: 1

   * - Proof
     - Planted fault
   * - ``csr_response``
     - ``s_axil_arready`` also low while ``s_axil_bvalid`` is high, and a read
       that never raises ``s_axil_rvalid``
   * - ``buf_ownership``
     - slot pick always slot 0, a slot not freed by ``decode_done``, and
       write control registered for a buffer in WAIT as well as DECODE (each
       leaves the induction undecided, and 10-cycle BMC runs of the first and
       the last find counterexamples at steps 4 and 5)
   * - ``buf_order``
     - a RELEASE buffer that is never freed, and a RELEASE buffer freed at
       its release slot (the induction fails on the assertion that a freed
       buffer was released)
   * - ``dec_scoreboard``
     - the bank B column left out of the hazard, and the lane choice ignoring
       ``frame_busy``
   * - ``enc_period``
     - period step of 8 instead of 16 (abc pdr finds a counterexample from
       reset), and one beat too many a frame
   * - ``out_flag``
     - sideband taken from buffer 0, and ``ev_frame_uncorrectable`` on every
       beat
   * - ``check_flag``
     - lane 31 of the syndrome left out of the flag at rate 8 only, row 10
       skipped by the sequencer, and the last row's syndrome left out of the
       flag (see below)

A fault in ``check_flag`` shows up first in a strengthening assertion, so
the induction fails and SymbiYosys reports the proof as undecided. To see the
flag itself go wrong from reset, each fault was also run as BMC to depth 63
with a copy of the wrapper that has no strengthening assertions.

.. list-table::
   :header-rows: 1

   * - Fault
     - Induction fails on
     - BMC without strengthening
   * - lane 31 left out at rate 8
     - ``uncorrectable_reg`` (BMC with strengthening fails at step 15)
     - wrong flag at ``check_done``, step 61, rate 8
   * - row 10 skipped
     - ``row_reg`` and ``pair_reg``
     - no ``check_done`` at step 59, rate 7
   * - last row left out of the flag
     - ``uncorrectable_reg``
     - wrong flag at ``check_done``, step 45, rate 0

Not proved
----------

* The check engine's corrected-bit count and sent-bit count
  (``check_corrected``, ``check_bits``). The decoder unit tests compare them
  with the model in simulation.
* The decoder's drain after ``decode_deadline``. ``dec_scoreboard`` proves
  that no pair issues after the deadline, but the time the lanes take to end
  the rows already queued is not proved, and the buffer proofs assume that a
  frame has its ``decode_done`` by its check slot. ``done_by_check_slot`` in
  ``nyk_dec_checker`` checks the 30 cycles in simulation. A bound of four
  cycles from a frame being ready to complete to its ``decode_done`` was
  tried and left undecided by induction at depth 3, so it was dropped.
* The write lanes themselves (``nyk_dec_lane``) and the datapaths.
* Liveness in general. The bounds above are safety properties over a fixed
  number of cycles.

Simulation checks
-----------------

The concurrent SVA that match the proofs are:

.. list-table::
   :header-rows: 1

   * - Proof
     - Checker assertions
   * - ``csr_response``
     - ``a_read_answer``, ``a_read_answer_cause``, ``a_write_answer``,
       ``a_write_answer_cause``, ``a_idle_accepts`` (``nyk_csr_checker``)
   * - ``buf_ownership``
     - ``one_state``, ``slots_busy_exact``, ``col_to_fill``,
       ``lane_to_decode``, ``dec_read_owner``, ``chk_read_owner``,
       ``out_read_owner`` (``nyk_buf_checker``), ``slots_apart``
       (``nyk_dec_checker``)
   * - ``buf_order``
     - ``leaves_in_order``, ``release_time_check``, ``free_after_release``
       (``nyk_buf_checker``)
   * - ``dec_scoreboard``
     - ``read_after_write_a``, ``read_after_write_b``, ``lanes_apart``,
       ``one_lane_a_frame`` (``nyk_dec_checker``)
   * - ``enc_period``
     - ``a_frame_period``, ``a_frame_beats``, ``a_first_frame``
       (``nyk_enc_checker``)
   * - ``out_flag``
     - ``tuser_from_check``, ``uncorrectable_event``, ``frame_length``
       (``nyk_out_checker``)
   * - ``check_flag``
     - No SVA. The decoder unit benches (``dv/unit/dec/check.py``) compare
       the flag of every checked frame with the model's final syndrome.
