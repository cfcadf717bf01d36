Distribution matcher test plan
==============================

The top-level testbench of the distribution matcher (``nyk_dm_tb``) drives
the block only through its ports and compares every output cycle, every
register read and every write response with the bit-exact model
(``model/dm/model.py``). It is SystemVerilog with plain classes and tasks,
reuses the codec testbench's package and runs in Verilator with assertions
on, the bound checkers of ``dv/checkers/nyk_dm_checkers.f`` and a random
initial state. The same bench, built with ``NYK_DM_SYSTEM``, chains the block
with two codecs in shaped mode.

Testbench
---------

The block bench models what sits around the block:

* A client source on ``s_data`` with random, all-zero or all-one data. It
  holds a beat until it is taken, and idles at random and in scripted
  windows, which gives underruns and resumes.
* A codec stand-in. ``m_info_tready`` is high with a given probability and
  low in scripted windows. The receive bursts on ``s_info`` come from a
  schedule that ``dv/dm/run_dm.py`` writes from the case: each frame is
  matched at its own W by the model's matcher from seeded client bits, or is
  random, or has one 1 too many or one too few in a chosen block. Frames
  are placed by the cycle of their first beat or by the distance between
  last beats (456 at 6/7, 584 at 2/3, 200 after a rate step). The schedule
  also sets the rate, iterations and uncorrectable flag in ``s_info_tuser``,
  early, missing and late ``tlast``, extra beats with or without ``tlast``,
  bursts that stop without ``tlast`` as when the codec is reset, and cycles
  without valid before any beat of a burst after its first.
  Between beats the data, ``tlast`` and ``tuser`` lines carry noise.
  A gap splits a burst into two frames, and the block relies on the codec's
  spacing for every frame it sees. The schedule is therefore refused when
  any two frames, the parts of a split burst included, end less than 200
  cycles apart or less than 656 cycles from the frame two later, so a gap
  inside a burst lasts at least 200 cycles less the beats after it.
* A firmware model on AXI4-Lite with random delays between the channels, or
  accesses placed on an exact cycle, at any time in traffic. Case files name
  registers through ``sw/nyk_dm_regs.h``.
* Resets in traffic of any length. The last reset cycle can present a write
  and a read, so both are taken in the first cycle after reset. A reset can
  also wait from its cycle until a given number of beats of a frame on
  ``m_info`` have been taken, so that it cuts that frame.

Every run writes ``dm_in.trc`` (every input), ``dm_out.trc`` (every output)
and ``dm_axi.trc`` (every AXI4-Lite transfer) to ``build/dm/runs/<case>``.
With ``--simulator second`` the same bench runs in the four-state simulator
from an unknown start (``build/dm/runs_second/<case>``). There the check reads
the unknown data and ``tlast`` of ``m_info`` while its valid is low as zero,
and fails on any other unknown value in the traces.

The system bench replaces the stand-in with a near codec that encodes the
block's frames and a far codec that decodes them and returns them on
``s_info``, both at LIFT = 256. Each has its own SHAPE, SHAPE_OFFSET and
CONFIG, written by a codec firmware script. The near line goes through the
16QAM mapping of the line (bits 4m..4m+3 of a beat are sI, aI, sQ, aQ of slot
m), AWGN and the max-log demapper with the reference gain of 1.75. The far
codec's own line returns to the near codec without noise. The bench logs
every header on the near line and can corrupt the control words of a given
number of rate announcements on their way to the far end. The block's
``m_info_tuser`` drives the near codec's start mark ``s_info_tuser``, and the
far codec's start mark is tied low.

The bench's first reset covers all three blocks. Later resets of the case
reach the block alone, and each codec can be reset alone at a given cycle for
any number of cycles. The last cycle of a codec reset presents a write of
SHAPE and a read of STATUS, and both must be taken in the first cycle after
it. The codec script then restores SHAPE_OFFSET and the rate. Every codec
reset is logged in ``sys_resets.trc``.

Checks
------

In the simulation:

* Readies, valids and ``irq`` are low in every cycle with ``rst`` high, no
  control output is unknown out of reset, and the AXI4-Lite readies are high
  in the first cycle after reset.
