Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and read only the requirements and the plan. A second review of the plan
added cases R2-1 to R2-6, and the protocol models added MC-1 and MC-2. A
review of the landed RTL, its tests and its timing added the CR cases, and
the work on them added the cases found on the way. Each row gives the
failing case, its severity, the fix taken into the specification or the
design note, and the test or run that covers it. A cell reading "open" means
the covering test has not been built yet, and the known-issues list of the
README carries it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Without read and write orders a core row waits for the previous row's
       last write, and a lone frame at e = 5 needs about 1,088 cycles for
       eight iterations against a window near 1,030.
     - high
     - Per-row read and write orders in the code table, a per-column
       scoreboard, posteriors kept in their last rotation, last read to first
       write at most 9 cycles, and a cycle-level schedule model that must
       close the budget at every rate.
     - ``schedule_budget`` (schedule model), ``dec_step``,
       ``top_step_z256``, ``top_early_behind``, and at Z = 256 with every
       frame at eight iterations ``top_thru_down_z256``,
       ``top_thru_up_z256`` (every rate held in turn), ``top_thru_jump_z256``
       and ``top_thru_three_z256``, each frame's decode slack checked
       against the schedule model, ``make formal`` (``dec_scoreboard``)
   * - DR-02
     - With one write-back path a short extension group of one frame queues
       behind a long core row of another, and an e = 1 frame misses its
       deadline by 5 cycles under alternating rates.
     - medium
     - Two write lanes, each with its own Q store, included in the schedule
       model.
     - ``schedule_budget`` (rate-change sequences), ``top_thru_*`` (the
       RTL's slack of every frame at least the schedule model's for the same
       traffic)
   * - DR-03
     - A first-come check engine lets an early-stopping younger frame delay
       the check of an older frame past its output start.
     - high
     - Every frame's final check runs in a fixed slot at R - 170, which is
       also 30 cycles after its decoding deadline. Releases are at least 200
       cycles apart, so slots never overlap.
     - ``dec_early_behind``, ``top_early_behind``, ``make formal``
       (``buf_order``: CHECK exactly at R - 170, releases in order and on
       time)
   * - DR-04
     - A row of the next iteration issued before the early-stop decision can
       flip bits of a frame that was already a codeword.
     - medium
     - Groups issued before the decision are squashed.
     - ``dec_converge_sweep``; every decoder unit test checks that an
       early-stopped frame has a zero final syndrome
   * - DR-05
     - An Es/N0 table indexed by the moment ratio alone is off by 0.65 dB or
       more once the amplitude-bit class clips.
     - high
     - A two-input table indexed by the frame's log mean magnitude (less the
       tracked scale) and the tracked scale, which the moment statistics
       drive through a tracker (``doc/estimator.rst``).
     - ``est_*`` unit tests (bit-exact with the model), ``make accuracy``
       (worst error 0.25 dB over the grid), estimates bit-exact with the
       model in every top-level test, ``top_loop_z256``
   * - DR-06
     - Fill frames (the all-zero codeword) bias the estimator, and a dead
       subcarrier decodes to a clean all-zero frame.
     - high
     - Frame-synchronous scrambler after the header, a zero posterior
       decides 1, one odd-degree core row so the all-ones word is no
       codeword. Fill frames carry the x^23 + x^18 + 1 fill sequence, which
       runs on from one fill frame to the next.
     - ``model_code_check``, ``top_zero_sat``, ``top_thru_zero_sat_z256``,
       ``estimator_idle_source``, ``enc_fill_model``, ``top_idle_z256``,
       ``top_idle_7db_z256``, ``top_idle_14db_z256``,
       ``top_idle_loopback``, ``fw_fill_sequence``
   * - DR-07
     - A fill frame whose control word fails is taken as data and delivered
       as zeros.
     - high
     - Fill frames carry the complemented alignment word, and the frame type
       is decided by Hamming distance.
     - ``sync_fill``, ``top_fill_cw``, ``top_fill_errors``
   * - DR-08
     - An all-zero control word passes a zero-initial CRC and steps the
       transmitter to 6/7.
     - medium
     - CRC-16 with initial value 0xFFFF and final XOR 0x5A5A, so the
       all-zero and all-one words fail. A new request also needs three
       consecutive accepted words.
     - ``model_header``, ``top_zero_sat``, ``top_loop_*`` (the far end's
       three-word filter)
   * - DR-09
     - The four announcements and the new frame's own header are all lost,
       so the receiver uses the wrong length and loses about eight frames.
     - medium
     - An unconfirmed frame ends at the first of the nine lengths after
       which an alignment word is found.
     - ``receiver_model``, ``sync_announce``, ``sync_announce_lost``,
       ``sync_announce_lost_z256``, ``top_announce_lost``,
       ``top_thru_announce_z256``
   * - DR-10
     - The deadline path set the flag regardless of the syndrome.
     - medium
     - A stopped frame still goes through the final check, which alone sets
       the flag. The stop is counted apart.
     - ``dec_deadline_flag``
   * - DR-11
     - A reset while the source is mid-frame misframes every later frame.
     - medium
     - The encoder discards a partial frame that ends in an early tlast and
       resynchronises on tlast, counting a framing error.
     - ``enc_unit_z32``, ``enc_unit_z256`` (reset in mid-frame, early and
       missing tlast), ``top_framing``, ``top_reset``,
       ``fw_reset_traffic`` (resets of 1, 5, 17 and 2 cycles with both
       inputs in mid-frame and frames in decode)
   * - DR-12
     - Reset values of zero select 6/7 and zero thresholds.
     - medium
     - Reset transmits at 2/3 in follow mode with calibrated thresholds, and
       writes of a rate above 8 are refused.
     - ``top_reset`` (defaults after a reset in mid-traffic), ``csr_unit``
       (reset values, SLVERR for a rate above 8), ``fw_reset_idle``,
       ``fw_reset_traffic``, ``fw_policy``
   * - R2-1
     - At 10 dB a false CRC pass happens one to four times a second, and a
       wrong CURRENT cuts a 2/3 frame short or a wrong REQUEST steps the far
       transmitter to 6/7.
     - high
     - A frame whose control word carries an unexpected CURRENT is
       unconfirmed and its length is decided by the next alignment word. A
       new peer request needs three consecutive accepted words.
     - ``receiver_model``, ``sync_false_pass``, ``sync_false_pass_z256``,
       ``top_loop_*``
   * - R2-2
     - Column rotations kept per decode slot are overwritten by the next
       frame before the final check and the output of the first.
     - high
     - Rotations and iteration counts are kept per buffer, not per slot, so
       they last until the buffer is reused.
     - ``dec_slot_reuse``, ``dec_slot_reuse_z256``
   * - R2-3
     - The scoreboard looked only at the previous group, so a lone e = 1
       frame's row 0 reads columns that row 3 has not yet written.
     - high
     - Pending writes are tracked per column across every outstanding group
       of a frame, and one write lane serves a frame at a time.
     - ``schedule_budget``, ``dec_lone_e1``, ``dec_lone_e1_z256`` with the
       decoder checker's read-after-write assertions, ``make formal``
       (``dec_scoreboard``)
   * - R2-4
     - A single frame's moment ratio has a 0.37 dB standard deviation at
       6 dB, so about 40% of frames miss the 0.3 dB target.
     - medium
     - A scale tracker averages over frames, and each frame's estimate
       comes from its own mean through a two-input table
       (``doc/estimator.rst``).
     - ``make accuracy`` (estimator accuracy after the tracker settles),
       ``estimator_*`` model tests
   * - R2-5
     - A frame of unconfirmed length leaves the following frame's data
       without a buffer while its length is undecided.
     - high
     - From the expected end until the decision the stream is also written
       to a second buffer holding the frame that would begin there. The
       losing copy is discarded.
     - ``murphi_buffers`` (make model), ``sync_unconfirmed``,
       ``sync_unconfirmed_z256``
   * - R2-6
     - Two write lanes need two Q reads in one cycle from one Q store.
     - medium
     - Each write lane has its own 1R1W Q store.
     - ``schedule_budget``, ``dec_dual_lane``, ``dec_dual_lane_z256``
   * - MC-1
     - The protocol model found that if all four announcements of a change
       are lost and the first frame at the new rate has a control word that
       falsely passes with the old CURRENT, the frame is confirmed at the
       wrong length.
     - low
     - In LOCKED a confirmed frame ends at N(CURRENT) only when a good
       alignment word follows there. Otherwise the first of the nine lengths
       with a good word settles it, with a second buffer from the first
       shorter good word or from N(CURRENT), and its word stays accepted.
     - ``murphi_rate_signaling`` (make model), ``model_receiver``,
       ``sync_forged_shorter``, ``sync_forged_longer`` (both sizes),
       ``top_mc1``, ``top_mc1_z256``
   * - MC-2
     - The buffer model found that a grant for the next frame in the same
       cycle as the abort of a losing second copy finds no free buffer.
     - medium
     - Sync aborts the losing copy before the next frame's start.
     - ``murphi_buffers`` (make model), ``sync_announce_z256``,
       ``sync_unconfirmed_z256``, ``make formal`` (``buf_ownership``),
       ``sync_late_copy``,
       ``sync_late_copy_z256`` (checker rule ``a_abort_before_start``)
   * - CR-1
     - The estimator's per-frame products and sums missed 600 MHz by 17 ps,
       and each cut moved the miss to its next product or sum.
     - medium
     - A sequenced datapath: running sums for the moments and one multiplier
       that takes one Booth digit a cycle, so no step holds a multiply and
       the widest add is 27 bits. The estimate lands 55 cycles after the
       frame end, bit-exact as before.
     - ``est_*`` unit tests, estimates in every top-level test,
       ``make synth``
   * - CR-2
     - The unit-border flops of ``nyk_buf`` and ``nyk_dec`` drove 8Z-bit
       buses and their write selects into logic that used most of the
       cycle.
     - medium
     - The check engine and ``nyk_out`` register hard decisions at their
       read ports, and the decoder sends its write control one cycle ahead
       of the data, which ``nyk_buf`` registers. No schedule cycle moves.
     - ``make synth``, ``dec_*`` unit tests, ``top_thru_*``
   * - CR-3
     - Reads of the RAM wrapper can pass the end of its 48, 24, 18 and 36
       word arrays, giving X in simulation and any value in a netlist.
     - medium
     - A bound checker asserts that every enabled read and write address is
       below the depth, and the elaboration check fails on any warning not
       waived with a reason.
     - ``nyk_ram_checker`` in every test, ``ram_bound_checker``,
       ``make elab``
   * - CR-4
     - The decoder's write-back branch for a message that arrives one cycle
       after its merge was never exercised. It is reached when two frames
       share a write lane and a 10-pair row of one is followed by a 9-pair
       row of the other.
     - medium
     - Kept, and driven by a directed test compared bit for bit with the
       model.
     - ``dec_late_message``, ``dec_late_message_z256``
   * - CR-5
     - The estimator's rule that ignores frame ends closer than 128 cycles
       was never exercised.
     - low
     - The model holds the rule, and the unit bench takes its honoured
       pulses from it.
     - ``est_close_ends``, ``est_close_ends_z32``,
       ``estimator_frame_end_spacing``, ``top_loop_snr``
   * - CR-6
     - The estimate, the recommender's choice and our REQUEST were not
       compared with the model at the top level.
     - medium
     - The trace checker runs the estimator model on the LLR trace per
       received frame and compares ESTIMATE, STATUS.OUR_REQUEST and the
       REQUEST of our headers.
     - every top-level test, ``top_loop_*``
   * - CR-7
     - A counter snapshot became readable one cycle after its write took
       effect, so a read in cycle t + 2 saw the old snapshot.
     - low
     - The snapshot is taken in the write's own cycle.
     - ``csr_unit``, ``csr_unit_seed2``, ``fw_counter_edge``
   * - CR-8
     - With every locked frame settled by the next alignment word, the
       abort of a losing copy could be held one cycle behind a pending
       column and meet the late start of the next frame.
     - medium
     - The late start is held five stages and the data delay is 11 cycles.
     - ``sync_late_copy``, ``sync_late_copy_z256``
   * - CR-9
     - Checking every confirmed frame's end delays every close. At Z = 256
       a frame closes 18 to 19 cycles after its stamp, and at smaller Z only
       when the next burst's header arrives, so there a frame loses several
       hundred cycles of decoding and can be stopped at R - 200.
     - low
     - Accepted at reduced Z, where the specification states it. The buffer
       model's close delay was raised and still passes, and the rate tests
       that need eight iterations run at Z = 256.
     - ``murphi_buffers`` (make model), ``top_rate_*``, ``top_thru_*``
   * - CR-10
     - After the border changes the decoder's issue decision (the
       candidate's scoreboard look-up) and its write-back sum missed
       600 MHz by 12.5 and 11.7 ps.
     - medium
     - The scoreboard bit is looked up a cycle ahead into a hazard flop per
       frame, the Q bypass select is copied per group of eight lanes, and
       the check engine ends a check by its registered rate. No schedule
       cycle moves.
     - ``make synth``, ``dec_*`` unit tests, ``top_thru_*``
   * - CR-11
     - A one-cycle reset fired two checker assertions in the four-state
       simulator, which reads ``disable iff (rst)`` at its current value, so
       an attempt started on the last reset edge ran on values from before
       the reset. The design cleared correctly.
     - low
     - Every checker disables on the sampled reset. New assertions check
       the register tables after every reset edge and that no check result
       follows a check dropped by reset.
     - ``fw_second_reset_idle``, ``fw_second_reset_traffic``,
       ``top_reset_hunt``, ``top_second_reset_hunt``
   * - CR-12
     - With the write control registered in ``nyk_buf`` a write lands one
       cycle after its control, so a control given in the cycle of its
       frame's ``decode_done`` would land in a WAIT buffer. The buffer
       proofs found it as a counterexample to ownership.
     - medium
     - The decoder never gives write control for a frame in the cycle of its
       ``decode_done``. The buffer proofs assume it and the decoder checker
       asserts it.
     - ``make formal`` (``buf_ownership``, ``buf_order``, and on the
       decoder side ``dec_lanes``), the ``write_lane0_before_done`` and
       ``write_lane1_before_done`` assertions in every run
   * - CR-13
     - Below full size a receiver that has lost the rate (four lost
       announcements, then a spoilt alignment word) closes two locked frames
       N(0) = 64 beats apart. Their check slots and output windows overlap,
       both leave with the same information beats and the second reports 4
       iterations. A long random run at Z = 32 found it.
     - high
     - Release times of kept frames must be at least 200 cycles apart.
       ``nyk_buf`` drops a close released less than 200 cycles after the
       last kept frame and counts it in FRAMES_DROPPED. The model has the
       same rule.
     - ``release_misaligned_close``, ``release_spaced_fill``,
       ``release_spaced_z64``, ``model_spacing``, ``make formal``
       (``buf_order``, ``buf_release`` prove the spacing of kept frames),
       ``kept_apart`` in every run
   * - CR-14
     - An information slot was freed 4 cycles before the last cycle of its
       frame, so ``s_info_tready`` rose 4 cycles before the specification
       allows.
     - low
     - The line frees the slot in the frame's last cycle, at every Z.
     - ``release_info_ready_z256``, ``release_info_input``,
       ``release_info_input_z256``
   * - CR-15
     - After layout at LIFT = 32 ``nyk_sync`` missed hold at the fast
       corner by 5.3 ps, because its shift lines needed more hold buffers
       than the repair may insert.
     - medium
     - The delays of more than one cycle in ``nyk_sync`` are rings written
       in place, which needs a fifth of the hold padding.
     - ``make pnr``, ``make equivalence`` (``nyk_sync``), every ``sync_``
       unit test and top-level test
   * - CR-16
     - The specification gave no delay from the header that completes a
       peer request to its use by our transmitter, so the loop check allowed
       a 256-cycle window.
     - low
     - The request is in force within 16 cycles of its acceptance. The
       check predicts every frame decision of our transmitter exactly.
     - ``top_loop_request_edge``, ``top_loop_request_toggle`` and every
       top-level test through the policy check

