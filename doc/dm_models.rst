Distribution matcher models
===========================

The distribution matcher has a bit-exact model in ``model/dm/``, written from
``doc/dm_interface.rst`` alone. It uses Python integers for the recursions and
NumPy for the traces, and it never looks at the RTL. The testbench's checker
compares the block's ports with it cycle by cycle, and the shaping-gain run in
``doc/dm_accuracy.rst`` uses its matcher.

Recursions
----------

``model/dm/arith.py`` holds the matcher and the dematcher.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``inverse(n)``
     - inv(n) = floor((2^15 + n) / 2n)
   * - ``size(N, W)``
     - k(W), 0 at W = 0
   * - ``shift_bounds(N, W)``
     - Least and most shift count over every output of weight W
   * - ``match(x, k, W, N)``
     - The N output bits, bit i from step i
   * - ``dematch(bits, W, N)``
     - (x, weight_error), with the forced bits and the round-up
   * - ``walk(bits, W, N)``
     - (low, s, R_end, weight_error) of the dematcher's recursion
   * - ``shift_count(bits, W, N)``
     - The block's shift count s
   * - ``extreme_outputs(N, W)``
     - The outputs with the fewest and the most doublings
   * - ``extreme_inputs(N, W)``
     - The inputs whose blocks take the fewest and the most doublings

k(W) comes from our own dynamic program, which does not share code with the
table generator. A path through the recursion costs 2^s / R_end, and because
R_end lies in [2048, 4095] a path with more doublings always costs more. The
cost therefore orders as s first and then -R_end, which we keep as one integer
per state. The program sweeps every range value in [2048, 4095] for each
(n, w) with NumPy. States that no path reaches do not change the result,
because the start state's value depends only on the states it reaches. The
largest k with R_end 2^k <= 2^(12 + s) on the cheapest path is k(W). All four
block sizes take about two seconds and are cached.

The extreme outputs need not be in the matcher's image. ``extreme_inputs``
therefore searches the paths depth first, keeping a prefix only while its
interval of inputs holds an integer, and drops a prefix once the dynamic
program's bound on the doublings still to come cannot beat the best block
found. It takes about a second per W at N = 128.

Block model
-----------

``model/dm/model.py`` models the whole block over a traced run, and
``model/dm/registers.py`` holds the register file, the counters and the sticky
events.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``payload_size(W, lift)``
     - D(W)
   * - ``transmit_frame(bits, W, lift)``
     - The K information bits of a frame from its D(W) client bits
   * - ``receive_packet(info, W, lift)``
     - The packet's D(W) client bits and the weight-error flag of each block
   * - ``run(inputs, outputs, transfers, lift)``
     - The expected ports, registers and counters of a run

``run`` takes the inputs as a dict of per-cycle arrays named after the ports
(``rst``, ``s_data_*``, ``m_info_tready``, ``s_info_*``), the transmit
outputs the same way (``s_data_tready``, ``m_info_tvalid``, ``m_info_tlast``,
``m_info_tdata``), and the AXI4-Lite transfers as in the carrier-phase
recovery's model (cycle t of the later handshake, kind, address, data and
strobes). ``model/dm/traces.py`` reads the testbench's two per-cycle trace
files into these dicts. The result holds:

* ``m_data_tvalid``, ``m_data_tlast``, ``m_data_tuser``, ``m_data_tdata`` and
  ``irq`` per cycle,
* ``m_info_tuser`` per cycle, the start mark expected in every cycle in which
  ``m_info_tvalid`` is high,
* ``irq_status`` and ``status`` (the STATUS value) per cycle,
* ``responses``, one per transfer: ``(rdata, rresp)`` for a read, the response
  for a write, ``None`` when a reset swallows it,
* ``counter_history`` and ``live_counters``,
* ``rx_frames`` with their packets, guard flags and block errors,
* ``tx_frames`` with the W found for each frame on ``m_info``, and
  ``tx_errors``, the transmit faults as (cycle, text),
* ``tx_cut``, the frames on ``m_info`` that a reset cut after some of their
  beats were taken, as (first reset cycle, beats taken).

The receive direction follows from the inputs alone. The model walks the
valid beats of each stretch between resets. A frame ends at a beat with
``s_info_tlast``, at its 24Z/64th beat or in the first cycle without
``s_info_tvalid``, and only the frame that ends with ``tlast`` on its last
beat can give a packet. A frame whose last beat lacks ``tlast`` starts a
discard, which ends after the next beat with ``tlast`` or at the next cycle
without a beat. A frame begun while RX_ENABLE is 0 goes through the same
steps but gives no packet, count or event. A frame still open when reset
rises is dropped without a count, and its remaining beats after reset begin
a new frame.