* ``m_data`` carries zero data, ``tlast`` and ``tuser`` while
  ``m_data_tvalid`` is low.
* ``m_info`` holds its beat, ``tlast`` and ``tuser`` until the beat is
  taken, keeps ``tvalid`` high from a frame's first beat to its last, has
  24Z/64 beats a frame and has ``m_info_tuser`` on the first beat alone.
* AXI4-Lite responses are held until taken, and an access unanswered for 256
  cycles fails.
* A transmit direction that neither takes a client beat nor offers a frame
  for the case's watchdog time fails, and so does a run that does not reach
  its last cycle.

After the run, ``dv/dm/dm_check.py`` runs the model over the traced inputs
and the transmit handshakes and compares:

* ``m_data_tvalid``, ``tlast``, ``tuser`` and ``tdata`` in every cycle,
  which fixes every packet's content, order and flags and puts its last beat
  at the specification's fixed latency after the frame's last beat.
* ``irq`` in every cycle, and every write response, read value and read
  response.
* ``m_info_tuser`` in every cycle with ``m_info_tvalid`` high, which must
  mark the first beat of every frame, also while it waits for
  ``m_info_tready`` and on the first frame after a reset that cut one.
* Every frame on ``m_info``, which must be the matcher's output for the next
  client bits at a W that TX_COMPOSITION held in the window that the
  specification allows, with no client bit lost or repeated.
* Integrity on the port itself, apart from the model: the packet of every
  frame matched at another W than the receiver's must have BAD set.

Each case also states figures that its run must reach, such as the number
of packets, flagged packets and framing errors, the latencies seen and the
closest spacing of frames, so a run that does less than its case says fails.
The figures of the receive framing are counted by the model from the traced
inputs. They are the framing errors that a gap ends (``gap_framing_errors``),
the ignored frames that a gap ends (``ignored_gap_frames``), the discards
that a gap ends (``discards_ended_by_gap``), and the frames on ``s_info`` and
``m_info`` that a reset cut (``rx_frames_cut_by_reset``,
``tx_frames_cut_by_reset``).
Packets on the port are paired with the model's frames in order, so that a
packet out of place still gives its measured latency.

Through the codec, the check also requires:

* Every packet without BAD holds exactly the client bits of a transmitted
  frame, and these frames follow the order in which they were sent. A frame
  that the codec does not deliver is counted as skipped.
* With the client valid in every cycle, no fill frame on the near line after
  the first data frame, counted from the logged headers.
* ``m_info_tuser`` is high on the first beat of every frame and on no other
  beat.
* Every burst on ``s_info`` of 24Z/64 beats with ``tlast`` on its last beat
  alone gives a packet, unless a reset of the block comes before its
  packet's last beat. Every other burst begun with RX_ENABLE set is a
  framing error, and RX_FRAMING_ERRORS must hold their number. These counts
  come from the traced ``s_info`` and the specification's framing, apart
  from the model, because the codec never leaves a gap inside a frame.
* A reset of the block that cuts a frame on ``m_info`` costs the near codec
  one framing error, so its FRAMING_ERRORS, read at the end of the run, must
  equal the number of cut frames. The check also gives the beats of every
  cut frame that the codec had taken, and each reset case states them.
* A frame sent at least 4000 cycles before the end of its epoch (the time a
  frame at 6/7 needs to come back with margin) must come back as an
  unflagged packet. Client bits are scored over the whole run, so a frame
  sent before a reset of the block can still come back after it.
* With the client idle at the end of the run, every whole frame on
  ``m_info`` must be sent on the line as a data frame.

Cases
-----

