Nanyuki-FEC traceability
========================

This note ties every testable rule and numeric target of ``interface.rst``
and ``architecture.rst`` to the tests that measure it. A rule counts as
measured only where a check compares the block's behaviour with the model or
with a value from the specification and can fail on it. Tests are the rows of
``dv/tests/suite.d``. Top-level checks are named by their function in
``dv/scripts/check_top.py`` (unless another script is given) or by their
assertion in ``dv/tb/nyk_fec_tb.sv``. "Every top-level test" means every
``top_``, ``fw_`` and ``release_`` test.

Rules without any test are marked **not measured**. Rules whose test fails on
the current design are marked **fails** and are listed in
``dv/tests/known_failures.txt``.

Parameters, ports and bit order
-------------------------------

.. list-table::
   :header-rows: 1

   * - Clause
     - Rule
     - Tests
     - Check
   * - Parameters
     - ``LIFT`` 32 and 256
     - every top-level test at both sizes
     - every check below
   * - Parameters
     - ``LIFT`` 64 and 128
     - ``release_random_z64``, ``release_random_z128``; the encoder alone
       also in ``enc_unit_z64_seed2``
     - every trace check, on the design built with the test's own file list
   * - Bit order
     - stream bit 16k + i, information bit n in beat n/64
     - every top-level test
     - ``check_receive`` (information bits against the model),
       ``parse_line``
   * - Bit order
     - LLR -16 read as -15, hard decision 1 for zero or negative
     - ``top_zero_sat``, ``top_thru_zero_sat_z256``, ``model_decoder``
     - ``check_receive`` (zero and -16 frames against the model and flagged)

Code, rates and frame format
----------------------------

.. list-table::
   :header-rows: 1

   * - Clause
     - Rule
     - Tests
     - Check
   * - The code
     - H.c = 0 at every rate, shifts modulo Z
     - every top-level test, ``model_code_check``, ``enc_unit_*``
     - ``parse_line`` (syndrome from the table, independent of the model)
   * - Rates
     - N(e) = 8 + (28+e)Z/16 beats in consecutive cycles
     - every top-level test
     - ``parse_line``
   * - Rates
     - frame starts F(e) = 456 + 16e apart
     - every top-level test, all nine rates in ``top_thru_down_z256``,
       ``top_thru_up_z256`` and ``release_random_*``
     - ``check_transmit`` (frame timing)
   * - Rates
     - release latency L(e) = 2F(e) + 128 at each of the nine rates
     - ``top_thru_down_z256``, ``top_thru_up_z256``, every top-level test
     - ``check_latency``, ``check_receive`` (tlast at stamp + L(e))
   * - Frame format
     - alignment word in data frames, complement in fill frames
     - every top-level test
     - ``parse_line``
   * - Control word
     - two identical copies, reserved bits sent as zero, CRC as specified
     - every top-level test, ``model_header``
     - ``parse_line``
   * - Control word
     - reserved bits ignored on receive
     - ``sync_control``
     - unit trace against the model
   * - Control word
     - valid only with a matching CRC and CURRENT, NEXT, REQUEST at most 8,
       neither constant word passes
     - ``model_header``, ``sync_false_pass``, ``sync_control``
     - model tests, unit trace against the model
   * - Scrambler
     - code bits XORed with x^15 + x^14 + 1 from 0x7FFF, negated LLRs on
       receive
     - every top-level test, ``model_header``
     - ``parse_line`` (descrambled syndrome), ``check_receive``

Transmit path
-------------

