Carrier-phase recovery design note
==================================

The carrier-phase recovery is built from six units behind the top
``nyk_cpr``. The symbol path runs through the oscillator, two phase searches,
the unwrap and the rotator, and the frame tracker watches the rotated
symbols and sends its corrections back to the unwrap and forward to the
rotator's lookahead. The behaviour at the ports is specified in
``doc/cpr_interface.rst``. This note fixes the units, their ports and the
cycle at which each signal is held, so that the units can be built and
checked separately.

::

     s_sym --> nyk_cpr_nco --(6)--+--> nyk_cpr_bps X --(27)--+--> nyk_cpr_phase --(28)--+
                  ^ frequency     +--> nyk_cpr_bps Y --(27)--+      ^ corrections       |
                  +-------------------------------------------------+------------+      | P, K
                                  +--> nyk_cpr_rotate <-----------------------------------+
                                         |  (32) rotated symbols           ^ fix, marks
                                         +--> nyk_cpr_frame ---------------+--> m_sym (64)
     s_axil --> nyk_cpr_csr (settings, status, counters, irq)

The numbers are the cycles after the beat was on ``s_sym``. Every stage
number and width is a define in ``rtl/nyk_defs.vh`` (``NYK_CPR_*``).

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``nyk_cpr_nco``
     - Input register, phase accumulator, sine table, derotation of the four
       slots, ENABLE carried with the beat
   * - ``nyk_cpr_bps``
     - One per polarization. Sixteen constant rotations as add-shift trees,
       decisions, clipped distances, beat metrics, the 17-cycle delay line
       with the masked window adder tree, pipelined argmin
   * - ``nyk_cpr_phase``
     - Unwrap of both polarizations, the corrections K, the frequency
       detector and the loop with the frequency word
   * - ``nyk_cpr_rotate``
     - Delay of the oscillator output to the estimate, rotation by P and K,
       saturation, the lookahead with its quadrant fix, marks and ACQUIRED,
       output register. The symbols of the delay and of the lookahead wait in
       rings written in place, and only their valids are shifted
   * - ``nyk_cpr_frame``
     - Hard decisions and soft values, pattern distances at both slot
       offsets, control-word reading with CRC-16 (``nyk_crc16``), hunt,
       confirmation, lock, slip decisions, rate state and the nine-length
       search
   * - ``nyk_cpr_csr``
     - AXI4-Lite registers with the codec's conventions, counters
       (``nyk_csr_counter``), sticky events and ``irq``

Unit ports
----------

"Held in c+k" means the signal carries beat c in cycle c + k. A decision
made in cycle d (``doc/cpr_interface.rst``) leaves the frame tracker as a
one-cycle pulse held in cycle d - 1. Its consumers register it once, so its
effects are held from cycle d.

``nyk_cpr_nco``

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``s_sym_data``, ``s_sym_valid``
     - in
     - 64, 1
     - The block's input
   * - ``enable``
     - in
     - 1
     - CONTROL.ENABLE, read in c+1
   * - ``frequency``
     - in
     - 22
     - f from ``nyk_cpr_phase``, read in c+1
   * - ``nco_data``
     - out
     - 72
     - Held in c+6. Slot m at 18m+17..18m, X in the low 9 bits, Y in the
       high 9 bits
   * - ``nco_valid``, ``nco_enable``
     - out
     - 1, 1
     - Held in c+6

``nyk_cpr_bps``

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``pair_data``
     - in
     - 36
     - Held in c+6. The symbol at time 2t in 17:0, at 2t+1 in 35:18, each
       with X in its low 9 bits (slots 0 and 2 for polarization X, slots 1
       and 3 for Y)
   * - ``pair_valid``
     - in
     - 1
     - Held in c+6
   * - ``level``
     - in
     - 6
     - LEVEL, read in c+8
   * - ``window``
     - in
     - 4
     - WINDOW, read in c+20 for the window centred on beat c
   * - ``estimate``, ``estimate_valid``
     - out
     - 4, 1
     - Held in c+27 for the window centred on beat c, with that beat's valid

``nyk_cpr_phase``

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``estimate_x``, ``estimate_y``, ``estimate_valid``
     - in
     - 4, 4, 1
     - Held in c+27
   * - ``correction_valid``, ``correction_x``, ``correction_y``
     - in
     - 1, 2, 2
     - Decision pulse held in d-1, the amounts added to K
   * - ``loop_enable``, ``loop_gain``
     - in
     - 1, 4
     - CONTROL.LOOP and LOOP_GAIN, read in c+28 for the closing beat c
   * - ``frequency_write``, ``frequency_write_data``
     - in
     - 1, 22
     - A FREQUENCY write, pulse held in t+1, new word held from t+2
   * - ``phase_x``, ``phase_y``
     - out
     - 16, 16
     - P, held from c+28 for valid beat c and unchanged by invalid beats
   * - ``quadrant_x``, ``quadrant_y``
     - out
     - 2, 2
     - K, held from d after a correction
   * - ``frequency``
     - out
     - 22
     - f

