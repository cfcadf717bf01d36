Nanyuki-FEC top-level test plan
===============================

The top-level testbench (``nyk_fec_tb``) drives the block only through its
ports and checks it against the specification and the reference model. It is
SystemVerilog with plain classes, mailboxes and tasks, and runs in Verilator
with assertions on and a random initial state.

Testbench
---------

The testbench models what sits around the block:

* The peer transceiver. Its transmitter is a separate implementation of the
  frame format and the code. It encodes from the code table through the
  inverse of the core parity block, so it does not lean on the dual-diagonal
  structure, and checks H.c = 0 at every rate before the run starts. It has
  its own rate policy with the four-frame countdown, a scripted request and
  scripted fill frames. Its receiver records our ``m_code`` stream. In
  follow mode it also reads REQUEST from our own headers, takes a new value
  after three consecutive accepted words and changes its rate with the
  four-frame countdown, which closes the rate loop through our estimator.
* An AWGN channel with an SNR trajectory over the peer's frames and a 16QAM
  max-log demapper with a programmable scale error, giving 5-bit LLRs. Per
  frame it can also send all-zero LLRs, saturated LLRs of either sign,
  corrupted control words (the same payload bits flipped in both copies),
  a corrupted alignment word (12 bits flipped), a one-beat slip, or both
  control-word copies replaced by a valid word naming the previous rate. In
  loopback mode the channel carries our own ``m_code`` back to ``s_llr``.
* An ``s_info`` source with random gaps, idle windows and framing errors
  (early and missing tlast). The block applies the backpressure. A case can
  set ``s_info_tuser`` on any beat of any frame, cut a frame after k beats
  and restart with a marked first beat, and hold ``s_info_tuser`` high while
  ``s_info_tvalid`` is low. Otherwise ``s_info_tuser`` is low.
* A firmware model on AXI4-Lite with random delays between the address,
  data and response channels and a check of read data and responses. Case
  files name registers through ``sw/nyk_fec_regs.h``, so a name the header
  lacks fails the run, and accesses can be placed on an exact cycle.

A case with a ``shape`` section runs in the shaped line order. The firmware
model writes SHAPE_OFFSET and then SHAPE (SHAPED, and PRIOR from the
composition unless the case gives one), and the case can add later writes
of SHAPE on exact cycles. The peer sends shaped data frames from the frames
that the case names, and both the peer and the ``s_info`` source fill
information columns 0..13 with constant-composition blocks of W ones per
N = Z/2 bits, so that the amplitude lanes carry the biased bits that the
distribution matcher would send. The peer builds the shaped order in its own
code, apart from the model. Fill frames stay in the standard order.

Each run writes its traces to its own folder under ``build/top``: every
``s_llr`` beat, every ``m_info`` beat, every ``m_code`` beat, every accepted
``s_info`` beat, the CSR transactions and the peer's frames. Cycle numbers
start at zero in the first cycle after ``rst`` falls and restart at every
reset, so each reset starts a new trace segment and a segment is checked on
its own.

Checks in the simulation:

* Ready outputs, valid outputs and ``irq`` are low in every cycle with
  ``rst`` high, and the valids and ``irq`` are low in the first cycle after
  reset.
* No unknown value on the outputs after reset. Verilator is two-state, so
  this check only bites in a four-state simulator. The random initial state
  stands in for it in Verilator.
* AXI4-Lite responses are held until taken, and no response comes for an
  access that a reset cut. ``m_info`` frames are unbroken, 24Z/64 beats
  long, with one ``tuser`` per frame.
* Every enabled read and write address of the RAM wrapper is below its
  depth (``nyk_ram_checker``, bound in every top-level and unit run).
* The bound unit checkers (ownership, scoreboard, slots, handshakes, the
  abort of a losing copy before the next frame's start, every write landed
  by its frame's ``decode_done``, ``decode_done`` at most 29 cycles after
  the deadline, kept frames released at least 200 cycles apart
  (``kept_apart``), both information slots sending for at most 3 cycles at
  once (``a_sending_overlap``)) run in every test.
* Watchdogs fail the run when ``m_code_valid`` does not rise within 64 cycles
  of reset or stays low for a frame period, when ``s_info`` is refused for
  three frame periods, when an AXI4-Lite access is not answered within 256
  cycles, and when ``m_info`` stays idle longer than the scenario allows
  while the peer still sends.

