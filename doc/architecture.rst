Nanyuki-FEC design note
=======================

This note is for the design team. It splits the block into units, fixes the
signals between them and records the internal timing that several units
share. What is seen at the ports is defined in ``interface.rst``.

.. code-block:: text

    s_info (64b) --> nyk_enc ------------------------------------> m_code (16b)
                      ^    ^ our request          peer's request
                      |    +------------ nyk_est <-------+
                      |                    ^   ^         |
    s_llr (16x5b) --> nyk_sync --columns--> nyk_buf <--> nyk_dec
                      |                     |  4 buffers, release timers
                      |                     v
                      |                  nyk_out --> m_info (64b + tuser)
    s_axil ---------> nyk_csr  (policy, thresholds, counters, irq)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``nyk_enc``
     - Information double buffer, framing on tlast, parity engine, rate
       policy and countdown, header and CRC, scrambler, line output
   * - ``nyk_sync``
     - Hunt at 16 lane offsets, lock state, lane realignment, descrambling,
       control-word combining and CRC, rate tracking, length decision of
       unconfirmed frames, column assembly, stamps
   * - ``nyk_buf``
     - Four frame buffers (two 1R1W banks of posteriors and two of channel
       hard decisions each), ownership, timebase, release timers, decode slot
       allocation, port muxes
   * - ``nyk_dec``
     - Layered min-sum datapath, message and Q stores, scoreboard, early
       stop, rotation and iteration tables, final check engine
   * - ``nyk_out``
     - Reads information columns at release, rotates them back, AXI4-Stream
       output and sideband
   * - ``nyk_est``
     - Histogram, moments, Es/N0 estimate, recommender
   * - ``nyk_csr``
     - AXI4-Lite slave, registers, counters, interrupt
   * - ``nyk_code_table``
     - Constant code table, generated from ``model/code_table.txt``
   * - ``nyk_ram_1r1w``
     - RAM wrapper (one read port, one write port, one-cycle read)
   * - ``nyk_crc16``, ``nyk_scrambler``
     - Control-word CRC and the 16-bit-a-cycle scrambler, shared by
       ``nyk_enc`` and ``nyk_sync``

Shared definitions are in ``rtl/nyk_defs.vh`` as macros with the ``NYK_``
prefix. Every unit has the parameter ``LIFT``.

Code table module
-----------------

``nyk_code_table`` is combinational and has three independent lookups.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``row``
     - in
     - 4
     - Base row 0..11
   * - ``pair``
     - in
     - 4
     - Pair index in the row's read order
   * - ``write_position``
     - in
     - 4
     - Position in the row's write order
   * - ``column``
     - in
     - 6
     - Base column 0..35
   * - ``row_pairs``
     - out
     - 4
     - Number of pairs of ``row``
   * - ``row_degree``
     - out
     - 5
     - Number of circulants of ``row``
   * - ``pair_used_a`` / ``pair_used_b``
     - out
     - 1
     - The pair's bank A or B slot holds an edge (an odd row has one idle
       slot)
   * - ``pair_column_a`` / ``pair_column_b``
     - out
     - 6
     - Column of the slot
   * - ``pair_word_a`` / ``pair_word_b``
     - out
     - 5
     - Bank word of that column
   * - ``pair_shift_a`` / ``pair_shift_b``
     - out
     - 8
     - Circulant shift, already modulo ``LIFT``
   * - ``write_pair``
     - out
     - 4
     - Read-order pair index written at ``write_position``
   * - ``column_bank``
     - out
     - 1
     - Bank of ``column`` (0 is A, 1 is B)
   * - ``column_word``
     - out
     - 5
     - Word of ``column`` in its bank (0..17)

The edge index of a row's slot is 2 x pair + 0 for bank A and + 1 for bank B.
It is the k of the min-sum rules (idx, compressed messages). Rows are grouped
for issue: each core row is a group, rows 4..7 form group 4 and rows 8..11
group 5, each group holding only its active rows. A group issues its rows in
row order.

Rotated storage
---------------