Every case is a file ``dv/tests/cases/dm_<name>.json`` run by
``python3 dv/dm/run_dm.py dm_<name>`` and listed in
``dv/tests/suite.d/dm.txt``. ``make test-dm`` runs them all.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
     - Target
   * - dm_smoke
     - A short run at W = 37 in both directions
     - Exactness
   * - dm_w0, dm_w1, dm_w64, dm_w37
     - W = 0, 1, N/2 and 37 in both directions, client gaps at 37
     - Exactness
   * - dm_zero_data, dm_one_data
     - All-zero and all-one client data at W = 37
     - Exactness
   * - dm_back_to_back
     - 14 frames at 6/7 with their last beats 456 cycles apart
     - Receive latency
   * - dm_bursts_200
     - Frames at 2/3 and steps to 6/7 with two bursts 200 cycles apart,
       four times
     - Receive latency
   * - dm_bursts_200_extremes
     - The same spacing at W = 1 and W = 64
     - Receive latency
   * - dm_weight_errors, dm_weight_errors_edges
     - Blocks with one 1 too many and one too few at the first, middle and
       last block, a random frame, and W = 1 and 64
     - Integrity
   * - dm_w_mismatch
     - Frames matched at 37 received at 40
     - Integrity
   * - dm_w_change, dm_w_zero_change, dm_guard
     - A change of W in traffic at both ends, to and from W = 0 in the
       order the specification gives, and GUARD of 0, 1, 8 and 15
     - Integrity
   * - dm_uncorrectable
     - Frames with the codec's uncorrectable flag
     - Integrity
   * - dm_backpressure
     - ``m_info_tready`` at 60 % and long low windows
     - Exactness
   * - dm_underrun
     - Client idle windows of thousands of cycles and of three cycles, the
       UNDERRUN event and its clear
     - Exactness
   * - dm_tx_enable, dm_rx_enable
     - Either direction switched off and on in traffic, frames ignored
     - Exactness
   * - dm_reset_traffic
     - Resets of 1, 3 and 5 cycles in traffic, one inside a burst, each with
       an access in the first cycle after it
     - Exactness
   * - dm_reset_repeated
     - Eight pairs of resets while packets are in flight, the second 1 to 8
       cycles after the first falls, each of 1 to 3 cycles, the compositions
       written again after each pair
     - Exactness, no checker assertion across either reset
   * - dm_framing
     - Early, missing and late ``tlast``, and a burst with two gaps of 300
       cycles, which gives three framing errors
     - Exactness
   * - dm_rx_gap
     - Gaps after the first beat, in the middle, before the last-but-one and
       the last beat and two in one burst, with IRQ_STATUS cleared between
       them and counter snapshots taken two cycles before, one cycle before
       and in the cycle of a gap
     - Exactness
   * - dm_rx_gap_discard
     - The discard after a missing ``tlast`` ended by the gap before the next
       frame, extra beats ended by ``tlast``, by a gap and without ``tlast``,
       and frames ignored with RX_ENABLE at 0 with gaps, a missing
       ``tlast`` and extra beats, with RX_ENABLE set again inside a gap
     - Exactness
   * - dm_rx_gap_guard
     - A change of W with GUARD 5, where the four parts of two bursts split
       by gaps take guard places and an ignored frame takes none, so that
       the fifth place falls on a whole frame
     - Integrity
   * - dm_rx_cut
     - Bursts that stop after 1, 48 and 95 beats, and one while RX_ENABLE is
       0, each followed by a whole frame 200 cycles later, then three bursts
       that stop after a quiet stretch, with STATUS read exactly in the
       cycle without a beat and in the cycle after it
     - Exactness
   * - dm_reset_mid_frame
     - Resets that wait for 40 and 90 beats of a frame on ``m_info`` to be
       taken, with ``m_info_tready`` at 70 %, resets after the first and the
       50th beat of a received frame, and one reset that cuts a frame in
       both directions, each with a write and a read in the first cycle
       after it
     - Exactness
   * - dm_registers
     - Every register, strobes, refused values, read-only and unmapped
       addresses, snapshot, clear and both, W1C, exact-cycle accesses and
       STATUS polled through a frame
     - Exactness
   * - dm_z32_w8, dm_z32_w3, dm_z32_w0_reset
     - LIFT = 32 at W = N/2, 3 and 0, with bursts 200 apart, backpressure
       and a reset inside a burst
     - Exactness, receive latency
   * - dm_random_301..303
     - Random cases on fixed seeds from ``dv/dm/random_cases.py``
     - Exactness, integrity
   * - dm_random_304, dm_random_307
     - Random cases from ``dv/dm/random_cases.py --gaps`` at LIFT 32 and
       256, which add gaps inside frames and extra beats, a stretch with
       RX_ENABLE at 0, a reset at a cycle and one inside a frame on
       ``m_info``
     - Exactness, integrity
   * - dm_mix_rx_kinds_z256, _z32
     - Random receive traffic on fixed seeds, 120 bursts at LIFT 256 and 150 at
       LIFT 32. Bursts end early, stop without ``tlast``, miss ``tlast``, carry
       extra beats or have a gap, and whole frames carry weight errors, random
       data or the uncorrectable flag. About one frame in eight is ignored with
       RX_ENABLE at 0, the receiver's W is drawn afresh for about one in seven,
       GUARD is 0 to 2, and resets fall inside received frames. Counter
       snapshots follow the packets and frame ends. M73 and M90 are killed by
       the LIFT 256 case.
     - Exactness, integrity, receive latency, packets and cut frames
   * - dm_mix_rx_abort_z256, _z64, _z32
     - Fifteen ways for a burst not to give a packet, each at W = 0 and at a
       shaped W and each followed by two whole frames of both kinds in both
       orders, placed as close as the codec's spacing allows. The bursts end
       early after one or two beats and around the end of the matcher blocks,
       stop without ``tlast`` at the start, in the blocks and near the end,
       miss ``tlast``, carry extra beats, have a gap at the start or around the
       end of the blocks, or are ignored. M69 and M89 are killed by the LIFT 32
       case.
     - Exactness, receive latency, 120 packets
   * - dm_mix_rx_edges_z256
     - RX_COMPOSITION, or RX_ENABLE in every sixth frame, written on an exact
       cycle so that the new value is held from one cycle before, at, one or
       two cycles after a frame's first beat, at W = 0 and at shaped W with
       GUARD 0 to 2. A frame whose first beat comes before the change is sent
       at the W held before it. M89 and M90 are killed by this case.
     - Exactness, receive latency
   * - dm_mix_tx_issue_z256, _z32
     - ``m_info_tready`` held low for 40 cycles while 1 to 6 or 8 beats, half a
       frame or a whole frame remain, with TX_ENABLE pulsed at the start of the
       window or three cycles later, so that the next frame begins in the other
       buffer while they wait. The pairs of frames take every order of W = 0
       and shaped W (37, or 3 at LIFT 32), and every second pair is followed by
       a frame alone. The windows are placed from the block's present latency
       from TX_ENABLE to the first beat on ``m_info``, so they must be placed
       again if that latency changes. M72 and M86 are killed by the LIFT 32
       case.
     - Exactness, 45 frames transmitted
   * - dm_mix_tx_random_z256, _z32
     - Random transmit traffic on fixed seeds with TX_COMPOSITION written with
       0 or one shaped W (1 at LIFT 256, 8 at LIFT 32), TX_ENABLE low for 3 to
       600 cycles, ``m_info_tready`` low windows of 1 to 250 cycles, client
       idle windows and gaps, and four resets, two of them inside a frame on
       ``m_info``, each followed by a write of TX_COMPOSITION and a read of
       STATUS in the first cycle after reset. M72 and M86 are killed by the
       LIFT 256 case.
     - Exactness
   * - dm_mix_*
     - The ten cases are written by ``dv/dm/mix_cases.py``. They were written
       against the mutants M64, M65 and M77, which had survived the suite. All
       three survive every one of them and are proved equivalent instead.
     - Mutants
   * - dm_corner_blocks_w11, _w37, _w64
     - Every block of every frame in both directions takes the input of
       the fewest or of the most doublings, from the model's search
     - Exactness
   * - dm_second_registers, dm_second_reset_traffic, dm_second_z32_w3,
       dm_second_reset_mid_frame
     - Four block cases in the four-state simulator from an unknown start
     - Exactness
   * - dm_system_rate_steps
     - Shaped mode at W = 37, rates 2/3 to 6/7 and back in steps
     - Transmit throughput, exactness
   * - dm_system_lost_announcements
     - A step from 2/3 to 6/7 with all four announcements lost
     - Exactness through the codec
   * - dm_system_odd_even
     - Extension counts 3, 4 and 7 in shaped mode at W = 20
     - Exactness through the codec
   * - dm_system_shape_mismatch
     - Near codec shaped, far codec not
     - Integrity
   * - dm_system_w_mismatch
     - W = 37 sent and W = 40 received through the codec
     - Integrity
   * - dm_system_w_change, dm_system_w_zero_change
     - W changed in traffic at both ends through the codec, 37 to 40, and
       0 to 37 and back in the order the specification gives, GUARD 8
     - Integrity
   * - dm_system_throughput_w0, _w1, _w37, _w64
     - Client always valid at four W, at 6/7, a step to 2/3 and back
     - Transmit throughput
   * - dm_system_reset_tx_w0_k1, _k47, _k94, _k95
     - The block alone reset for 1 or 3 cycles after the near codec has
       taken 1, 47, 94 or 95 beats of a frame, at W = 0 with the client valid
       in every cycle
     - Framing across resets
   * - dm_system_reset_tx_w37_k1, _k47, _k94, _k95
     - The same at W = 37, with the client idle from the reset until
       TX_COMPOSITION has been written again and RX_COMPOSITION written
       with GUARD 0 in the first cycle after reset
     - Framing across resets
   * - dm_system_reset_rx_k5, _k47, _k89
     - The far codec alone reset for 1 to 3 cycles after it has delivered 5,
       47 or 89 beats of a frame, then relocking, at W = 37 and 0
     - Framing across resets