Carrier-phase recovery
----------------------

The carrier-phase recovery's plan was reviewed in the same way by a reviewer
who read only the requirements, the codec's frame format and the plan. The
reviewer recomputed the header distance (14 bits), the false-match rate at
shifted positions, the oscillator step, the latency and the frequency loop's
margin and found them sound. The failing cases below were fixed in the
specification (``doc/cpr_interface.rst``) before the RTL was written. The
top-level tests named after them carry the case number (``cpr_cr01_...`` for
CPR-01).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CPR-01
     - Locked at Es/N0 = 12.7 dB (BER 2e-2), a quarter-turn step in X. If a
       slip needs a control word read on hard decisions, neither copy passes
       at the next header in about a quarter of runs, so a second frame is
       lost, and at 10 dB X can stay rotated for five headers and the codec
       drops lock.
     - high
     - In lock a slip is decided from the alignment word alone with its own
       threshold T_slip (at most 4), with the other polarization matching at
       the same position. The control word is read softly from both copies.
       A failed length is predicted from the rate state and confirmed among
       the nine lengths, where a correction also needs a valid word.
     - ``cpr_cr01_slip_ber`` (through the demapper and the codec, lost
       frames counted), ``cpr_slip_ber``, ``cpr_slip_cw_fail``,
       ``cpr_rate_lost_announce``, ``cpr_system_slips``, the false-correction
       run of ``make accuracy``
   * - CPR-02
     - With W = 8 in traffic firmware writes W = 4. A running window sum keeps
       eight stale cycle metrics for ever and pulls the estimate towards the
       phase of the write cycle, which gives slips in every frame until
       reset. The same happens after reset if the history is subtracted
       ungated.
     - high
     - The window sum is the masked sum of the valid beats within +-W in every
       cycle, a masked adder tree over a fixed 17-cycle delay line that reset
       clears.
     - ``cpr_cr02_window_write`` (W up and down in traffic, bit-exact with
       the model), ``cpr_bps_unit`` (writes of W in every cycle and across
       resets), ``cpr_model_window_write``
   * - CPR-03
     - An X symbol with Q = -128 inside a correction window under a quarter
       turn gives I = +128, which wraps to -128, a full-scale symbol of the
       wrong sign.
     - medium
     - The rotator saturates symmetrically to -127..127 before every quarter
       turn.
     - ``cpr_cr03_min_value`` (-128 on either axis inside a correction
       window), ``cpr_rotate_unit_fixed``
   * - CPR-04
     - At T = 6 a frame-less stream gives a candidate in both polarizations
       with a valid control word about once every 70 s, so a block that
       acquires on one header flags itself acquired and applies random
       quadrants.
     - medium
     - Acquired only when a second header confirms at the first one's length.
       The first header's rotations apply provisionally from its first
       symbol, so acquisition still starts at the first header.
     - ``cpr_cr04_frameless`` (the flag stays low), ``cpr_frameless_candidates``
       (candidates that never confirm), ``cpr_model_frame_less``, the
       false-acquisition run of ``make accuracy``
   * - CPR-05
     - Locked with X slipped, a header with a 10-cycle valid gap after its
       second beat is decided about 23 cycles after its start, so a 16-cycle
       lookahead lets its first beats leave uncorrected.
     - low
     - The specification states the longest span of a header (23 cycles from
       its first to its last beat, a gap of 15 or 16 invalid cycles) for
       which the correction starts at its first symbol. The lookahead is 31
       cycles within the 64-cycle latency. Beyond it the header beats that
       have left keep the old rotation and the payload is always corrected.
     - ``cpr_cr05_gap_header`` (slot 0) and ``cpr_cr05_gap_header_slot2``
       (slot 2), each at and beyond the limit, ``cpr_gaps``
   * - CPR-06
     - Joint phase search, Y 0.5/64 turn from X at Es/N0 = 13.5 dB and
       200 kHz, with Y's offset applied as a 4-bit shift of its test-phase
       index and Y's P taken as the common P plus that 4-bit shift. The
       offset dithers across zero, the shift toggles between 0 and 15 and
       every toggle turns Y alone by 15/64 turn. A copy of the floating-point
       model built this way made 420 quadrant changes of Y alone in 56,000
       beats (18 with Y at X's phase).
     - high
     - The offset is held over a whole turn. Its low four bits shift Y's
       test-phase index, and the whole offset is added to Y's P, so its
       quarters go into Y's quadrant count.
     - ``cpr_model_joint_offset_wrap`` (fails on that copy)
   * - CPR-07
     - Joint phase search, locked at 16 dB, X steps by +25 degrees and Y by
       -25 degrees at once. Taken modulo a quarter turn, the 50-degree
       change of their difference looks like 40 degrees the other way. The
       offset loop follows that, Y is left a quarter turn out until the next
       header, and X takes errors while the loop moves. BER over the 300 beats
       after the step is 0.14 in X and 0.23 in Y, against 0.004 and 0.005
       for the per-polarization search, which follows each step alone.
     - medium
     - The specification states that a change of the phase difference
       between the polarizations by more than 1/8 turn is a slip of Y,
       corrected at the next header like a quarter-turn step in Y alone.
     - ``make accuracy-cpr-search`` (phase steps), the rule itself open
   * - CPR-08
     - Joint phase search, locked at 16 dB, a 30-degree step in Y alone.
       Until the offset loop follows it (150 beats to 90 % at a gain of
       2^-6), the common phase lies between the polarizations, and the BER
       over the 300 beats after the step rises to 0.010 in X and 0.016 in
       Y, against 0.004 for the per-polarization search in both.
     - low
     - The specification states the offset loop's following time for its
       gain and that both polarizations take errors during it.
     - ``cpr_model_joint_offset_follows`` (following time),
       ``make accuracy-cpr-search`` (phase steps), the statement open

Rows CPR-06 to CPR-08 come from a review of the joint-polarization phase
search in the floating-point model, before any change to the specification
or the RTL. Their fixes are proposals for the specification. The fix of
CPR-06 is in the floating-point model already.

Distribution matcher and shaped line order
------------------------------------------

The plan of the distribution matcher and the codec's shaped line order was
reviewed in the same way. The failing cases below were fixed in the
specification (``doc/dm_interface.rst`` and the section "Shaped line order"
of ``doc/interface.rst``) before the RTL was written. DM-06 was found later,
in traffic through the matcher and the codec with one of them reset.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DM-01
     - The shaped line order depended on the rate. At a step from 2/3 to
       6/7 with all four announcements lost, the receiver expects e = 8 and
       puts the sign stream's start at information bit 4,608 instead of
       3,584, so ten information and four parity columns are written under
       wrong indexes from beat 31, and the frame fails although its length
       is found later. At odd e a column was also split between the two
       streams.
     - high
     - A layout that does not depend on the rate. In the first 28Z/16 beats
       the amplitude lanes carry information columns 0..13 and the sign
       lanes columns 14..27, both streams completing a column on the same
       beat, and the extension columns follow in the standard order.
     - ``model_shape`` (H.c = 0 at every rate after the order is undone,
       the same line positions at every e), ``shaped_announce_lost``,
       ``shaped_announce_lost_z256``, ``shaped_rates``,
       ``shaped_rates_z256``, ``shaped_step_z256``
   * - DM-02
     - The dematcher's lanes were sized for the average. All 28 blocks of a
       frame arrive in the first 56 beats of its 96-beat burst, and after a
       step from 2/3 to 6/7 two bursts come only 200 cycles apart. With the
       nine lanes of the throughput rule and two or three blocks per lane a
       simple model gives 527 to 721 cycles back to back and 783 to 909 at
       the step, against at most 512 and a latency fixed per composition.
     - high
     - The receive lanes are sized for the burst apart from the transmit
       lanes: 20 lanes of 3 blocks, so that the blocks of two frames 200
       cycles apart all start as they arrive, each taking 3(N - 1) + 9
       cycles. The packet's last beat is at t + 480 for every composition
       and spacing, with at least 35 cycles of margin at LIFT = 256.
     - ``dm_bursts_200``, ``dm_bursts_200_extremes``, ``dm_back_to_back``
       (every packet's cycle against the model), ``dm_unit_burst_z256``,
       ``dm_unit_crowd_z256``, ``dm_unit_rx_chain``, and the checkers'
       latency assertions
   * - DM-03
     - Exhaustively at N = 16, W = 4 and a range of 8 bits every path reads
       at least 10 input bits, so the plan's condition allowed k = 18,
       while C(16, 4) = 1,820 and outputs collide from k = 11. Taking the
       top k bits of the index returns x - 1 for 929 of 1,024 inputs at
       k = 10. A block of the wrong weight drives the range to 0 and the
       normalizing loop never ends.
     - high
     - k(W) is the largest k with R_end(y) 2^k <= 2^(12 + s(y)) for every
       output y, from a dynamic program over every reachable state (a
       generated table); the inverse is the round-up with its carry across
       all k bits; once w = 0 or w = n the dematcher forces the remaining
       bits and flags a weight error.
     - ``dm_model_bijection_n16``, ``dm_model_injectivity_n16``,
       ``dm_model_round_trip_n128``, ``dm_model_round_up``,
       ``dm_model_wrong_weight_n16``, ``dm_unit_exhaustive_z32``,
       ``dm_unit_errors_z32``, ``dm_unit_errors_z256``,
       ``dm_weight_errors``, ``dm_weight_errors_edges``; the
       matcher-dematcher proof at a small N is open
   * - DM-04
     - W written from 37 to 40 at both ends. Up to four frames matched at
       37 are in flight, decode with a zero syndrome and leave unflagged
       with D(40) bits where D(37) were sent, so the client's stream is
       silently corrupted. The same holds for every frame when the two
       ends differ.
     - high
     - A weight error flags its packet (WEIGHT_ERROR and BAD), and a frame
       matched at one W and dematched at another W >= 1 always has one. A
       receive composition change starts a guard of GUARD frames flagged
       CHANGE, which covers a change to or from W = 0, and firmware changes
       the receiver first towards shaping and the transmitter first back.
     - ``dm_w_change``, ``dm_w_zero_change``, ``dm_w_mismatch``,
       ``dm_guard``, ``dm_system_w_mismatch``,
       ``dm_system_shape_mismatch``
   * - DM-05
     - The estimator over-reads shaped signals by the energy ratio
       10 log10(5/(1 + 8p)), 1.79 dB at W = 37 and about 2.2 dB at W = 32,
       which breaks its 0.3 dB requirement and the rate loop's thresholds
       in shaped mode.
     - medium
     - While SHAPE.SHAPED is 1 each estimate is sat16(x - OFFSET), with
       SHAPE_OFFSET.OFFSET written for the composition. The offset is in
       the design, but the accuracy target is still missed. The worst
       single-frame errors are 1.43, 1.15 and 0.95 dB at e = 0 and 2.26,
       1.16 and 0.60 dB at e = 8 for W = 28, 37 and 46. At e = 8 the
       uniform header and extension columns dominate (a bias of -0.77,
       -0.50 and -0.29 dB from 10 to 15 dB), at 16 dB the correction
       table's top, and below 9 dB a bias of up to +1.02 dB.
     - ``model_shape``, ``shaped_estimator_z256`` (estimates bit-exact
       with the model), the shaped run of ``make accuracy``
       (``doc/accuracy.rst``)
   * - DM-06
     - The matcher is reset alone for 1 to 3 cycles after the codec has
       taken k beats of a frame (1 <= k <= 95). The codec counts the
       matcher's next frame on from beat k, finds no tlast at its 96th beat
       and discards up to the matcher's tlast, so the first frame after the
       reset never reaches the line. Likewise the codec reset alone after
       delivering 5 to 89 beats leaves the dematcher counting the cut frame
       into the first frame after relock, which is lost too.
     - high
     - The codec's information input takes a start mark (``s_info_tuser``)
       that always begins a new frame, and the matcher marks the first beat
       of every frame. A received frame whose beats stop ends at the first
       cycle without ``s_info_tvalid``, because the codec never leaves a gap
       inside a frame. Either way the cut frame is one framing error and
       every later frame is kept.
     - ``dm_system_reset_tx_w0_k1`` to ``_k95``,
       ``dm_system_reset_tx_w37_k1`` to ``_k95``,
       ``dm_system_reset_rx_k5``, ``_k47``, ``_k89`` (each failed on the
       design before the fix), ``top_start_mark_restart``,
       ``top_start_mark_restart_z256``, ``top_start_mark_mid``,
       ``model_framing``, ``dm_reset_mid_frame``, ``dm_rx_cut``,
       ``dm_rx_gap``, ``dm_rx_gap_discard``, ``dm_unit_deframe``