A posterior column with rotation r is stored so that memory lane j holds bit
(j + r) mod Z of the column. Sync writes every column with r = 0. When the
decoder reads column c for a row edge of shift s while the column has rotation
r, it rotates the word by (s - r) mod Z so that lane i then holds bit
(i + s) mod Z, which is the variable of check lane i. It writes the column back
in that order and records r = s. The rotation of every column is kept per
buffer in ``nyk_dec`` and reset to zero when the buffer enters DECODE, so it
stays correct through CHECK and RELEASE. The channel hard decisions are never
rotated.

Timebase and frame timing
-------------------------

``nyk_buf`` holds a 16-bit free-running cycle counter ``time_now``, zero after
reset. Times below are relative to a frame's release time R = stamp + L(e)
(modulo 2^16).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - R - 200
     - ``decode_deadline`` for the frame. The decoder issues no further row
       for it.
   * - R - 170
     - ``check_start``. Every write of the frame has landed, the buffer is
       in CHECK.
   * - R - 170 + 64
     - Latest ``check_done``.
   * - R - (3Z/8 - 1) - 8
     - ``release_start`` to ``nyk_out``
   * - R - (3Z/8 - 1)
     - First ``m_info`` beat
   * - R
     - ``m_info_tlast``

Releases are at least 200 cycles apart, so a frame's check and output never
overlap the next frame's.

Buffer ownership
----------------

Each buffer is in exactly one state. Only the owner's port reaches it.

.. list-table::
   :header-rows: 1

   * - State
     - Owner
     - Enters on
     - Leaves on
   * - FREE
     - none
     - reset, release end, abort
     - ``fill_start`` granted (FILL)
   * - FILL
     - ``nyk_sync``
     - grant
     - ``close_valid`` (DECODE, a slot is taken) or ``abort_valid`` (FREE)
   * - DECODE
     - ``nyk_dec``
     - close
     - ``decode_done`` (WAIT, slot freed)
   * - WAIT
     - none
     - ``decode_done``
     - R - 170 (CHECK)
   * - CHECK
     - check engine in ``nyk_dec``
     - R - 170
     - ``check_done`` (RELEASE)
   * - RELEASE
     - ``nyk_out``
     - ``check_done``
     - R (FREE)

At most three buffers are out of FILL and FREE at once, so the three decode
slots always suffice. Two buffers in DECODE never share a slot, and a
checker asserts it.

The decoder's first write-back of a row lands 7 cycles after the row's last
pair issues, inside the 9 cycles the schedule model assumes, so the model's
slack figures are a lower bound for the RTL.

Signals between units
---------------------

Widths use Z = ``LIFT``. A pulse is high for one cycle.

``nyk_sync`` to ``nyk_buf``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``time_now``
     - buf to sync
     - 16
     - Timebase
   * - ``fill_start``
     - sync to buf
     - 1
     - Pulse, a frame starts. Answered in the same cycle.
   * - ``fill_grant``
     - buf to sync
     - 1
     - A FREE buffer was taken (combinational on ``fill_start``)
   * - ``fill_buffer``
     - buf to sync
     - 2
     - The taken buffer, valid with ``fill_grant``
   * - ``col_valid``
     - sync to buf
     - 1
     - Write one column (at most one a cycle)
   * - ``col_buffer``
     - sync to buf
     - 2
     - Buffer, which is in FILL
   * - ``col_index``
     - sync to buf
     - 6
     - Column 0..35
   * - ``col_llr``
     - sync to buf
     - 5Z
     - Descrambled LLRs, bit i of the column at bits 5i+4..5i, never -16
   * - ``close_valid``
     - sync to buf
     - 1
     - Pulse, the frame in ``close_buffer`` is complete
   * - ``close_buffer``
     - sync to buf
     - 2
     -
   * - ``close_rate``
     - sync to buf
     - 4
     - Rate index e
   * - ``close_fill``
     - sync to buf
     - 1
     - Fill frame
   * - ``close_stamp``
     - sync to buf
     - 16
     - ``time_now`` when the frame's last LLR was at ``s_llr``
   * - ``abort_valid``
     - sync to buf
     - 1
     - Pulse, free ``abort_buffer`` without delivery
   * - ``abort_buffer``
     - sync to buf
     - 2
     -