Results
-------

The figures below come from one run of ``make test-dm`` on this branch with
every case at its committed seed, random initial state and the bound
checkers on, after the units of the transmit, lane and receive designs and
the model had been merged. Each case's figures are in its run log and in
``build/dm/runs/<case>/dm_summary.json``.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Cases
   * - Exactness
     - Every block case and every system case equals the model in every
       cycle of ``m_data`` and ``irq``, in every frame on ``m_info`` and in
       every register access. No client bit is lost or repeated on
       transmit, and the corner blocks of the fewest and most doublings at
       W = 11, 37 and 64 come back exact.
     - all ``dm_*``
   * - Receive latency
     - 480 cycles from the frame's last beat on ``s_info`` to the packet's
       last beat, for every packet of every case, at LIFT 256 and 32, at
       W = 0, 1, 3, 8, 11, 37 and 64, with frames 456 apart and with pairs
       of frames 200 apart. This is the specification's fixed value and
       within the limit of 512.
     - dm_back_to_back, dm_bursts_200, dm_bursts_200_extremes,
       dm_corner_blocks_w*, dm_z32_*
   * - Transmit throughput
     - With the client valid in every cycle, no fill frame after the first
       data frame at W = 0, 1, 37 and 64 over 6/7, a step to 2/3 and back,
       and at W = 37 over rate steps 2/3, e = 5, 6/7, 2/3, 6/7. The near
       codec's FILL_FRAMES_SENT read at the end of each run (2 or 3) equals
       the fill frames sent before the first data frame.
     - dm_system_throughput_w*, dm_system_rate_steps
   * - Integrity
     - No packet of a frame matched at another W than the receiver's leaves
       without BAD: 8 of 8 in dm_w_mismatch, 2 and 3 across the changes of
       dm_w_change and dm_w_zero_change, 8 in the random cases, 10 of 10
       through the codec in dm_system_w_mismatch. Across changes of W in
       traffic through the codec, every unflagged packet is a sent frame
       received at its own W (8 of 22 and 16 of 28 packets flagged). With
       the shaped mode different at the two ends, all 10 packets leave
       flagged.
     - dm_w_*, dm_guard, dm_random_*, dm_system_*_mismatch,
       dm_system_w_*change
   * - Shaped line order through the codec
     - A step from 2/3 to 6/7 with all four announcements corrupted, and
       extension counts 3, 4, 7 and 8, deliver every packet unflagged and
       exact (16 and 17 packets).
     - dm_system_lost_announcements, dm_system_odd_even
   * - Framing across resets
     - A reset of the block alone after the near codec has taken 1, 47, 94
       or 95 beats of a frame costs the codec one framing error, and every
       whole frame on ``m_info`` is sent as a data frame (18 of 18 at W = 0,
       17 of 17 at W = 37). Every frame sent after the reset comes back
       unflagged and exact, and the longest round trip is 3344 cycles. A
       reset of the far codec alone after it has delivered 5, 47 or 89 beats
       gives one RX_FRAMING_ERRORS, and every whole burst after it gives a
       packet (14, 15 and 14 packets, 8 or 9 after the reset). The model
       comparison of these three cases fails, because the model does not
       yet end a frame at a cycle without ``s_info_tvalid`` (known
       failures).
     - dm_system_reset_*