Checks on the traces (``dv/scripts/check_top.py``):

* Receive. The model predicts every delivered frame from the ``s_llr``
  trace. Each must appear exactly once, in stamp order, with ``tlast`` at
  stamp + L(e), with every information bit and the whole ``tuser`` (rate,
  iterations, uncorrectable flag) equal to the prediction. No other frame may
  appear. A frame the model finds correctable must also carry exactly the
  data that was sent, and a zero or saturated frame that is delivered must
  be flagged. A close that the model drops by the release spacing rule must
  raise a frame drop within 2 cycles and never enter DECODE (the model's own
  rule is tested by ``model_spacing``).
* Latency. The release latency of every delivered frame is reported by
  rate and must equal L(e).
* Stopped frames. Below Z = 256 every locked frame is closed only when the
  next burst's header arrives, so it may reach R - 200 before it finishes
  decoding and is then stopped after a whole row. A delivered frame that
  differs from the prediction is accepted as stopped only when its
  ``tlast`` and rate are as predicted, it reports fewer
  iterations than predicted, and the state after some whole row of the
  layered schedule with exactly those complete iterations gives the
  delivered information bits and flag. Every other difference fails. Stopped
  frames are counted in FRAMES_STOPPED, and their delivered iterations and
  the corrected bits of the matching row states replace the prediction in
  ITERATIONS, CORRECTED_BITS and the summary. An unflagged stopped frame
  must carry the data that was sent. A fill frame leaves no beat, so a fill
  frame below full size only widens the counter ranges, from the row
  states before its predicted last iteration up to the full decoding.
* Decode slack. With the case option ``schedule_slack`` the frame buffer's
  border signals (close, decode start and done, deadline, check start) are
  traced, and each frame's decode completion before R - 200 is compared
  with ``model/schedule.py`` run on the same stamps, rates and iterations.
  The model's slack is a lower bound, so a frame whose RTL slack is below
  it fails, as does a frame dropped, stopped or closed late.
* Transmit. The ``m_code`` stream is cut into frames, each with an alignment
  word or its complement, two equal valid control words, N(e) beats in
  consecutive cycles and frame starts F(e) apart. After descrambling, H.c = 0
  at the frame's rate, computed from the table independently of the model.
  Data frames carry the accepted information frames in order (the framing
  rules of ``model/nyk/framing.py``, start mark included, are applied to the
  ``s_info`` trace), fill frames carry the next
  24Z bits of the fill sequence, whose state restarts at each reset and
  holds through data frames, and they are only sent when no complete
  information frame has been waiting for 200 cycles.
* Shaped line order. SHAPE and SHAPE_OFFSET are followed from the effect
  cycle of every accepted write. Each received data frame is modelled with
  the SHAPED and PRIOR in force 16 cycles before its header's test beat. A
  write that takes effect less than 16 cycles before or after the test
  leaves both settings open, and the delivered frame must then match the
  outcome of one of them. The model sorts the LLRs back into columns, skips
  the descrambling of the amplitude lanes, adds the prior to them and
  counts corrected bits without it. The decoder's input LLRs are not traced,
  so they are checked through the delivered bits, ``tuser`` and
  CORRECTED_BITS of the model's decoding, which a wrong LLR changes only
  near the threshold. The prior cases run there, and a prior off by one
  fails ``shaped_prior`` in 11 checks (tried on a copy of its traces). Each of our data frames is read in the order that SHAPED
  gives 4 cycles before its first beat, and must give H.c = 0 in NumPy after
  that order and the masked scrambler are undone. A frame found in the
  other order fails with its own message. While SHAPED is 1, every estimate
  is the model's less SHAPE_OFFSET, saturated, with both registers taken in
  the update cycle. The true Es/N0 of a shaped peer frame is the mean
  energy of its own symbols over the noise density, and shaped and standard
  frames are scored apart.
* Rate policy. The first frame after reset is at rate 8. Countdowns run 3, 2,
  1, 0 with CURRENT and NEXT held, the frame after COUNTDOWN 0 takes NEXT,
  and the rate never changes otherwise. A frame outside a countdown
  announces the target when it differs from the current rate. The target
  comes from CONFIG writes (forced mode) and from the peer requests that the
  model accepts (follow mode). Each frame outside a countdown must announce
  exactly the target in force 4 cycles before its first beat. A CONFIG write
  acts from the cycle after its effect cycle. A peer request is in force no
  earlier than the LLR that completes it in the model and no later than 16
  cycles after it, and STATUS reads bound it more tightly. A decision inside
  a change's bounds may take either value. REQUEST is 8 in every frame
  decided while the receiver is out of lock.