.. list-table::
   :header-rows: 1

   * - Clause
     - Rule
     - Tests
     - Check
   * - Information input
     - frame of 24Z/64 beats, early tlast and missing tlast discard and count
     - ``top_framing``, ``fw_counters``, ``release_info_input``,
       ``release_random_*``
     - ``framing`` with ``check_transmit``, FRAMING_ERRORS in
       ``check_counters``
   * - Information input
     - ``s_info_tuser`` starts a frame, cuts the frame in progress with one
       framing error, ends a discard without one, one framing error per beat
       at most, framing by tlast alone when tied low
     - ``top_start_mark_first``, ``top_start_mark_mid``,
       ``top_start_mark_restart``, ``top_start_mark_restart_z256``,
       ``top_start_mark_random``, ``model_framing``, and every other
       top-level test for the tied-low case
     - ``framing`` with ``check_transmit``, FRAMING_ERRORS in
       ``check_counters``, FRAMING_ERROR in ``check_irq`` and the interrupt
       model of ``check_firmware``
   * - Information input
     - a source that restarts on a reset of its own and marks its first beat
       (the distribution matcher) loses only the frame it cut, with one
       framing error
     - ``dm_system_reset_tx_w0_k1``, ``_k47``, ``_k94``, ``_k95`` and
       ``dm_system_reset_tx_w37_k1``, ``_k47``, ``_k94``, ``_k95``
     - ``reset_checks`` and ``system_check`` in ``dv/dm/dm_check.py``
       (FRAMING_ERRORS, data frames on the line, every frame back)
   * - Information input
     - ``s_info_tready`` low while ``rst`` is high
     - every top-level test
     - ``a_ready_low_in_reset``
   * - Information input
     - ``s_info_tready`` high while a slot is free (no stall without a
       reason)
     - ``release_info_input``, ``release_info_input_z256``
     - ``input_check.check_info_input``
   * - Information input
     - ``s_info_tready`` low while both slots are full, a slot freed in the
       last cycle of its frame, ``s_info_tready`` rising 2 cycles later
     - ``release_info_ready_z256``
     - ``input_check.check_info_input`` (strict)
   * - Line output
     - ``m_code_valid`` within 64 cycles of reset, first beat 4 cycles after
       reset, first frame a fill frame at rate 8
     - every top-level test, ``fw_reset_idle``, ``fw_reset_traffic``
     - watchdog in the testbench, ``check_firmware.check_segment``
       (``fill_first``)
   * - Line output
     - ``m_code_valid`` high in every cycle at Z = 256, only for the N(e)
       beats below
     - every top-level test
     - ``parse_line`` with the frame timing of ``check_transmit``
   * - Line output
     - oldest complete information frame encoded, fill frame otherwise
     - every top-level test, ``top_backpressure``
     - ``check_transmit`` (information order and fill)
   * - Line output
     - a frame complete in cycle t sent in the first frame starting at
       t + 200 or later
     - ``release_info_input``, ``release_info_input_z256``,
       ``release_random_*``,
       ``enc_unit_*``; the upper side also every top-level test
     - ``input_check.check_info_input`` (both sides), ``check_transmit``
       (no fill frame while one waits)
   * - Fill sequence
     - x^23 + x^18 + 1 from 0x7FFFFF at reset, runs on across fill frames,
       first beat 0x07C03FF0007C0000
     - ``fw_fill_sequence``, ``top_idle_loopback``, ``enc_fill_model``
     - ``check_firmware.check_fill_sequence``,
       ``loop_check.check_fill_payload``
   * - Transmit rate
     - rate 8 after reset, countdown 3, 2, 1, 0 with NEXT held, new rate
       after COUNTDOWN 0, target ignored during a countdown
     - every top-level test, ``top_forced_rate``, ``fw_policy``,
       ``fw_policy_edge``
     - ``tx_policy.check``, ``check_firmware.check_forced_policy``
   * - Transmit rate
     - target and request sampled 4 cycles before each frame
     - ``fw_policy_edge`` (target), every test with the estimator check
       (request)
     - ``check_firmware.check_forced_policy``, ``est_check``
   * - Transmit rate
     - follow mode acts on the peer's accepted request
     - ``top_loop_*``, ``top_rate_mix``, ``release_random_*``
     - ``tx_policy.check`` within 256 cycles (no latency is specified)
   * - Transmit rate
     - REQUEST is the recommender's output in lock and 8 out of lock
     - every top-level test
     - ``est_check``, ``tx_policy.check``
   * - Transmit rate
     - TX_RATE, TX_NEXT and TX_PENDING of the frame decided last, from 3
       cycles before its first beat
     - ``timing_status``, ``timing_status_planted``, every test reading
       STATUS
     - ``check_status`` at the read's handshake cycle

Receive path
------------