``nyk_cpr_rotate``

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``nco_data``, ``nco_valid``, ``nco_enable``
     - in
     - 72, 1, 1
     - Held in c+6
   * - ``phase_x``, ``phase_y``, ``quadrant_x``, ``quadrant_y``
     - in
     - 16, 16, 2, 2
     - Read in c+28 for beat c
   * - ``decision_valid``
     - in
     - 1
     - Decision pulse held in d-1
   * - ``fix_x``, ``fix_y``
     - in
     - 2, 2
     - Quarter turns added to the fix of the beats from the header on
   * - ``header_age``
     - in
     - 6
     - (d - 1) - (h + 32): cycles since the header's first beat h was held
       on ``rot_data``, 63 when older
   * - ``header_slot``
     - in
     - 1
     - The header starts in slot 2
   * - ``mark_header``, ``mark_slip_x``, ``mark_slip_y``
     - in
     - 1, 1, 1
     - Sideband marks for beat h
   * - ``acquired_set``, ``acquired_clear``
     - in
     - 1, 1
     - ACQUIRED from beat h on
   * - ``rot_data``, ``rot_valid``
     - out
     - 64, 1
     - Held in c+32. Rotated symbols in the ``s_sym`` layout
   * - ``m_sym_data``, ``m_sym_valid``, ``m_sym_user``
     - out
     - 64, 1, 5
     - The block's output, held in c+64

``nyk_cpr_frame``

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``rot_data``, ``rot_valid``
     - in
     - 64, 1
     - Held in c+32
   * - ``level``
     - in
     - 6
     - LEVEL, read in c+32
   * - ``threshold``, ``slip_threshold``, ``hunt_enable``, ``correct_enable``
     - in
     - 3, 3, 1, 1
     - Read in d-2
   * - ``decision_valid``, ``fix_x``, ``fix_y``, ``header_age``,
       ``header_slot``, ``mark_header``, ``mark_slip_x``, ``mark_slip_y``,
       ``acquired_set``, ``acquired_clear``
     - out
     - as above
     - Held in d-1, to ``nyk_cpr_rotate``; ``decision_valid``, ``fix_x``
       and ``fix_y`` also go to ``nyk_cpr_phase`` as the correction
   * - ``event_candidate``, ``event_acquired``, ``event_found``,
       ``event_missed``, ``event_word_failed``, ``event_slip_x``,
       ``event_slip_y``, ``event_lock_lost``
     - out
     - 1 each
     - Pulses held in d-1
   * - ``state``, ``misses``, ``rate``
     - out
     - 2, 3, 4
     - Tracker state after the decision, held from d-1

``nyk_cpr_csr``

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``s_axil_*``, ``irq``
     - 
     - 
     - The block's register port
   * - ``enable``, ``loop_enable``, ``hunt_enable``, ``correct_enable``,
       ``level``, ``window``, ``loop_gain``, ``threshold``,
       ``slip_threshold``
     - out
     - 1, 1, 1, 1, 6, 4, 4, 3, 3
     - Settings, held from t+2 after a write
   * - ``frequency_write``, ``frequency_write_data``
     - out
     - 1, 22
     - Pulse held in t+1
   * - ``frequency``, ``phase_x``, ``phase_y``, ``quadrant_x``,
       ``quadrant_y``
     - in
     - 22, 16, 16, 2, 2
     - Live values, read in t+1 for a read accepted in t
   * - ``state``, ``misses``, ``rate``
     - in
     - 2, 3, 4
     - Held from d-1, registered once so that STATUS shows them from d
   * - event pulses
     - in
     - 1 each
     - Held in d-1, counted and made sticky at the end of that cycle

Budgets
-------

The latency of 64 cycles is spent as 6 cycles of oscillator, 21 of phase
search (6 to the beat metric, 8 of window lookahead, 3 of adder tree and 4
of argmin), 1 of unwrap, 4 of rotation, 31 of lookahead and 1 of output
register. The tracker decides 7 cycles after the header's last beat is held
on ``rot_data``, so a header may span 23 cycles from its first to its last
beat and still be corrected from its first symbol. The widest adds are the
22-bit accumulator and frequency word, and the multipliers are 9 x 10 bits
(oscillator) and 9 x 9 bits (rotator).

No stage holds a constant or table product together with the adds that
follow it. In the phase search each constant product is registered as the
sum of its added shifted copies and the sum of its subtracted ones, and the
test rotation subtracts them. In the rotator the angle and its table entry
are formed in one cycle, so that each product can take two. These are the
stages of the phase search up to its beat metric and of the rotation, with
the cycle in which each holds beat c:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Registered
   * - c+7
     - ``nyk_cpr_bps``
     - The symbol pair (``pair_reg``)
   * - c+8
     - ``nyk_cpr_bps``
     - Each constant product as its added and subtracted parts
   * - c+9
     - ``nyk_cpr_bps``
     - The 16 test rotations, rounded (``behind_reg``, ``ahead_reg``)
   * - c+10
     - ``nyk_cpr_bps``
     - The clipped errors
   * - c+11
     - ``nyk_cpr_bps``
     - The symbol metrics
   * - c+12
     - ``nyk_cpr_bps``
     - The beat metric
   * - c+28
     - ``nyk_cpr_rotate``
     - The oscillator output read from the delay ring (``delay_reg``), with
       P and K on the ports
   * - c+29
     - ``nyk_cpr_rotate``
     - The table entries C and S of a = (P + 16K - 8) mod 64 and the
       quarter turns a >> 4 (``lookup_*_reg``)
   * - c+30
     - ``nyk_cpr_rotate``
     - The partial products by the high five and the low four bits of C
       and S (``high_*_reg``, ``low_*_reg``)
   * - c+31
     - ``nyk_cpr_rotate``
     - The rounded sums, scaled by 1/256 (``scaled_i_reg``,
       ``scaled_q_reg``)
   * - c+32
     - ``nyk_cpr_rotate``
     - The symbols saturated to -127..127 and turned (``symbol_reg``, on
       ``rot_data``)