* Registers. A scenario can snapshot the counters and read them all. Each
  value must lie between the count of its events (from the model, the
  ``m_info`` and ``m_code`` traces and the framing rules) that surely came
  before the snapshot and the count that may have, with 400 cycles allowed
  either side for the block's pipeline. Counters read before any snapshot
  must be zero. A STATUS read is compared with the state of its handshake
  cycle. LOCKED must be exactly the lock state of the specification's lock
  timing, and TX_RATE, TX_NEXT and TX_PENDING exactly those of our frame
  decided last. RX_RATE and PEER_REQUEST must match a value that the model
  allows in that cycle, and OUR_REQUEST must be 8 out of lock. ``irq`` must
  stay low until the first enabled event and be high from 300 cycles after
  it.
* Estimator. The estimator model runs on the LLR trace for every received
  frame, with the lane classes and tables that the firmware wrote, and
  every ESTIMATE read, every STATUS.OUR_REQUEST read and the REQUEST field
  of every one of our headers must equal its prediction. The model's
  windows start and end where the specification puts lock and its loss,
  every locked frame closes 10 cycles after the test beat of the header that
  decides its length, and the recommender uses the table committed by the
  update cycle, 55 cycles after the pulse. EARLY_STOP is taken as sampled
  between a frame's length decision and its deadline.
* Rate loop. In follow mode the peer's accepted requests, its target at
  every frame decision and every CURRENT, NEXT and COUNTDOWN it sends are
  compared with the model, and every peer data frame after lock must be
  delivered at its rate at stamp + L(e).
* Firmware model. Cases with a ``firmware`` section also check a register
  model of every read, the exact AXI4-Lite response cycles, the forced
  policy frame by frame, the recommender against the committed tables, a
  chain of counter snapshots and clears against the scoreboard, and a
  three-valued model of IRQ_STATUS and ``irq``.
* Scenario expectations such as the least number of frames delivered,
  flagged or sent, the rates seen and the number of rate changes, so that no
  test passes by doing nothing.

Running
-------

``python3 dv/run_tests.py -k top_``, ``-k fw_`` and ``-k shaped_`` run every
test below.
``python3 dv/scripts/run_top.py NAME`` runs one, building the simulator once
per LIFT in ``build/top/z32`` or ``build/top/z256`` and rebuilding only when
a source changes. A test passes only when the simulation and the trace
checks both pass.

Tests
-----