At Z = 256 ``close_valid`` comes at most 160 cycles after the stamp, because
an unconfirmed frame decides its length up to 128 beats late. At a smaller Z
the decision waits for the next frame's beats, so an unconfirmed frame can
close more than 500 cycles after its stamp and loses that decode time. The
losing copy of an undecided frame is aborted at least one cycle before the
next ``fill_start``, so four buffers suffice.

``nyk_buf`` and ``nyk_dec``: frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``decode_active``
     - buf to dec
     - 4
     - Bit b: buffer b is in DECODE
   * - ``decode_start``
     - buf to dec
     - 4
     - Bit b pulses when buffer b enters DECODE (clear its rotations and
       iteration state, first iteration reads zero messages)
   * - ``decode_rate``
     - buf to dec
     - 4 x 4
     - Rate index of each buffer (bits 4b+3..4b)
   * - ``decode_slot``
     - buf to dec
     - 4 x 2
     - Decode slot of each buffer (0..2), indexes the message store
   * - ``decode_age``
     - buf to dec
     - 4 x 2
     - Rank of each DECODE buffer by deadline, 0 is the earliest
   * - ``decode_deadline``
     - buf to dec
     - 4
     - Bit b pulses at R - 200 of buffer b
   * - ``decode_done``
     - dec to buf
     - 1
     - Pulse, decoding of ``decode_done_buffer`` is over and every write
       has landed
   * - ``decode_done_buffer``
     - dec to buf
     - 2
     -
   * - ``decode_done_stopped``
     - dec to buf
     - 1
     - The frame was stopped by its deadline

``nyk_buf`` and ``nyk_dec``: posterior ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One read port reads a word of bank A and a word of bank B of one buffer. The
data arrive ``NYK_BUF_RD_LAT`` (2) cycles after the request.

Each of the two write lanes gives its control (valid, buffer, enables and
words) one cycle ahead of its posteriors. ``nyk_buf`` registers the control
and the write lands at the end of the cycle that carries the posteriors, so
the write muxes of the 8Z-bit words are steered from flops of ``nyk_buf``
and not from the decoder across the unit border.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``dec_rd_valid``
     - dec to buf
     - 1
     - Read request
   * - ``dec_rd_buffer``
     - dec to buf
     - 2
     - Buffer in DECODE
   * - ``dec_rd_word_a`` / ``dec_rd_word_b``
     - dec to buf
     - 5
     - Words of bank A and B
   * - ``dec_rd_post_a`` / ``dec_rd_post_b``
     - buf to dec
     - 8Z
     - Posteriors, lane j at bits 8j+7..8j
   * - ``dec_wr_valid``
     - dec to buf
     - 2
     - One bit a write lane
   * - ``dec_wr_buffer``
     - dec to buf
     - 2 x 2
     - Buffer of each lane (lanes never write the same buffer in one cycle)
   * - ``dec_wr_enable_a`` / ``dec_wr_enable_b``
     - dec to buf
     - 2
     - Bank write enables of each lane
   * - ``dec_wr_word_a`` / ``dec_wr_word_b``
     - dec to buf
     - 2 x 5
     - Words of each lane
   * - ``dec_wr_post_a`` / ``dec_wr_post_b``
     - dec to buf
     - 2 x 8Z
     - Posteriors of each lane, one cycle after the lane's control

