Formal proofs
=============

The proofs cover the control rules that a simulation reaches only by
chance: ownership of the frame buffers, the order of releases, the decoder's
scoreboard, write lanes and completion, the frame period of the line, the
register block's response time, the sideband of delivered frames and the check
engine's uncorrectable flag. Each proof runs on one unit, on two units of the
decoder or on the whole decoder, at LIFT = 32 with free inputs. The
architecture's rules on those inputs are written as assumptions. Apart from
the check engine, the datapaths either fall out of the cone of influence or
are cut off, as noted below.

``make formal`` runs every ``formal/*.sby`` file with SymbiYosys, one at a
time by default (``FORMAL_JOBS``) with ``check_flag`` first, writes its work
and log to ``build/formal/``, prints one line a proof and fails if any proof
fails, stays undecided or passes its time limit. Every proof has a limit of
300 seconds, except ``buf_order`` and the three decoder proofs with 900 and
``check_flag`` with 3,600. With several proofs at once beside the test suite,
``check_flag`` ran past 1,500 seconds and ``dec_drain`` past 300, so the
limits were raised and CI runs the proofs one at a time again. Run times below
are from single runs on a shared machine.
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
     - under 1 s
   * - ``csr_reset.sby``
     - ``nyk_csr``
     - abc pdr
     - Proved, unbounded
     - 7 s
   * - ``csr_counter.sby``
     - ``nyk_csr``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 4 s
   * - ``buf_ownership.sby``
     - ``nyk_buf``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 1 s
   * - ``buf_order.sby``
     - ``nyk_buf``
     - smtbmc k-induction
     - Proved, induction depth 4
     - 23 s
   * - ``buf_release.sby``
     - ``nyk_buf``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 11 s
   * - ``dec_scoreboard.sby``
     - ``nyk_dec_issue`` with ``nyk_dec_frame``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 34 s
   * - ``dec_lanes.sby``
     - ``nyk_dec``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 1 min 12 s
   * - ``dec_drain.sby``
     - ``nyk_dec``
     - smtbmc k-induction
     - Proved, induction depth 8
     - 1 min 16 s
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

``check_flag`` took 9 min 17 s in one run of ``make formal``, 7 min 4 s on
its own and 12 min 52 s in a CI run alongside the other targets, so its time
varies with the load. Where k-induction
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

Register reset
~~~~~~~~~~~~~~

``csr_reset.sby`` reads the same wrapper with ``RESET_RULES`` defined. As in
``csr_response``, reset is held in the first cycle and ``rst`` is free in
every later one, so a reset can come in any state of the bus, with a read or
a write half accepted or waiting for its response. The proof adds:

* ``s_axil_arready``, ``s_axil_awready`` and ``s_axil_wready`` are low in
  every cycle with ``rst`` high and high in the first cycle after it.
* ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low in every cycle
  that follows a cycle with ``rst`` high. The specification lets these
  registered outputs stay high in the first cycle of a reset, so that cycle
  is not checked. The RTL gates them with ``rst`` and ``a_valid_reset``
  checks that in simulation.
* After a reset no ``s_axil_rvalid`` comes before a new read has been
  accepted, and no ``s_axil_bvalid`` before both halves of a new write. An
  access in flight at the reset is therefore never answered, and half a
  write accepted before the reset is never paired with the other half after
  it. The response rules of ``csr_response`` then hold for the new accesses.
* In every cycle after a reset cycle the configuration outputs hold their
  reset values (FORCED 0, FORCED_RATE 8, EARLY_STOP 1, HUNT_THRESHOLD 6,
  LANE_CLASS 0xAAAA, the eight thresholds and HYSTERESIS 0x0080).
* A read that samples its register before the first write since the reset
  answers OKAY with the reset value. This covers ID, CONFIG, SYNC_CONFIG,
  EST_CONFIG, THRESHOLD[0..7], HYSTERESIS, TABLE_COMMIT, IRQ_ENABLE,
  COUNTER_CONTROL and the 15 counters. STATUS, ESTIMATE and IRQ_STATUS
  follow their inputs and are left out.

Event counters
~~~~~~~~~~~~~~

``formal/csr_counter.sv`` wraps ``nyk_csr`` with every input free, ``rst``
included, and models the 15 counters as the specification states them. Each
counter has a live value, which holds the events of every earlier cycle, and
a snapshot. In a cycle without reset:

* an event adds its increment (1, or ``check_corrected``, ``check_bits`` or
  ``check_iterations`` with ``check_done``) to the live value, and a sum above
  0xFFFFFFFF gives 0xFFFFFFFF,
* SNAPSHOT copies the live value, so an event of the same cycle is not in the
  snapshot and stays in the live value,
* CLEAR sets the live value to the increment of its own cycle, and a
  snapshot written together with it takes the value before the clear.

Reset sets both to zero. SNAPSHOT and CLEAR act in cycle t + 1 of their
write, and the model decodes them from the address, data and byte 0 strobe
seen at the two handshakes. The events reach the counters by the register
map, so a counter fed by the wrong event fails as well.

No reset is needed at the start. The live counts, the snapshots and the
registered increments start free and the model starts equal to them, with
only the bus idle in the first cycle, so a count can start at 0xFFFFFFFF or
just below it. The proof shows that:

* every read of 0x100..0x138 answers OKAY with the model's snapshot of that
  counter, as it stood in the cycle before the answer,
* in every cycle each counter's ``count_next`` (its count with every earlier
  event) equals the model's live value and its snapshot register the model's
  snapshot,
* a counter at 0xFFFFFFFF is still there a cycle later unless a clear came
  in between.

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

``dec_lanes`` proves the decoder's side of the last rule. The decoder's side
of the second rule is proved only from the point at which the frame's lane
holds no queued row of it (``dec_drain``).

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
* its release time is at most 1296 cycles after that of the frame kept
  before it, while that frame is still held. It can also be less than 200
  cycles after it or earlier, which the spacing guard has to catch.
* the check engine's ``check_done`` arrives before the release slot.

The wrapper numbers the closes and the releases. It proves that every
release (``release_fire``, the cycle before ``release_start``) is of the
oldest closed frame not yet released, that no frame is released twice, that
no buffer is freed before its frame was released, that two releases never
fire in one cycle and that an abort never frees a closed frame. For the
spacing guard it proves that a close enters DECODE exactly when its release
time is 200 to 1296 cycles after that of the last kept frame still held, or
when no kept frame is held. ``ev_frame_dropped`` is high exactly one cycle
after a ``fill_start`` that found no FREE buffer and two cycles after a close
that the guard dropped, and those two causes never fall due in the same cycle.
It also proves that a frame in DECODE or WAIT moves to CHECK exactly at its
check slot R - 170, and that a checked frame is released exactly at its
release slot (``release_start`` at R - (3Z/8 - 1) - 8). The 16-bit timebase is
modelled in full, wrap-around included.

Release time
~~~~~~~~~~~~

``buf_release.sby`` reads ``formal/buf_ownership.sv`` with ``RELEASE_TIME``
defined and without ``RELEASE_ORDER``. At each close the wrapper stores the
frame's ``close_stamp``, ``close_rate`` and ``close_fill`` and forms
R = stamp + 2F(e) + 128 with F(e) = 456 + 16e, modulo 2^16, from the
specification's numbers rather than the RTL's constants. The timing
assumptions of ``buf_order`` are restated in terms of this R:

* a frame closes 202 to 1296 cycles before its R,
* its R is at most 1296 cycles after that of every frame still held,
* a frame still in CHECK at R - 20 gets its ``check_done`` in that cycle,
  the last one before its release slot at Z = 32.

With the assumptions of ``buf_ownership`` it proves for every closed frame:

* the buffer's release time register equals R,
* ``decode_deadline`` pulses at ``time_now`` = R - 200 while the frame is in
  DECODE, and at no other time,
* ``check_start`` names the buffer at R - 170 with the frame's rate as
  ``check_rate``, and at no other time,
* ``release_start`` names the buffer at R - (3Z/8 - 1) - 8, which is R - 19
  at Z = 32, with the frame's rate and fill flag, and at no other time,
* the buffer is FREE in the cycle after R,
* a close that enters DECODE has its R 200 to 1296 cycles after that of
  every frame still held.

The last property rests on the guard comparing with the last kept frame
only. The strengthening assertions tie the guard's registers to the wrapper's
R of that frame and prove that every other held frame is 200 to 1296 cycles
older. ``close_rate`` is free, so rates above 8 are covered by the same formula.

Decoder issue
~~~~~~~~~~~~~

``formal/dec_scoreboard.sv`` joins ``nyk_dec_issue`` and ``nyk_dec_frame``.
The write lanes are left out. Their status, the commits and the row ends are
free inputs, under these rules:

* a lane ends only rows it was given,
* a lane holds at most twelve rows from the row's queueing to its row end,
  and its ``rows_full`` is high whenever it holds twelve,
* a commit names a column below 36,
* a buffer enters DECODE with ``decode_start`` and leaves it the cycle after
  its ``decode_done``, and a frame's ``decode_start`` finds no row of the
  buffer on either lane.

``dec_lanes`` proves the lane rules and the empty lanes at ``decode_start``
on the whole decoder, so the two proofs form an assume-guarantee pair. The
buffer's part of the last rule is assumed in both. The lane's ``rows_full`` counts only the eight entries of its queue, and a row
leaves the queue four cycles before its row end, so the bound is twelve and
not eight.

The wrapper keeps its own pending bit for each buffer and column, set when a
pair that reads the column issues and cleared by the commit of its
write-back. It proves that no pair issues while one of its columns is
pending, that a row of a frame is never queued on one lane while the other
lane still holds rows of that frame, that one row is queued a cycle, and
that a frame issues no further pair from the cycle of its
``decode_deadline``. With one lane a frame, the two write lanes never write
one buffer at the same time.

Decoder lanes and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/dec_lanes.sv`` wraps the whole ``nyk_dec``: the issue stage, the
datapath, both write lanes, the frame state, the rotation table and the check
engine. The posteriors, the check engine's inputs and the rotation lookup are
free. The datapath values fall out of the cone of influence except through
each lane's row check, so the two registers that form ``row_end_ok``
(``row_nonzero_reg`` and ``row_unsteady_reg``) are cut with ``cutpoint`` and
are free in every cycle. A row may therefore pass or fail its check at any
time, and early stop may end a frame after any iteration. The frame inputs
follow ``nyk_buf``:

* a buffer enters DECODE with ``decode_start`` and leaves it only in the
  cycle after its ``decode_done``,
* at most three buffers are in DECODE,
* a frame's rate is at most 8 and does not change while it is in DECODE,
* ``decode_deadline`` pulses only for a buffer in DECODE, never in the cycle
  of its ``decode_start``. Because a frame closes at least 202 cycles before
  its release time, its decode starts before R - 200.

``decode_slot``, ``decode_age`` and ``cfg_early_stop`` are free.

The wrapper counts the rows of each buffer on each lane from the cycle a row
is queued to its row end. It proves:

* no lane gives write control with an enable for a buffer in the cycle of
  that buffer's ``decode_done``, and ``decode_done`` names only a buffer that
  is decoding,
* a lane ends only rows it was given, holds at most twelve rows and raises
  ``rows_full`` whenever it holds twelve,
* every commit names a column below 36,
* a frame's ``decode_start`` finds no row of its buffer on either lane.

The strengthening assertions tie the wrapper's counts to the lane's queue
(head, tail and count), to the row ends in its three write-back stages and in
``row_end_valid``, and to the frame's outstanding count. A pair in write-back
always belongs to a row that is still counted. Since ``decode_done`` follows
a cycle in which the frame has no row outstanding, no write of the frame can
be in write-back then.

``dec_drain.sby`` reads the same wrapper with ``DRAIN`` defined. Once a frame
is past its ``decode_deadline`` and no row of it is left in its lane's queue,
its ``decode_done`` comes within 7 cycles. The last row end reaches the frame
state 4 cycles after the row leaves the queue, ``decode_done`` follows a cycle
later, and a frame can wait behind two lower-numbered frames that complete in
the same cycle. The bound is exact, because with 6 cycles a BMC run finds a
counterexample at step 12. The time from the deadline until the lane's queue
holds no row of the frame is not proved (see below).

Line framer
~~~~~~~~~~~

``formal/enc_period.sv`` wraps ``nyk_enc_line`` with every input free,
including the policy inputs, the buffer status and the read data. It proves
that the first beat is on the line 4 cycles after ``rst`` falls, that each
later frame starts F(e) = 456 + 16e cycles after the one before, e being the
rate on the earlier frame's first beat, and that ``m_code_valid`` is high for
the first 8 + (28 + e)Z/16 cycles of a frame and low for the rest of F(e).
Reset is held in the first cycle only. In simulation ``a_first_frame`` is
disabled while ``rst`` is high, so a reset that comes again before the first
beat times that beat from its own end (``top_reset_repeated``,
``top_reset_repeated_gaps``).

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
   * - ``csr_reset``
     - ``rvalid_reg`` and ``bvalid_reg`` each kept through reset (the
       response is still up after it), ``ar_held_reg`` and ``aw_held_reg``
       each kept through reset (the ready stays low after it),
       ``s_axil_arready`` not gated by ``rst``, THRESHOLD[3] reset to 0x0C53,
       and the HYSTERESIS shadow reset to 0x0008. The state before the first
       reset is free, so each fault already fails on that reset, at step 0
       or 1, except the shadow fault, which a read finds at step 3.
   * - ``csr_counter``
     - a counter that wraps (a count that reaches 0xFFFFFFFF and wraps on
       the next event), a clear that drops the increment of its cycle, a
       snapshot of the count without the registered increment, CLEAR not
       registered with the increments, FRAMES_SENT fed by the fill event,
       and counter reads from the neighbouring counter (counterexamples at
       steps 1 and 2)
   * - ``buf_ownership``
     - slot pick always slot 0, a slot not freed by ``decode_done``, and
       write control registered for a buffer in WAIT as well as DECODE (each
       leaves the induction undecided, and 10-cycle BMC runs of the first and
       the last find counterexamples at steps 4 and 5)
   * - ``buf_order``
     - a RELEASE buffer that is never freed, and a RELEASE buffer freed at
       its release slot (the induction fails on the assertion that a freed
       buffer was released). With the spacing guard off, the base case
       fails at step 3 on the spacing of kept frames and on the close that
       should have been dropped.
   * - ``buf_release``
     - L(e) from the rate stored for the buffer's previous frame instead of
       ``close_rate``, an L(e) step of 16 instead of 32, a release time one
       cycle late, the release slot one cycle late, the check slot one cycle
       early, ``release_rate`` taken from the check pulse, and
       ``decode_deadline`` at the check slot. The first three leave the
       induction undecided, and a 6-step BMC run finds each at step 3. The
       two slot faults fail at step 1, and the last two leave the induction
       undecided. With the spacing guard off, the induction fails on the
       spacing of kept frames and a 6-step BMC run finds it at step 3.
   * - ``dec_scoreboard``
     - the bank B column left out of the hazard, and the lane choice ignoring
       ``frame_busy``
   * - ``dec_lanes``
     - a frame counted as busy only with two rows outstanding (the induction
       fails on the write rule, and an 18-step BMC run finds a
       ``decode_done`` at step 5 while a row of the frame is still on its
       lane), a row end for every pair (the induction fails, and a 16-step
       BMC run is too short to reach a row's second write-back), and the row
       end's buffer taken one write-back stage early (BMC counterexample at
       step 8)
   * - ``dec_drain``
     - a frame past its deadline not taken as ready to complete (BMC
       counterexample at step 11)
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
* The decoder's drain after ``decode_deadline`` up to the point at which
  the frame's lane holds no queued row of it. The buffer needs
  ``decode_done`` no later than 29 cycles after the deadline pulse, because
  it decides the frame's move to CHECK in cycle R - 171. After the deadline no
  row of the frame issues (``dec_scoreboard``) and the last 7 cycles are
  proved (``dec_drain``), but the rows ahead of the frame's last row on its
  lane must still be written back, and the proof would need a bound on how
  far a lane falls behind the issue stage. The Q store alone bounds that
  backlog at 32 pairs, which is too many.
  ``done_by_check_slot`` in ``nyk_dec_checker`` checks the drain in
  simulation, with the buffer's limit of 29 cycles.
* The lane's data: the posteriors it writes, its row checks (cut in
  ``dec_lanes``) and the datapaths.
* The two ends of the release time. ``buf_release`` takes ``close_stamp``
  as given, so that ``nyk_sync`` stamps a frame with the cycle of its last
  LLR is not proved, and neither are the cycles from ``release_start`` to
  ``m_info_tlast`` in ``nyk_out``. The top-level tests measure L(e) from
  the last LLR to ``m_info_tlast`` for every rate.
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
   * - ``csr_reset``
     - ``a_ready_reset``, ``a_valid_reset``, ``a_tables_reset``
       (``nyk_csr_checker``)
   * - ``csr_counter``
     - No SVA. The register unit bench (``dv/unit/enc/tb_csr.sv``) compares
       every counter read with its own reference and saturates
       CORRECTED_BITS with 14-bit increments.
   * - ``buf_ownership``
     - ``one_state``, ``slots_busy_exact``, ``col_to_fill``,
       ``lane_to_decode``, ``dec_read_owner``, ``chk_read_owner``,
       ``out_read_owner`` (``nyk_buf_checker``), ``slots_apart``
       (``nyk_dec_checker``)
   * - ``buf_order``
     - ``leaves_in_order``, ``release_time_check``, ``free_after_release``,
       ``kept_apart`` (``nyk_buf_checker``)
   * - ``buf_release``
     - ``deadline_time``, ``deadline_given``, ``check_time``,
       ``release_time_check``, ``free_after_release``, ``kept_apart``
       (``nyk_buf_checker``)
   * - ``dec_scoreboard``
     - ``read_after_write_a``, ``read_after_write_b``, ``lanes_apart``,
       ``one_lane_a_frame`` (``nyk_dec_checker``)
   * - ``dec_lanes``
     - ``write_lane0_before_done``, ``write_lane1_before_done``,
       ``done_once`` (``nyk_dec_checker``)
   * - ``dec_drain``
     - ``done_by_check_slot`` (``nyk_dec_checker``), which checks the whole
       drain
   * - ``enc_period``
     - ``a_frame_period``, ``a_frame_beats``, ``a_first_frame``
       (``nyk_enc_checker``)
   * - ``out_flag``
     - ``tuser_from_check``, ``uncorrectable_event``, ``frame_length``
       (``nyk_out_checker``)
   * - ``check_flag``
     - No SVA. The decoder unit benches (``dv/unit/dec/check.py``) compare
       the flag of every checked frame with the model's final syndrome.

Carrier-phase recovery
----------------------

The proofs of ``nyk_cpr`` read the RTL unchanged, at the block's own widths,
with reset held in the first cycle and every other input free unless an
assumption is listed. ``rst`` stays free after the first cycle, so a reset
can come at any time. The run times are from one run of ``make formal`` with
the six proofs on a loaded machine. On their own each takes 4 to 12 s. After
the rotator's rings and the split table products, ``cpr_latency``,
``cpr_window`` and ``cpr_boundary`` were run again and proved, in 9 s, 5 s
and 12 s.

.. list-table::
   :header-rows: 1

   * - File
     - Top
     - Engine
     - Result
     - Run time
   * - ``cpr_latency.sby``
     - ``nyk_cpr``
     - abc pdr
     - Proved, unbounded
     - 22 s
   * - ``cpr_window.sby``
     - ``nyk_cpr_bps_window``, two test phases
     - smtbmc k-induction
     - Proved, induction depth 4
     - 15 s
   * - ``cpr_boundary.sby``
     - ``nyk_cpr_rotate``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 14 s
   * - ``cpr_frame_fix.sby``
     - ``nyk_cpr_frame_track``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 4 s
   * - ``cpr_csr_counter.sby``
     - ``nyk_cpr_csr``
     - smtbmc k-induction
     - Proved, induction depth 3
     - 13 s
   * - ``cpr_csr_reset.sby``
     - ``nyk_cpr_csr``
     - abc pdr
     - Proved, unbounded
     - 29 s

Fixed latency
~~~~~~~~~~~~~

``formal/cpr_latency.sv`` wraps the whole block and keeps its own line of
64 ``s_sym_valid`` values, cleared by reset. It proves that ``m_sym_valid``
is low in every cycle with ``rst`` high and otherwise equals ``s_sym_valid``
of 64 cycles earlier, low when a reset came in between. The stage valids are
proved on the same line: ``nco_valid`` at 6 cycles, both searches'
``estimate_valid`` at 27 and ``rot_valid`` at 32. The datapaths fall out of
the cone of influence, so no cut is needed.

Window sums
~~~~~~~~~~~

``formal/cpr_window.sv`` wraps ``nyk_cpr_bps_window`` with two test phases
and full 9-bit metrics. WINDOW is free over all 16 values, the ones the
register refuses included. The wrapper keeps its own 17-tap delay line, with
only the valids reset, and proves that in every cycle t + 3 the sum of each
test phase equals the sum of the valid taps at most W from the centre in
cycle t, with W held in t, and that ``window_valid`` is the centre tap's valid
of cycle t. Resets and changes of W come at any time.

The wrapper adds its taps in threes and then in two halves. No partial sum
can overflow (17 x 511 is below 2^14), so the order does not change the
sum, and it lets the solver match the adder tree. With a plain running sum
the same induction took over a minute at two phases. The strengthening
assertions tie the wrapper's valids to the unit's and the metric of every
valid tap to the unit's tap. Invalid taps are never compared, because the
unit does not reset its metrics. Sixteen test phases prove in about two
minutes, so the file runs at two.

Correction boundary
~~~~~~~~~~~~~~~~~~~

``formal/cpr_boundary.sv`` wraps ``nyk_cpr_rotate``. The decision inputs are
free in every cycle, with any ``header_age`` from 0 to 63, any fixes and
pulses back to back, which covers every sequence the tracker can send. K
follows the pulses as ``nyk_cpr_phase`` forms it: reset clears it and a
pulse held in d - 1 is added from cycle d. The rotated symbols are cut
(``cutpoint`` on each slot's ``symbol_reg``), so ``rot_data`` is free and the
multipliers drop out.

The wrapper follows one beat c, picked by a free input when the beat is at
the oscillator output (c + 6), and proves:

* the beat's coarse quarter turn is a >> 4, with a = (P + 16K - 8) mod 64
  and P and K held in c + 28, or 0 with ENABLE 0,
* in c + 64 the beat leaves with its own valid, and a valid beat leaves as
  its ``rot_data`` of c + 32 turned by F, where F is the sum modulo 4 of the
  fixes of every pulse held from c + 28 to c + 62 about a header starting at
  or before beat c. Slots 0 and 1 are left out when the header starts in
  slot 2 of beat c itself. F is 0 with ENABLE 0.

A pulse held in d - 1 is in that range for exactly the beats from h to
d - 29 that reach the fix stage in cycle d or later. These beats read the old
K, and the beats from d - 28 on carry the fix in K instead. Every beat
therefore takes each fix exactly once, and no beat before the header takes
it. Because F is compared as a sum, a fix taken twice is found as well. The
strengthening assertions hold the watched beat's valid, enable, data, coarse
turn and running fix at every stage it passes. In the unit's two rings they
hold its enable and data in the entry it was written to, with each pointer
one-hot and as many entries on from that entry as cycles have passed.

Tracker corrections
~~~~~~~~~~~~~~~~~~~

``formal/cpr_frame_fix.sv`` wraps ``nyk_cpr_frame_track``. Its inputs from
the pattern and word units (distances, turns, fills, ages, readings) and the
settings are free, so every output of those units is covered. The only
assumption is that a valid reading has CURRENT and NEXT at 8 or less, as the
word unit passes no other word. The wrapper counts the valid beats since
the last header decision (a candidate or a found header) and proves that a
decision pulse with a nonzero fix:

* marks a header and was decided on a valid beat,
* comes from HUNT only as a candidate with HUNT set,
* otherwise comes from LOCKED with CORRECT set, and its header lies
  456m + 16r valid beats after the last header, with m from 1 to 5 and r from
  0 to 8m. These are the positions expected or searched with up to four
  missed headers in between.

PROVISIONAL therefore never corrects. The strengthening assertions bound the
rates by 8, the misses by 4 (0 out of LOCKED) and the position register by
the frame length (by F(8) while searching), and show that out of HUNT the
position counts from a point a whole number of missed frames after the last
header.

Registers
~~~~~~~~~

``formal/cpr_csr_counter.sv`` is the codec's counter proof for the eight
counters of ``nyk_cpr_csr``, with counter k at 0x100 + 4k fed by its event in
the order of the register map. Counts and snapshots start free, saturation at
0xFFFFFFFF, SNAPSHOT, CLEAR and the event of the command's own cycle follow
the specification, and every counter read answers OKAY with the modelled
snapshot. ``formal/cpr_csr_reset.sv`` proves the reset rules:

* the three readies, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low
  in every cycle with ``rst`` high, so no transfer is accepted in reset, and
  the readies are high in the first cycle after it,
* after a reset no response comes before a new access of its channel is
  accepted, and half a write held at the reset is dropped,
* in the cycle after a reset the settings, IRQ_ENABLE, IRQ_STATUS, the
  registered STATUS fields and every counter and snapshot hold their reset
  values,
* a read before the first write since the reset answers OKAY with the reset
  value of ID, CONTROL, LEVEL, WINDOW, LOOP_GAIN, HEADER_CONFIG, IRQ_ENABLE,
  COUNTER_CONTROL and the eight counters.

Planted faults
~~~~~~~~~~~~~~

Each proof was run against one-line faults in a copy of the RTL under
``build/``, and each run failed. Where only the induction fails, SymbiYosys
reports the proof as undecided, which ``make formal`` counts as a failure.

.. list-table::
   :header-rows: 1

   * - Proof
     - Planted fault
     - Result
   * - ``cpr_latency``
     - output valid kept through reset, output valid not gated by ``rst``,
       lookahead one stage short
     - counterexamples at steps 1, 0 and 64
   * - ``cpr_window``
     - window one tap narrower, valid line not reset, centre valid from the
       tap before, one phase's halves summed from the groups of phase 0
     - reset fault at step 1. The others fail the induction, and BMC finds
       them at steps 4, 11 and 4
   * - ``cpr_boundary``
     - fix taken by the beat that read the new K, header's first beat left
       out, slot 1 fixed in a header starting in slot 2
     - the induction fails on the running fix. BMC without the
       strengthening finds a wrong output beat at step 59 for each
   * - ``cpr_boundary``
     - the ring before the estimate or the lookahead's ring one entry short
     - the induction fails on the ring's pointer
   * - ``cpr_frame_fix``
     - fix on a failed confirmation, known position one beat late, slip
       corrected with CORRECT off, search without the 16-beat step, wrong
       position after a missed searched header
     - the induction fails on the property (first, third and fourth) or on
       the position invariant. Lock needs over 900 cycles from reset, so no
       BMC was run
   * - ``cpr_csr_counter``
     - clear a cycle early, SLIPS_X fed by the slip of Y, a wrapping count,
       snapshot without the registered event
     - counterexamples at steps 1 and 2
   * - ``cpr_csr_reset``
     - LEVEL reset to 31, ``s_axil_arready`` not gated by ``rst``,
       ``rvalid_reg`` kept through reset
     - counterexamples at steps 0 and 1

Not proved
~~~~~~~~~~

* The arithmetic of the oscillator, the test rotations, the metrics, the
  argmin, the unwrap and the fine rotation. The top-level and unit tests
  compare them bit for bit with the model.
* The window sums of test phases 2 to 15. They are further instances of the
  same loop as phases 0 and 1.
* The pattern and word units, and the choice of the expected rate. The
  tracker proof allows any rate from 0 to 8 in each frame, so it does not
  show that the tracker expects the rate the control word announced.
* The sideband (HEADER, HEADER_SLOT, SLIP and ACQUIRED marks) and the
  counters' events from the tracker.
* Liveness, as for the codec.

Simulation checks
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Checker assertions
   * - ``cpr_latency``
     - ``a_valid_reset``, ``a_fixed_latency``, ``a_stage_valid``,
       ``a_search_valid`` (``nyk_cpr_checker``)
   * - ``cpr_window``
     - ``a_window_sum``, ``a_window_valid`` (``nyk_cpr_window_checker``)
   * - ``cpr_boundary``
     - ``a_correction_boundary``, ``a_quadrant_x``, ``a_quadrant_y``
       (``nyk_cpr_checker``)
   * - ``cpr_frame_fix``
     - ``a_fix_at_header``, ``a_fix_cause``, ``a_candidate_in_hunt``,
       ``a_header_expected`` (``nyk_cpr_checker``)
   * - ``cpr_csr_counter``
     - ``a_counter_read`` (``nyk_cpr_csr_checker``). Saturation is not
       reached in simulation.
   * - ``cpr_csr_reset``
     - ``a_ready_reset``, ``a_valid_reset``, ``a_settings_reset``,
       ``a_interrupt_reset``, ``a_reset_read``, ``a_b_after_request``,
       ``a_r_after_request`` (``nyk_cpr_csr_checker``)