Every test runs at LIFT = 32 on a fixed seed unless noted. Scenarios are in
``dv/tests/cases``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the common ones
     - Review case
   * - ``top_smoke_loopback``
     - Our own ``m_code`` looped back through a clean channel, forced
       rate 2/3, source with gaps
     - Every information frame comes back unchanged and unflagged
     - DR-06
   * - ``top_rate_e0``, ``top_rate_e2``, ``top_rate_e4``, ``top_rate_e8``
     - Peer at one rate e and requesting e, at an SNR near the rate's
       threshold, with a demapper scale error of 1.3 at e = 2 and 0.8 at
       e = 4. The cases at e = 0, 2 and 8 run at LIFT = 256 (12.9, 12.1 and
       10.7 dB), because below full size a frame closes only when the next
       burst arrives and may be stopped before its eighth iteration
     - Iteration counts up to eight and some uncorrectable frames match the
       model, no frame stopped, release at stamp + L(e), our transmitter
       moves to e
     - DR-01, DR-03, DR-04, DR-10
   * - ``top_forced_rate``
     - Forced rate 2 by firmware, then 6 during the countdown, a refused
       rate 9, a byte-strobed write, back to follow mode, unmapped and
       read-only accesses
     - The countdown is not altered by a target changed within it, SLVERR
       answers change nothing, STATUS shows the new rate
     - DR-12
   * - ``top_rate_mix``
     - Peer steps through rates 8, 0, 4, 1, 8, 2, 7, 0, 5 with fill frames,
       an SNR trajectory of 15 to 13.5 dB and back, changing requests, and all
       four announcements and the first new-rate header of the 1 to 8 change
       corrupted
     - Frames at every rate delivered on time, three frames in decode after
       the 2/3 to 6/7 step, our transmitter follows five request changes
     - DR-01, DR-02, DR-09
   * - ``top_backpressure``
     - Source offering beats almost every cycle
     - No information frame lost or repeated, no fill frame while data
       waits
     - DR-11
   * - ``top_framing``
     - Early tlast (at beats 5 and 0), missing tlast followed by a normal
       and by an early frame
     - Sent data follows the framing rules, FRAMING_ERRORS reads 4 and
       IRQ_STATUS bit 3 is set
     - DR-11
   * - ``top_start_mark_first``
     - ``s_info_tuser`` on the first beat of every frame and high in every
       idle cycle, gaps and an idle window
     - Every frame sent, FRAMING_ERRORS reads 0 and ``irq`` never rises
       with FRAMING_ERROR enabled
     - DR-11
   * - ``top_start_mark_mid``
     - Marks in mid-frame, on the tlast beat, on a one-beat frame, three in
       a row, in a discard, on the first beat after a missing tlast and on
       the tlast that would end a discard
     - Sent data and 16 framing errors as the model says, one per beat at
       most, FRAMING_ERRORS at two snapshots
     - DR-11
   * - ``top_start_mark_restart``
     - Source cut after 1, 6, 10 and 11 beats and restarted with a marked
       beat, twice in a row, under backpressure with the idle level high
     - Only the cut frames lost, 6 framing errors
     - DR-11
   * - ``top_start_mark_restart_z256``
     - LIFT = 256, source cut after 1, 47, 94 and 95 beats and restarted
       with a marked beat
     - Only the cut frames lost, FRAMING_ERRORS reads 4. A block that
       ignores the mark loses the restarted frame as well and fails here
     - DR-11
   * - ``top_start_mark_random``
     - Random restarts and marks added to a random case from
       ``dv/scripts/random_case.py --marks`` (seed 4446)
     - Every common check, counters through the counter chain and
       FRAMING_ERROR through the interrupt model
     - DR-11
   * - ``top_fill_errors``
     - Peer fill frames, fill frames and data frames with corrupted control
       words, a corrupted alignment word, a one-beat slip, our source idle
       for 6,000 cycles
     - No fill frame delivered, the slipped stream relocks, our
       transmitter sends fill frames while idle
     - DR-07
   * - ``top_zero_sat``
     - Six frames of all-zero LLRs, six of +15 and three of -16 in
       mid-traffic, peer at rate 4
     - Delivered frames among them flagged, the receiver relocks, no hang,
       our transmitter makes no rate change after the one to 4
     - DR-06, DR-08
   * - ``top_reset``
     - Registers changed, then a 5-cycle reset in mid-traffic with a
       transfer on every input port in the first cycle after it
     - Readies and valids low in reset, first-cycle write of IRQ_ENABLE and
       read of ID, every register and counter at its reset value, first
       frame at rate 8, traffic resumes
     - DR-11, DR-12
   * - ``top_smoke_z256``
     - LIFT = 256, peer at rate 8 at 11 dB
     - The common checks at full size
     - DR-01

   * - ``top_thru_down_z256``, ``top_thru_up_z256``
     - LIFT = 256, the peer holds each rate for five frames, stepping 8 to
       0 and 0 to 8, EARLY_STOP = 0
     - Every frame at eight iterations, latency L(e) at every rate, decode
       slack of every frame at least the schedule model's
     - DR-01, DR-02
   * - ``top_thru_jump_z256``
     - LIFT = 256, steps between 2/3 and 6/7 and random rate changes with
       fill frames, early stop on, 10 dB
     - As above
     - DR-01, DR-02
   * - ``top_thru_three_z256``
     - LIFT = 256, steps 8, 0, 8, 0
     - As above, with three frames inside their decode windows at once
       (DECODE itself never holds more than two, because the oldest frame
       finishes its eight iterations before the third closes)
     - DR-01
   * - ``top_thru_announce_z256``
     - LIFT = 256, all four announcements lost at three steps, once also
       the new frame's own word
     - Every frame delivered on time at its rate, no lock loss
     - DR-09
   * - ``top_thru_slip_z256``
     - LIFT = 256, a one-beat slip while two frames are in DECODE
     - One lock loss and relock, the slipped frame flagged, the frames in
       decode delivered on time
     - DR-07
   * - ``top_thru_zero_sat_z256``
     - LIFT = 256, all-zero and saturated frames in mid-traffic
     - Those frames flagged, relock, no hang, every other frame at eight
       iterations
     - DR-06, DR-08
   * - ``top_mc1``, ``top_mc1_z256``
     - Four lost announcements of 8 to 0 and back, then a forged valid word
       naming the old rate in the first new-rate header
     - Every frame delivered at its own rate and on time, lock held
     - MC-1
   * - ``top_loop_snr``, ``top_loop_snr_8db``
     - Peer in follow mode, SNR 9.5 (or 8 with scale 1.3) rising to 16 dB
       and back
     - Estimates, OUR_REQUEST and REQUEST bit-exact with the model, the
       peer's accepted requests and countdowns as predicted, every peer
       frame delivered, no close pulse inside the estimator's 128-cycle
       spacing
     - DR-05, R2-1, CR-6
   * - ``top_loop_follow``
     - Follow mode in both directions with scripted peer requests, 14 to 11
       to 14 dB
     - As above, and our transmitter follows six requests
     - DR-08
   * - ``top_loop_z256``
     - LIFT = 256, follow mode, 10 to 15 to 10 dB
     - As above, and every estimate within 0.3 dB after settling
     - DR-05
   * - ``top_idle_z256``, ``top_idle_7db_z256``, ``top_idle_14db_z256``
     - LIFT = 256, a peer sending fill frames only, at 8, 7 and 14 dB with
       demapper scales 1.0, 0.7 and 1.4
     - Estimates bit-exact and within 0.3 dB
     - DR-06
   * - ``top_idle_loopback``
     - Our idle transmitter looped back
     - Our fill frames carry the fill sequence
     - DR-06
   * - ``fw_header_spec``
     - None (a check of ``sw/nyk_fec_regs.h``)
     - Every address, field, reset value, event bit and counter of the
       header against this specification's tables
     - 
   * - ``fw_policy``, ``fw_policy_edge``
     - Follow to forced and back, forced rates written during a countdown
       and one cycle either side of the frame decision, refused and
       strobed writes
     - The countdown runs as specified, the target is sampled 4 cycles
       before a frame, SLVERR writes change nothing
     - DR-12
   * - ``fw_table``
     - Thresholds and hysteresis written one at a time in mid-traffic, then
       committed
     - Shadows read back, the recommender never sees a partial table
     - 
   * - ``fw_counters``, ``fw_counter_edge``
     - Snapshots and clears at every phase of a frame, and swept across one
       increment
     - Every counter against the scoreboard, a snapshot leaves out an
       increment of its own cycle and a clear keeps it
     - CR-7
   * - ``fw_irq``
     - Events with clears in their own cycle, enable changes
     - Sticky bits, W1C, the bit kept when set and cleared together, irq
       one cycle after IRQ_STATUS
     - 
   * - ``fw_settings``
     - HUNT_THRESHOLD, EARLY_STOP and LANE_CLASS changed in mid-traffic
     - Lock, iterations and estimates follow each setting from its write
     - 
   * - ``fw_reset_idle``, ``fw_reset_traffic``
     - Power-up, then resets of 1 to 30 cycles idle and with both inputs in
       mid-frame and frames in decode, and a transfer on every port in the
       first cycle after each
     - Every register at its default, the first frame a fill frame at rate
       8 four cycles after reset, framing errors as specified, relock
     - DR-11, DR-12
   * - ``fw_z256``
     - LIFT = 256, policy, counters, interrupt and a mid-traffic reset
     - As the tests above
     - 
   * - ``fw_fill_sequence``
     - An idle link across resets
     - The first fill beat after each reset and the sequence across fill
       frames
     - DR-06
   * - ``top_reset_hunt``
     - The receiver loses lock on zero frames at rate 4 and gets a one-cycle
       reset while it hunts
     - The rates return to 8 and delivery resumes
     - CR-11
   * - ``fw_reset_axi``
     - Resets that cut an AXI4-Lite access at every phase (read address
       taken, read response due or held, write address only, write data
       only, write taken, write response due or held, a write and a read
       both held, valids raised in the first reset cycle), lengths 1 to 6,
       registers changed before each
     - No response for a cut access, no valid in the first cycle after
       reset, a transfer on every port in that cycle, every register at its
       reset value and STATUS exact after it, first frame a fill frame at
       rate 8
     - 
   * - ``top_reset_minfo``
     - Resets in the cycle of the ``m_info`` tlast beat and of the beat
       before it, and one with frames in decode
     - No partial frame after reset, counters exact across the resets
       through snapshot chains, every predicted frame delivered
     - 
   * - ``top_reset_follow``
     - Forced rate 2, then a reset, further resets during our countdown and
       during two far-end countdowns (8 to 3, 3 to 7)
     - CONFIG, TX_RATE and PEER_REQUEST back at their defaults, our
       transmitter follows requests 5 and 1 after the resets, relock and
       delivery through the far end's rate change
     - 
   * - ``top_reset_loop``
     - Follow mode in both directions with two resets of our block
     - The far end's accepted requests across the resets (it falls back to
       8), every far-end frame after lock delivered on time
     - 
   * - ``top_loop_request_toggle``
     - Far-end REQUEST changing every frame, in pairs and in a three-frame
       cycle, with one run completed across a failed control word
     - Exactly one request accepted, our rate held at 8 and then changed
       once to 3, every decision exact
     - CR-16
   * - ``top_loop_request_edge``
     - Peer at 6/7 with its headers placed so that 17 completing LLRs land
       from 40 cycles before to 24 cycles after our frame decision, STATUS
       read every 5 cycles
     - Every change bounded to within 8 cycles, every frame announcing the
       target its decision saw
     - CR-16
   * - ``release_info_input``, ``release_info_input_z256``
     - Source offering nearly every cycle, idle windows, framing errors
     - ``s_info_tready`` never low with a free slot, every frame sent at
       t + 200 or later
     - 
   * - ``release_info_ready_z256``
     - The same traffic at LIFT = 256
     - ``s_info_tready`` low while both slots are full and rising exactly 2
       cycles after the last cycle of the frame that frees a slot
     - CR-14
   * - ``release_stopped``
     - EARLY_STOP off below full size
     - FRAMES_STOPPED through the counter chain, FRAME_STOPPED through the
       interrupt model
     - 
   * - ``release_axi_address``
     - Accesses with address bits 1:0 set and ``prot`` = 7
     - Register model, forced policy and counters as for aligned addresses
     - 
   * - ``release_frame_dropped``
     - Peer frames 300 cycles apart, against the input rule, without the
       bound checkers
     - Frames dropped exactly where the buffer rule says, FRAMES_DROPPED and
       FRAME_DROPPED, the other frames bit-exact
     - 
   * - ``release_misaligned_close``
     - Peer from rate 0 to 8 with four lost announcements and a spoilt
       alignment word, so that the receiver closes two frames 64 cycles
       apart
     - The first delivered with eight iterations, the second dropped and
       counted (FRAMES_DROPPED, FRAME_DROPPED, not FRAMES_RECEIVED), never
       in DECODE
     - CR-13
   * - ``release_spaced_fill``, ``release_spaced_z64``
     - The same with both closes fill frames, and a fill frame at rate 2
       released 192 cycles after a kept frame at LIFT = 64
     - The second close dropped and counted, FILL_FRAMES_IN counting only
       the kept frame
     - CR-13
   * - ``release_random_z32``, ``release_random_z64``,
       ``release_random_z128``, ``release_random_z256``
     - Random rates, requests, fill, SNR, header faults, source gaps and
       errors, counter snapshots and interrupts from
       ``dv/scripts/random_case.py``, the first top-level runs at LIFT = 64
       and 128
     - Every common check and the ``s_info_tready`` check
     - 
   * - ``timing_lock``
     - Peer at 6/7 with ten runs of five all-zero frames, so that the
       receiver loses lock and locks again ten times, STATUS read every 5
       cycles with the phase moved by one every 101 cycles
     - LOCKED exact at every read, reads in the cycle before and in the
       cycle of at least two lock changes each, ESTIMATE and OUR_REQUEST
       from windows that start at lock
     - 
   * - ``timing_status``
     - Forced rate changes every 2,600 cycles, STATUS read as in
       ``timing_lock``
     - TX_RATE, TX_NEXT and TX_PENDING exact at every read, reads in the
       cycle before and in the cycle of at least two of their changes each
     - 
   * - ``timing_lock_planted``, ``timing_status_planted``
     - ``timing_lock`` and ``timing_status`` without the bound checkers, on
       the RTL and on a copy with a planted fault from
       ``dv/tests/cases/planted_timing.csv`` (``rx_locked`` one cycle late,
       STATUS read one cycle late)
     - Pass on the RTL, and fail on the copy in the STATUS check
     - 
   * - ``shaped_rates``, ``shaped_rates_z256``
     - Shaped mode from reset (W = 5 of 16 at LIFT = 32, W = 37 of 128 at
       LIFT = 256). The peer steps through every rate at LIFT = 32 and
       through 5, 2, 7, 0, 3, 6 and 1 at LIFT = 256, and its requests move
       our transmitter through a similar sequence
     - Shaped frames delivered and sent at every rate listed, odd and even
       e, every one of our data frames H.c = 0 after the shaped order is
       undone
     - DM-01
   * - ``shaped_step_z256``
     - Steps between 2/3 and 6/7 at 14 dB in shaped mode with early stop
       off
     - Three frames in their decode windows at once, every frame eight
       iterations, slack against the schedule model
     - DM-01
   * - ``shaped_announce_lost``, ``shaped_announce_lost_z256``
     - Rate steps (8 to 0, 0 to 6 and 6 to 1 at LIFT = 32, 8 to 0 at
       LIFT = 256) whose four announcements all fail their CRC
     - Every frame after the late-learnt step delivered unflagged with the
       data that the peer sent
     - DM-01
   * - ``shaped_fill``
     - Shaped mode with peer fill frames from the fill sequence, a control
       word lost among them, and an idle source so that our transmitter
       sends fill frames
     - Fill frames received and sent in the standard order between shaped
       data frames
     - 
   * - ``shaped_prior``, ``shaped_prior_z256``
     - Shaped mode at rate 2/3 near its threshold, PRIOR 3 (W = 3 of 16)
       at 11.5 dB and LIFT = 32, PRIOR 2 (W = 37 of 128) at 11 dB and
       LIFT = 256
     - The delivered outcome matches the model with the prior, and the
       prior changes the outcome (iterations, corrected bits or flag) of at
       least 10 and 8 frames against the model without it
     - 
   * - ``shaped_regs``
     - Reads of SHAPE and SHAPE_OFFSET at reset and after writes with every
       strobe pattern, no strobe, a PRIOR of -1 and SHAPED cleared for one
       frame during traffic, and accesses next to the two addresses
     - Register model of every read, traffic across the setting changes
     - 
   * - ``shaped_write_timing``
     - Exact SHAPE writes whose effect falls 16 cycles before and 16
       cycles after a header's test beat, 15, 13 and 12 cycles before it
       and one cycle after it, and one cycle before and in the decision
       cycle of our frames
     - The firm cases take the setting exactly, the open ones match one of
       the two
     - 
   * - ``shaped_estimator_z256``
     - Shaped mode with W = 37 of 128 at a demapper scale of 0.85, 12 dB
       and then 9 dB on the grid, ESTIMATE read every 150 cycles
     - Every estimate equal to the model's less SHAPE_OFFSET
     - DM-05
   * - ``top_second_*``, ``fw_second_*``, ``shaped_second_rates``
     - The cases named, in the second simulator from an unknown or random
       start state, including every loop, idle and reset case and
       ``shaped_rates``
     - Every control output known after reset, and the checks above
     - 