The figures of framing across resets come from a later run of the
``dm_system_`` cases alone (``python3 dv/run_tests.py -k dm_system_``, a
part of ``make test-dm``), after the start mark and the gap rule had been
merged.

Through the codec at 6/7, five frames are in flight when the receiver
follows the transmitter 400 cycles later (two held in the block, three in
the codec). A run of dm_system_w_zero_change with GUARD 4 left the fifth
frame matched at W = 37 unflagged at W = 0, with wrong client bits. The
committed case uses GUARD 8, the reset value, which flags all five. The
specification does not yet give the smallest GUARD that the change
procedure needs.

The run of ``make test-dm`` (all 101 tests whose name holds ``dm_``,
including the unit benches and model tests of the block) passed in 14.6
minutes and 32.5 minutes of CPU with 8 jobs on a shared machine. The system
bench's build, two codecs at LIFT = 256, is its longest step, about 7 to 9
minutes there, so the suite is not within ten minutes of CPU. The suite now
starts that build first, so that the block cases run beside it.

After the start mark on ``m_info`` and the receive gap rule were merged, we
ran the block cases again one at a time with ``python3 dv/dm/run_dm.py``,
which is what ``make test-dm`` runs for each of them. All 40 block cases
equal the model in every cycle of ``m_data``, ``irq`` and ``m_info_tuser`` and
in every register access, with the bound checkers on, and the four
dm_second cases pass in the four-state simulator. The new cases give these
figures, all with the receive latency of 480 cycles:

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - dm_rx_gap
     - 13 framing errors, 7 of them in the cycle without a beat, and 6
       packets. The snapshots two cycles and one cycle before a gap leave
       its error out, and the one in the cycle of the gap takes it in.
   * - dm_rx_gap_discard
     - 8 framing errors, 5 discards ended by a gap, 5 ignored frames of
       which 2 end at a gap, and 5 packets
   * - dm_rx_gap_guard
     - 4 framing errors, 1 ignored frame and 4 packets, of which the one in
       the fifth guard place is flagged CHANGE
   * - dm_rx_cut
     - 6 framing errors, each in the cycle after the burst's last beat, and
       6 packets, every whole frame 200 cycles after a cut one included
   * - dm_reset_mid_frame
     - 3 frames on ``m_info`` cut after 41, 90 and 53 beats, each followed
       by a start-marked frame, 3 received frames cut, 3 framing errors and
       7 packets
   * - dm_framing
     - 7 framing errors, 2 of them at a gap, and 5 packets
   * - dm_random_304, dm_random_307
     - 10 and 8 framing errors (6 and 3 at a gap), 5 and 6 packets, and 2
       and 1 frames on ``m_info`` cut by a reset

In the system cases a reset of the block alone lands inside a burst on ``s_info``
when the near codec has taken more than 32 beats of a frame at 6/7, so the
transmit reset cases at 47, 94 and 95 beats also cut a received frame. The
rest of that burst begins in the first cycle after reset, before any write
can take effect, so it is received at W = 0. At W = 37 the next frame then
starts a guard, and with GUARD 8 the eight frames after it leave flagged. The
W = 37 cases therefore write GUARD 0 in the first cycle after reset, and
GUARD 8 again 700 cycles later, once the first whole frame after reset has
begun. Firmware that resets the block alone in traffic at W >= 1 loses those
frames unless it does the same.

Counter saturation is left to the proofs, since no simulated run reaches
2^32 increments. Line and branch coverage of the block comes from the CI run
with coverage builds, which ``dv/dm/run_dm.py`` supports for the block bench
(the system bench keeps its normal build).