.. list-table::
   :header-rows: 1

   * - Clause
     - Rule
     - Tests
     - Check
   * - LLR input
     - ``s_llr`` ignored while ``rst`` is high
     - ``top_reset``, ``fw_reset_traffic``
     - ``check_receive`` per segment (noise is driven during reset)
   * - Header search
     - threshold T = HUNT_THRESHOLD, good and missed headers, frame type by
       d > 32
     - ``fw_settings``, ``sync_align``, ``sync_threshold_low``,
       ``sync_threshold_high``, ``sync_fill``
     - ``check_firmware.predict_with_settings``, unit traces
   * - Header search
     - HUNT at every position and lane offset, lock on the third good
       header, first delivered frame is that header's
     - ``sync_offsets``, ``sync_lock``, every top-level test
     - ``check_receive`` (delivered frames exactly as the model's)
   * - Header search
     - loss on the fifth miss, lost frame aborted, restart one bit after
     - ``top_zero_sat``, ``top_fill_errors``, ``top_thru_slip_z256``,
       ``sync_slip``, ``sync_zero``
     - ``check_receive``, LOCKS_LOST and HEADERS_MISSED in the counter checks
   * - Header search
     - locked from cycle b + 7 of the third good header's test beat,
       unlocked from b + 7 of the test that decides the fifth miss
     - ``timing_lock``, ``timing_lock_planted``, ``sync_*``, every top-level
       test
     - ``check_status`` (LOCKED), ``est_check``, ``tx_policy.check``
       (REQUEST), unit trace (every ``rx_locked`` edge)
   * - Header search
     - failed words and missed headers counted only in LOCKED
     - ``fw_counters``, ``release_random_*``
     - ``check_firmware.check_counter_chain``
   * - Control word reception
     - soft sum, then first copy, then second
     - ``sync_control``, ``top_fill_errors``
     - unit trace against the model, ``check_receive``
   * - Rate tracking
     - expected rate, confirmed and unconfirmed frames, nine-length
       decision, second buffer, false CRC pass
     - ``sync_announce``, ``sync_announce_lost``, ``sync_unconfirmed``,
       ``sync_forged_*``, ``sync_late_copy``, ``top_announce_lost``,
       ``top_mc1``, ``top_mc1_z256``, ``top_thru_announce_z256``
     - unit traces against the model, ``check_receive``
   * - Rate tracking
     - peer's request after three consecutive accepted words, failed words
       skipped, 8 after reset
     - ``sync_false_pass``, ``top_loop_*``, every test reading STATUS
     - unit trace, ``check_status`` (PEER_REQUEST),
       ``loop_check.check_follow``
   * - Rate tracking
     - RX_RATE 8 after reset, follows every buffered frame
     - ``top_reset``, every test reading STATUS
     - ``check_status``, from F(8) before to 200 cycles after the deciding
       beat
   * - Frame buffers
     - last beat at R = stamp + L(e), 24Z/64 consecutive beats, ``tuser``
       constant, fill frames leave no beat
     - every top-level test
     - ``check_receive``, ``info_frames_out``, ``a_info_frame_continuous``
   * - Frame buffers
     - frames leave in stamp order, each exactly once
     - every top-level test, ``release_random_*``
     - ``check_receive``
   * - Frame buffers
     - release times of kept frames at least 200 cycles apart, a close
       released sooner dropped and counted (FRAMES_DROPPED, not
       FRAMES_RECEIVED or FILL_FRAMES_IN)
     - ``release_misaligned_close``, ``release_spaced_fill``,
       ``release_spaced_z64``, ``model_spacing``
     - ``check_receive``, ``check_counters``, bound ``nyk_buf_checker``
       (``kept_apart``, ``out_read_owner``), ``buf_order`` and
       ``buf_release`` proofs
   * - Frame buffers
     - no drop within the input rules
     - every test with counters or the interrupt model
     - FRAMES_DROPPED zero in ``check_counters``, IRQ_STATUS bit 1 zero in
       ``check_irq_exact``, ``check_decode_slack``
   * - Frame buffers
     - a frame without a free buffer dropped, counted and FRAME_DROPPED set
     - ``release_frame_dropped`` (frames 300 cycles apart at Z = 32, run
       without the bound checkers)
     - ``drop_model`` with ``check_receive``, FRAMES_DROPPED in
       ``check_firmware.check_counter_chain``, IRQ_STATUS bit 1 in
       ``check_firmware.check_irq_exact``
   * - Decoding
     - layered normalized min-sum bit for bit, two-lane writes, scoreboard
     - ``dec_*``, every top-level test
     - unit traces against the model, ``check_receive``
   * - Early stop
     - stop rule, EARLY_STOP sampled when decoding starts
     - ``dec_stop_sweep``, ``dec_converge_sweep``, ``dec_no_early_stop``,
       ``fw_settings``, every top-level test
     - ``check_receive`` (iterations in ``tuser``)
   * - Early stop
     - no new row after R - 200, whole rows only, complete iterations
       reported
     - ``dec_deadline``, ``dec_deadline_flag``, ``release_stopped``
     - unit traces, ``stopped_decode``
   * - Early stop
     - a stopped frame counted in FRAMES_STOPPED and setting FRAME_STOPPED
     - ``release_stopped``
     - ``check_firmware.check_counter_chain``,
       ``check_firmware.check_irq_exact``
   * - Final check
     - flag exactly for a nonzero syndrome, iterations and rate in
       ``tuser``, CHECKED_BITS and CORRECTED_BITS
     - every top-level test, ``fw_counters``
     - ``check_receive``, counter checks
   * - Throughput
     - 16 LLRs a cycle at Z = 256, no frame dropped or stopped
     - ``top_thru_*``
     - ``check_decode_slack``

Estimator and recommender
-------------------------

.. list-table::
   :header-rows: 1

   * - Clause
     - Rule
     - Tests
     - Check
   * - Estimator
     - estimate bit-exact with ``estimator.rst``, lane classes from
       LANE_CLASS
     - ``est_*``, ``estimator_*``, ``fw_settings``, every top-level test
     - ``est_check.check_estimator``
   * - Estimator
     - within 0.3 dB from one frame, 6 to 16 dB, scale 0.7 to 1.4
     - ``top_idle_*_z256``, ``top_loop_z256``, ``make accuracy``
     - ``est_check`` (``max_estimate_error_db``)
   * - Recommender
     - smallest e with x >= THRESHOLD[e] + hysteresis below c, 8 out of
       lock, tables from TABLE_COMMIT
     - ``estimator_recommender``, ``est_threshold_change``, ``fw_table``
     - ``est_check``, ``check_firmware.check_recommender``
   * - Estimator
     - only beats of cycles in lock counted, first window from cycle b + 7
     - ``timing_lock``, every top-level test
     - ``est_check``
   * - Estimator timing
     - ``estimate`` 55 cycles after ``close_valid``, within 96 cycles
     - every top-level test
     - ``est_check`` (within 96 cycles)

Shaped line order
-----------------

.. list-table::
   :header-rows: 1

   * - Clause
     - Rule
     - Tests
     - Check
   * - Shaped line order
     - amplitude lanes carry columns 0..13 and sign lanes columns 14..27 in
       the first 28Z/16 beats, extension columns after them in the standard
       order, the same at every rate
     - ``model_shape``, ``shaped_rates``, ``shaped_rates_z256``
     - ``test_shape`` lane and rate checks, ``parse_line`` (H.c = 0 after
       the shaped order is undone)
   * - Shaped line order
     - amplitude lanes of the first 28Z/16 beats unscrambled, every other
       bit scrambled with n = 16j + lane
     - ``model_shape``, every ``shaped_`` test
     - ``test_shape``, ``parse_line``, ``check_receive``
   * - Shaped line order
     - header and fill frames unchanged
     - ``model_shape``, ``shaped_fill``
     - ``parse_line`` (fill sequence), ``check_receive``
   * - Shaped line order
     - receiver sorts the LLRs back into columns, independent of the rate
       learnt late
     - ``shaped_announce_lost``, ``shaped_announce_lost_z256``,
       ``shaped_step_z256``
     - ``check_receive``, ``check_sent_data``
   * - Shaped line order
     - PRIOR added to amplitude lanes, -16 read as -15, saturated, not seen
       by the estimator and the corrected-bit count
     - ``model_shape``, ``shaped_prior``, ``shaped_prior_z256``,
       ``shaped_regs``
     - ``check_receive`` (outcome and ``tuser``), ``check_counters``
       (CORRECTED_BITS), ``shape_check.prior_effect``
   * - Shaped line order
     - transmitter samples SHAPED at the frame decision, receiver SHAPED
       and PRIOR near the header test, a write 16 cycles or more before the
       test applies to that frame and one 16 cycles or more after it does
       not
     - ``model_shape``, ``shaped_write_timing``
     - ``parse_line``, ``check_receive`` (either setting inside the open
       window)
   * - Shaped line order
     - ESTIMATE.ES_N0 = sat16(x - OFFSET) while SHAPED is 1, used by the
       recommender
     - ``model_shape``, ``shaped_estimator_z256``, every ``shaped_`` test
     - ``est_check.check_estimator``
   * - Shaped line order
     - estimate within 0.3 dB of the true Es/N0 in shaped mode
     - ``make accuracy`` (model)
     - ``model/est_accuracy.py --shaped``, see the accuracy note
   * - Registers
     - SHAPE and SHAPE_OFFSET reset, read-back, byte strobes
     - ``shaped_regs``, ``fw_policy``
     - ``check_firmware.check_registers``

Registers, events and counters
------------------------------

.. list-table::
   :header-rows: 1

   * - Clause
     - Rule
     - Tests
     - Check
   * - Registers
     - addresses, fields and reset values of the table, the header
     - ``fw_header_spec``, ``csr_header_map``, ``top_reset``,
       ``fw_reset_*``
     - ``check_regs_spec.py``, ``check_firmware.check_registers``
   * - Registers
     - address bits 1:0 ignored, ``awprot`` and ``arprot`` ignored
     - ``release_axi_address``
     - ``check_firmware.check_registers``, ``check_forced_policy``, counter
       chain
   * - Registers
     - SLVERR for unmapped, read-only and rate above 8 (after strobe merge),
       unmapped reads zero, write-only reads zero
     - ``top_forced_rate``, ``fw_policy``, ``csr_unit``,
       ``release_axi_address``
     - ``check_firmware.check_registers``, unit reference model
   * - Registers
     - strobes per byte, a write without strobes OKAY to a writable
       register and SLVERR elsewhere
     - ``csr_unit``, ``csr_unit_seed2``
     - unit reference model (the top-level model accepts either answer
       without strobes)
   * - Registers
     - write effect at t + 1, ``bvalid`` at t + 2, read data at t + 2,
       readies low until the response is taken
     - ``csr_unit``, every ``fw_`` and ``release_`` test with
       ``strict_axi``
     - ``check_firmware.accesses``, testbench ``axi_strict``
   * - Registers
     - one write and one read outstanding together
     - ``csr_unit``, ``top_reset``
     - unit trace, first-cycle access
   * - Registers
     - a read accepted in cycle t shows STATUS and ESTIMATE as they are in
       cycle t
     - ``timing_status``, ``timing_lock``, both ``_planted`` tests,
       ``csr_unit``, every test reading STATUS or ESTIMATE
     - ``check_status``, ``est_check``, ``tx_policy.RequestBounds``, unit
       reference model
   * - Registers
     - shadows read back, TABLE_COMMIT copies all nine in one cycle
     - ``fw_table``, ``csr_unit``
     - ``check_firmware.check_registers``, ``check_recommender``
   * - Events
     - each event sets its bit, W1C, set wins over a clear in one cycle,
       ``irq`` one cycle after IRQ_STATUS & IRQ_ENABLE
     - ``fw_irq``, ``fw_counters``, ``csr_unit``, ``release_stopped``,
       ``release_random_*``
     - ``check_firmware.check_irq_exact``
   * - Counters
     - each counter against its events, snapshot and clear rules in one
       cycle
     - ``fw_counters``, ``fw_counter_edge``, ``csr_unit``, ``release_random_*``
     - ``check_firmware.check_counter_chain``,
       ``check_firmware.counter_steps``
   * - Counters
     - saturation at 0xFFFFFFFF
     - ``csr_counter`` proof (2^32 events are not driven)
     - counter model of the proof wrapper

Reset
-----

.. list-table::
   :header-rows: 1

   * - Clause
     - Rule
     - Tests
     - Check
   * - Reset
     - readies, valids and ``irq`` low in every cycle with ``rst`` high
     - every top-level test with a reset, ``top_reset``, ``fw_reset_*``
     - ``a_ready_low_in_reset``, ``a_valid_low_in_reset``
   * - Reset
     - frames in flight cleared, receiver unlocked, registers at reset
     - ``top_reset``, ``top_reset_hunt``, ``fw_reset_traffic``
     - per-segment ``check_receive``, ``check_registers``
   * - Reset
     - a transfer on every port in the first cycle after reset
     - ``top_reset``, ``fw_reset_*``
     - ``min_first_cycle_ports``
   * - Reset
     - reset during an AXI4-Lite access, follow mode across reset
     - ``fw_reset_axi``, ``top_reset_minfo``, ``top_reset_follow``,
       ``top_reset_loop`` (each also in the second simulator), ``csr_reset``
       proof
     - response monitor for cut accesses, ``check_registers``,
       ``rates_tx_by_segment``, ``loop_check.check_follow_run``

Design note
-----------

.. list-table::
   :header-rows: 1

   * - Clause
     - Rule
     - Tests
     - Check
   * - Timebase
     - deadline at R - 200, check at R - 170, releases 200 apart
     - ``top_thru_*``, every top-level test
     - ``check_decode_slack``, bound ``nyk_buf_checker``
   * - Buffer ownership
     - one state per buffer, owner-only access, three decode slots
     - every test, ``formal_proofs``
     - bound ``nyk_buf_checker``, ``buf_ownership`` proof
   * - ``nyk_sync`` to ``nyk_buf``
     - ``close_valid`` 10 cycles after the deciding header's test beat,
       losing copy aborted before the next start
     - every top-level test, ``sync_late_copy``
     - ``est_check``, bound ``nyk_sync_checker``
   * - ``nyk_buf`` and ``nyk_dec``
     - every write landed by ``decode_done``, first write-back 7 cycles
       after the last pair
     - every test
     - bound ``nyk_dec_checker``
   * - RAM wrapper
     - addresses below depth
     - every test, ``ram_bound_checker``
     - bound ``nyk_ram_checker``