Netlist runs
------------

``make gatelevel`` synthesizes the whole top at LIFT = 32 and runs
``top_smoke_loopback`` and ``top_reset`` on the netlist in the second
simulator from unknown values, with the same trace checks and the check that
every control output is known after reset. It runs outside CI, without the
bound checkers, which bind to RTL internals (``doc/gatelevel.rst``).

Unit benches
------------

The units with a testbench of their own (``nyk_enc``, ``nyk_csr``,
``nyk_sync``, ``nyk_dec``, ``nyk_est``) are checked bit for bit against the
model. The review cases added these directed tests:

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
     - Review case
   * - ``sync_forged_shorter``, ``sync_forged_longer`` (both sizes)
     - A step with four lost announcements and a forged old-rate word, and
       good alignment words planted inside confirmed frames. Every frame
       closes at its sent length, planted copies are aborted.
     - MC-1
   * - ``sync_late_copy`` (both sizes)
     - A losing copy aborted while a column of the other lane is pending
     - MC-2, CR-8
   * - ``dec_late_message`` (both sizes)
     - Two frames on one write lane with a 10-pair row followed by a 9-pair
       row, at least 20 rows taking the message one cycle after the merge
     - CR-4
   * - ``est_close_ends`` (both sizes), ``estimator_frame_end_spacing``
     - Frame ends 1 to 127 cycles after an honoured one, at least 136
       ignored pulses
     - CR-5
   * - ``enc_fill_model``, ``enc_unit_*``
     - The fill sequence in the model and the encoder
     - DR-06
   * - ``csr_unit``, ``csr_unit_seed2``
     - Cycle-exact register timing in every handshake order, the snapshot
       in its write's cycle, TABLE_COMMIT of all nine shadows
     - CR-7
   * - ``formal_proofs``
     - ``make formal`` without the check-flag proof, failing on any failed
       or undecided proof
     - DR-01, DR-03, MC-2
   * - ``equiv_buffer_mutants``
     - The miter proofs of mutants M21 and M29
     - 
   * - ``ram_bound_checker``
     - The RAM checker passes in-range accesses and stops on a read or
       write past the end
     - CR-3