``nyk_buf`` and the check engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``check_start``
     - buf to dec
     - 1
     - Pulse at R - 170
   * - ``check_buffer``
     - buf to dec
     - 2
     - Buffer entering CHECK
   * - ``check_rate``
     - buf to dec
     - 4
     -
   * - ``chk_rd_valid``
     - dec to buf
     - 1
     - Read request on the CHECK buffer
   * - ``chk_rd_word_a`` / ``chk_rd_word_b``
     - dec to buf
     - 5
     -
   * - ``chk_rd_post_a`` / ``chk_rd_post_b``
     - buf to dec
     - 8Z
     - Posteriors, two cycles later
   * - ``chk_rd_hard_a`` / ``chk_rd_hard_b``
     - buf to dec
     - Z
     - Channel hard decisions of the same words, natural order
   * - ``check_done``
     - dec to buf, out, est, csr
     - 1
     - Pulse, final check over
   * - ``check_done_buffer``
     - dec
     - 2
     -
   * - ``check_uncorrectable``
     - dec
     - 1
     - Nonzero syndrome
   * - ``check_iterations``
     - dec
     - 4
     - Iterations used
   * - ``check_corrected``
     - dec
     - 14
     - Corrected-bit count
   * - ``check_bits``
     - dec
     - 14
     - Sent bits, (28+e)Z

``nyk_buf``, ``nyk_dec`` and ``nyk_out``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``release_start``
     - buf to out
     - 1
     - Pulse at R - (3Z/8 - 1) - 8
   * - ``release_buffer``
     - buf to out
     - 2
     -
   * - ``release_rate``
     - buf to out
     - 4
     -
   * - ``release_fill``
     - buf to out
     - 1
     - Nothing is sent for a fill frame
   * - ``out_rd_valid``
     - out to buf
     - 1
     - Read request on the RELEASE buffer
   * - ``out_rd_column``
     - out to buf
     - 6
     - Column 0..23 (buf maps it to its bank and word)
   * - ``out_rd_post``
     - buf to out
     - 8Z
     - Two cycles later
   * - ``rot_buffer``
     - out to dec
     - 2
     - Rotation lookup
   * - ``rot_column``
     - out to dec
     - 6
     -
   * - ``rot_shift``
     - dec to out
     - 8
     - Rotation r of that column (combinational), 0 for a column above 35

``nyk_out`` latches the flag and iterations from ``check_done``.

Status and events
~~~~~~~~~~~~~~~~~

Each unit gives its status and one-cycle event pulses to ``nyk_csr``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Signals
   * - ``nyk_enc``
     - ``tx_rate`` (4), ``tx_next`` (4), ``tx_pending``, pulses
       ``ev_frame_sent``, ``ev_fill_sent``, ``ev_framing_error``
   * - ``nyk_sync``
     - ``rx_locked``, ``rx_rate`` (4), ``peer_request`` (4), pulses
       ``ev_cw_failed``, ``ev_header_missed``, ``ev_lock_lost``,
       ``ev_rx_rate_change``
   * - ``nyk_buf``
     - pulses ``ev_frame_received``, ``ev_fill_received``,
       ``ev_frame_dropped``, ``ev_frame_stopped``
   * - ``nyk_out``
     - pulses ``ev_frame_delivered``, ``ev_frame_uncorrectable``
   * - ``nyk_dec``
     - ``check_done`` with ``check_corrected``, ``check_bits``,
       ``check_iterations``

``nyk_csr`` gives ``cfg_forced``, ``cfg_forced_rate`` (4),
``cfg_early_stop``, ``cfg_hunt_threshold`` (5), ``cfg_lane_class`` (16), and
the committed ``cfg_threshold`` (8 x 16) and ``cfg_hysteresis`` (16).
``nyk_est`` gives ``our_request`` (4), ``estimate`` (16) and
``estimate_valid``. ``nyk_enc`` takes ``our_request`` and ``peer_request``.

Unit ports
----------