The transmit direction leaves its timing to the design, so the model takes
``s_data_tready`` and the ``m_info`` handshakes from the trace and checks what
they carry. The client stream is the bits taken on ``s_data``, and each frame
on ``m_info`` must be the matcher's frame of the next D(W) stream bits. Its W
must be a value that TX_COMPOSITION held with TX_ENABLE set in some cycle
between the take of the frame's first client bit and the cycle before its
first beat was offered, with these cycles nondecreasing from frame to frame.
TX_FRAMES, TX_BLOCKS and TX_UNDERRUNS are counted from the traced handshakes.
The start mark is expected in a cycle with ``m_info_tvalid`` high exactly when
no beat of the current frame has been taken since the previous frame's last
beat or since reset.

Readings of the specification
-----------------------------

Where the specification leaves a choice open, the model takes these readings:

* A frame counts as held in every cycle from its first beat to its packet's
  last beat, both included, so a frame whose first beat comes in the cycle of
  an earlier packet's last beat can be the third.
* A third frame is received like a frame with a framing error. It sets RX_W,
  takes its place in the guard and holds RX_BUSY up to its last beat.
* A packet cut by a reset shows its beats before the reset and is not
  counted.
* A frame that a gap ends holds RX_BUSY up to and including the cycle
  without a beat, which is the cycle of its framing error.
* A third frame that a gap ends is counted once, in the cycle without a
  beat, because it ends there.
* ``m_info_tuser`` is checked only while ``m_info_tvalid`` is high, since the
  specification gives no value for it otherwise.

Tests
-----

``model/tests/test_dm_arith.py`` and ``model/tests/test_dm_model.py`` run
under ``model/tests/run.py`` and are listed in ``dv/tests/suite.d/dm_model.txt``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``dm_model_bijection_n16``
     - Every k(W)-bit input at N = 16 for every W matches to W ones, the
       outputs are distinct, and each dematches back
   * - ``dm_model_round_trip_n128``, ``dm_model_round_trip_n32_n64``
     - Random inputs, all zeros, all ones and the inputs of the fewest and
       the most doublings match and dematch back, with s in its bounds
   * - ``dm_model_extreme_inputs_n16``
     - The extreme inputs' shift counts equal the least and the most over
       every input at N = 16
   * - ``dm_model_injectivity_n16``, ``dm_model_injectivity_sampled``
     - R_end 2^k <= 2^(12 + s) on every output at N = 16 and on the extreme and
       200 random outputs per W at N = 16 to 128, and k + 1 breaks it
   * - ``dm_model_size_entropy``, ``dm_model_shift_range``
     - k(W) >= floor(log2 C(N, W)) - 2, and k - 1 <= s <= k + 2
   * - ``dm_model_size_table``, ``dm_model_size_spec``, ``dm_model_inverse_table``
     - k(W) and inv(n) equal the generated tables and the listed values
   * - ``dm_model_wrong_weight_n16``, ``dm_model_wrong_weight_n128``
     - Every block with one 1 too many or too few has a weight error
   * - ``dm_model_round_up``
     - The top k bits of low differ from the input for most inputs
   * - ``dm_model_packets`` and the other ``dm_model_*`` block tests
     - Packet timing and sideband, weight errors, framing errors, a third
       frame in flight, the guard, RX_ENABLE, registers, counters, reset and
       the transmit check on
       hand-built traces, with expected values from the stimulus
   * - ``dm_model_gaps``
     - Gaps after the first beat, in the middle and before the last beat
       each give two framing errors, in the gap cycle and at the early
       ``tlast``, with the event, ``irq`` and RX_BUSY cycles
   * - ``dm_model_gap_discard``
     - The discard after a frame without ``tlast`` ends at a gap or at
       ``tlast``, so the next frame gives its packet
   * - ``dm_model_gap_ignored``
     - Ignored frames with gaps and without ``tlast`` count nothing and
       leave STATUS, and the part after a gap that begins with RX_ENABLE
       set counts
   * - ``dm_model_reset_receive``
     - A reset inside a received frame loses it, and its remaining beats
       give one framing error
   * - ``dm_model_start_mark``
     - The start mark on the first beat of each frame while it waits for
       ``m_info_tready``, on the frame after a back-to-back one and on the
       first frame after a reset that cut one