The shaped line order has a loop bench of its own (``shape_loop_*`` in
``dv/unit/shape``). The encoder line feeds the receiver through a clean
channel in shaped mode, at every lifting size and at forced and followed
rates. The bench checks the amplitude and sign lanes of every data frame on
the line against the information bits sent, and every delivered frame
against the frame sent, with no frame flagged. Some amplitude ones are sent
with magnitude 1, so that the prior turns their sign, and CORRECTED_BITS
must stay zero because the count sees the LLRs without the prior.

The ``shape_loop_*_lost_*`` cases switch the forced rate with the control
words of every announcing frame sent inverted, so the receiver finds the new
length by itself. From 2/3 to 6/7 the frames end early. From 6/7 to 2/3 a
tentative copy is written beside the longer frame, and below Z = 256 the
bench requires that some standard column waited behind an amplitude or sign
column of the other lane.

Cover points
------------

Each cover point is counted in the run summary (``check.json``) and must be
reached by the test named. ``make coverage`` reads them from its own run of
the suite (the list is ``dv/coverage/cover_points.txt``), together with
every ``cover property`` of the bound checkers, each of which must be hit
at least once.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Frame delivered after eight iterations
     - ``top_rate_e2``, ``top_rate_e8``
   * - Uncorrectable frame delivered
     - ``top_rate_e8``, ``top_zero_sat``
   * - Frames delivered at rates 0, 1, 2, 4, 5, 7 and 8
     - ``top_rate_mix``
   * - Transmit rate change after a countdown
     - ``top_forced_rate``, ``top_rate_mix``
   * - Fill frame sent by our transmitter
     - ``top_fill_errors``
   * - Framing error counted
     - ``top_framing``
   * - Frame cut by a start mark, and a discard ended by one
     - ``top_start_mark_mid``, ``top_start_mark_restart``
   * - SLVERR response
     - ``top_forced_rate``
   * - Transfer on every port in the first cycle after reset
     - ``top_reset``
   * - Lock lost and regained
     - ``top_zero_sat``, ``top_fill_errors``
   * - Three frames inside their decode windows at once
     - ``top_thru_three_z256``
   * - Every rate at full size with eight iterations on every frame
     - ``top_thru_down_z256``, ``top_thru_up_z256``
   * - Peer rate change made on our request
     - ``top_loop_snr``, ``top_loop_z256``
   * - Shaped frames received and sent at every rate
     - ``shaped_rates``
   * - SHAPE written within 16 cycles of a header's test
     - ``shaped_write_timing``


Not covered here
----------------

Counter saturation (2^32 events) and the register block's reset rules with a
reset in any cycle are proved (``csr_counter``, ``csr_reset`` in
``doc/formal.rst``) rather than driven. The release spacing rule is driven
only through a receiver that has lost the rate at LIFT = 32 and 64, and no
test closes a frame near the held frame's release time, which the checks
treat as undecidable. The far end's rate loop is modelled by the testbench,
not by a second instance of the block.