Every unit has ``clk``, ``rst`` and the parameter ``LIFT`` and uses exactly
these port names, so the top connects them by name. Vectors indexed by buffer
b hold buffer b at the low end (bits 4b+3..4b for a 4-bit field). The two write
lanes pack the same way (lane 1 in the upper half).

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports besides ``clk`` and ``rst``
   * - ``nyk_enc``
     - ``s_info_tdata``, ``s_info_tvalid``, ``s_info_tready``,
       ``s_info_tlast``, ``m_code_data``, ``m_code_valid``, ``cfg_forced``,
       ``cfg_forced_rate``, ``peer_request``, ``our_request``, ``tx_rate``,
       ``tx_next``, ``tx_pending``, ``ev_frame_sent``, ``ev_fill_sent``,
       ``ev_framing_error``
   * - ``nyk_sync``
     - ``s_llr_data``, ``s_llr_valid``, ``cfg_hunt_threshold``,
       ``time_now``, ``fill_start``, ``fill_grant``, ``fill_buffer``,
       ``col_valid``, ``col_buffer``, ``col_index``, ``col_llr``,
       ``close_valid``, ``close_buffer``, ``close_rate``, ``close_fill``,
       ``close_stamp``, ``abort_valid``, ``abort_buffer``, ``rx_locked``,
       ``rx_rate``, ``peer_request``, ``ev_cw_failed``,
       ``ev_header_missed``, ``ev_lock_lost``, ``ev_rx_rate_change``
   * - ``nyk_buf``
     - ``time_now``, the sync signals above, ``decode_active``,
       ``decode_start``, ``decode_rate``, ``decode_slot``, ``decode_age``,
       ``decode_deadline``, ``decode_done``, ``decode_done_buffer``,
       ``decode_done_stopped``, ``dec_rd_valid``, ``dec_rd_buffer``,
       ``dec_rd_word_a``, ``dec_rd_word_b``, ``dec_rd_post_a``,
       ``dec_rd_post_b``, ``dec_wr_valid``, ``dec_wr_buffer``,
       ``dec_wr_enable_a``, ``dec_wr_enable_b``, ``dec_wr_word_a``,
       ``dec_wr_word_b``, ``dec_wr_post_a``, ``dec_wr_post_b``,
       ``check_start``, ``check_buffer``, ``check_rate``, ``chk_rd_valid``,
       ``chk_rd_word_a``, ``chk_rd_word_b``, ``chk_rd_post_a``,
       ``chk_rd_post_b``, ``chk_rd_hard_a``, ``chk_rd_hard_b``,
       ``check_done``, ``check_done_buffer``, ``release_start``,
       ``release_buffer``, ``release_rate``, ``release_fill``,
       ``out_rd_valid``, ``out_rd_column``, ``out_rd_post``,
       ``ev_frame_received``, ``ev_fill_received``, ``ev_frame_dropped``,
       ``ev_frame_stopped``
   * - ``nyk_dec``
     - ``cfg_early_stop``, the decode, dec_rd, dec_wr, check and chk_rd
       signals above, ``check_uncorrectable``, ``check_iterations``,
       ``check_corrected``, ``check_bits``, ``rot_buffer``, ``rot_column``,
       ``rot_shift``
   * - ``nyk_out``
     - ``release_start``, ``release_buffer``, ``release_rate``,
       ``release_fill``, ``out_rd_valid``, ``out_rd_column``,
       ``out_rd_post``, ``rot_buffer``, ``rot_column``, ``rot_shift``,
       ``check_done``, ``check_done_buffer``, ``check_uncorrectable``,
       ``check_iterations``, ``m_info_tdata``, ``m_info_tvalid``,
       ``m_info_tlast``, ``m_info_tuser``, ``ev_frame_delivered``,
       ``ev_frame_uncorrectable``
   * - ``nyk_csr``
     - every ``s_axil_`` port, ``irq``, the ``cfg_`` outputs, the status
       inputs ``rx_locked``, ``rx_rate``, ``tx_rate``, ``tx_next``,
       ``tx_pending``, ``peer_request``, ``our_request``, ``estimate``,
       ``estimate_valid``, every ``ev_`` pulse above, ``check_done``,
       ``check_corrected``, ``check_bits``, ``check_iterations``

Until ``nyk_est`` is built the top drives ``our_request`` with 8 and
``estimate_valid`` low.

Shared small modules
--------------------

``nyk_crc16`` is combinational: ``payload`` (16) in, ``crc`` (16) out, the
final XOR applied. ``nyk_scrambler`` gives 16 sequence bits a cycle:
``load`` restarts it at the seed, ``advance`` steps it by 16 bits, and
``pn_bits`` (16) holds p(n)..p(n+15) for the current position, bit 0 first.
At Z = 32 a column is two beats, so the 16-bit step serves every size.
