Distribution matcher architecture
=================================

This note gives the unit split of ``nyk_dm`` and the interfaces between its
units. What the ports and registers show is in ``doc/dm_interface.rst``. All
units run on ``clk`` with the synchronous reset ``rst``. N = LIFT/2 is the
block size, and buses that carry a block are N bits wide.

.. code-block:: text

   s_data --> nyk_dm_in --blocks--> nyk_dm_match (TX_LANES) --blocks--> nyk_dm_frame --> m_info
                  |                                                       ^
                  +--------------------------raw beats, frames------------+
   s_info --> nyk_dm_deframe --blocks--> nyk_dm_dematch (RX_LANES) --results--> nyk_dm_out --> m_data
                  |       ^ raw beats read back                                  ^
                  +-------+----------------frames, framing errors----------------+
   s_axil --> nyk_dm_csr (settings to every unit, counters, events, irq)

Transmit
--------

``nyk_dm_in`` owns the client stream. It takes 64-bit beats into a gearbox
and begins a frame only when ``nyk_dm_frame`` grants a free frame buffer
(``frame_grant``) and it holds the frame's first client bit, so nothing after
the input ever stalls and W is never sampled before the beat of that bit. At a frame's
beginning it samples TX_ENABLE and W, tells the frame unit (``begin_valid``,
``begin_weight``) and then hands out the frame's 28 blocks to the matcher and
its raw bits to the frame unit as 64-bit beats, in stream order. At W = 0 it
sends 24Z/64 raw beats and no block.

``nyk_dm_match`` holds TX_LANES lanes, and each lane interleaves
TX_INTERLEAVE blocks in its loop pipeline, taking one step of one block a
cycle. A block that is handed over waits in a queue of two blocks
(``block_ready`` is high while the queue has room) until the next lane in turn
has a free slot at its entry, and starts in the handover cycle itself when the
queue is empty and a slot is free. The loop has four stages:

#. T0 as the sum of the two partial products of R by the ratio.
#. The compare with V, the subtract, and the ratios (n - w) inv(n) of both
   possible next states.
#. The normalizing shift of R and V, with V taking the next input bits, and the
   choice of the next ratio by the bit.
#. The two partial products of the new R by the top and bottom 7 bits of the
   ratio.

Every block takes the same number of cycles from its start, so blocks leave in
the order they started, one a cycle at most, and no reorder buffer is needed.
A lane reads the block's input bits from its own copy, left aligned, one bit
per doubling.

``nyk_dm_frame`` keeps two frame buffers of 24Z/64 words of 64 bits in
``nyk_ram_1r1w``. Raw beats are written at their place as they come, blocks as
they leave the matcher, and a frame whose last block and last raw beat are
written is offered to the codec, oldest first, under ``m_info_tready``. A
buffer is granted again to ``nyk_dm_in`` once its last beat has been taken.

The read-out issues one store read a cycle and keeps a skid register behind
the output register, so a frame once started leaves without a gap. Each beat
carries two flags with its data through the return, skid and output
registers: its frame's first beat, set when the read address is beat 0, and
its last beat. ``m_info_tuser`` is the first-beat flag and ``m_info_tlast``
the last-beat flag of the output register, both low while ``m_info_tvalid``
is low. After a reset the first read is beat 0 of a buffer, so the first
frame offered carries the start mark even when the codec still holds the cut
frame.

The raw beats and the blocks are written into two stores, because the raw
beats of one frame and the blocks of the same or the other frame can arrive
in the same cycle and a store has one write port. The raw store holds both
buffers whole (2 x 24Z/64 words of 64 bits), since a frame at W = 0 is raw
throughout. The block store holds the 28 blocks of each buffer in rows of
max(N, 64) bits, so a row is one block at Z >= 128 and gathers two or four
blocks at Z = 64 and Z = 32. A frame at W >= 1 reads its first 28N/64 beats
from the block store and the rest from the raw store.

``nyk_dm_in`` keeps the client bits in a register of max(N, 64) + 64 bits
with the first stream bit at the top. In each cycle it either appends a beat
or takes a block or a raw beat, never both, so that each path holds one
barrel shift. A frame needs at most 96 appends and 96 takes, well inside the
shortest frame period.

Receive
-------

``nyk_dm_deframe`` counts the beats of each frame on ``s_info``, samples
RX_ENABLE, W and GUARD at its first beat and decides framing errors. It writes
the beats into one of two frame buffers and hands each block to the dematcher
as soon as its N bits are in (two beats at Z = 256). At a frame's last beat it
passes the frame's descriptor (W, guard flag, rate, uncorrectable flag) to
``nyk_dm_out``, or a framing error that discards it.

A frame ends in one of four ways, and every one but the first is a framing
error:

* its last beat with ``s_info_tlast``,
* ``s_info_tlast`` on an earlier beat,
* its last beat without ``s_info_tlast``, after which the deframer discards
  beats up to the next ``s_info_tlast`` or the next cycle without a beat,
* a cycle without ``s_info_tvalid`` before its last beat.

The last case has no beat, so the frame's buffer, its block count for
``abort_valid`` and ``rx_framing_error`` are taken from the frame registers in
that cycle. The gap also clears the discard, and the next beat begins a frame.
A frame begun with RX_ENABLE low runs through the same states and reports
nothing.

At LIFT = 32 and 64 several blocks share a beat, and the beats of the block
region wait in a queue while the blocks leave one a cycle. The queue holds
one frame's block region.

Both this queue and the dematcher's slots (see Sizing) rely on the codec's
spacing of 200 cycles between the last beats of two frames. The two halves of
a burst split by a gap are two frames, so a split with less than 200 cycles
between their last beats breaks that spacing. Such traffic can overrun the
queue or the slots, and then blocks are lost and the packets of the next
frames carry wrong bits without a flag. A burst that stops, as when the codec
is reset alone, adds no frame and keeps the spacing.

``nyk_dm_dematch`` holds RX_LANES lanes of RX_INTERLEAVE blocks each, behind
a queue of four blocks with no ready. Its loop is the matcher's without the
compare, because the received bit is known, in three stages:

#. T0 from the partial products, and the bit, forced to 0 at w = 0 and to 1
   at w = n.
#. The subtract, the normalizing shift of R and the next ratio.
#. The index update and the partial products of the next step.

The index low is kept in carry-save form: a 12-bit bottom register, the bits
above it and a carry vector, all shifting together. A carry out of the bottom
sets the lowest bit of the carry vector, which is always clear at that point,
because after a carry the interval ends below the next multiple of 4096 until
the next doubling. A shift counter starts at 12 - k(W), so it ends as
m = 12 + s - k(W).

The lanes finish one block a cycle at most, so one index unit serves them all.
It takes low + 2^m - 1 as three addends compressed to two, adds them in 16-bit
chunks for a carry in of 0 and of 1, and in the next cycle selects the chunks
by their carries and takes k(W) bits from bit m. A block that waited in the
queue is then held back by the cycles it did not wait, up to 3, so that every
result leaves a fixed number of cycles after its ``block_valid``, in block
order.

``nyk_dm_out`` stores each frame's 28 results and, at its fixed time, sends
the packet: a gearbox joins the results' k(W) bits and then the raw bits read
back from the deframe buffer into 64-bit beats. A timer started at the frame's
last beat on ``s_info`` fixes the packet's first beat at
t + 480 - (ceil(D(W)/64) - 1). The frame's buffers are freed after its packet.

The gearbox works in two parts, so no wide shift depends on a running
position within one cycle. The packer (``nyk_dm_out_pack``) places each result
at its bit position as it arrives, with one right shift by 64 + N - k - f over
three pipeline stages (f is the fill of the current word), and writes every
completed 64-bit word into an even and an odd word store, so a result of more
than 64 bits can complete two words at once. The part word left after block
27 is kept in a register. At the packet's time the sequencer reads the words
and then the raw beats, and the raw beats are shifted up by r = 28k mod 64 over
two stages, each filling its top with the carry of the beat before.

The output unit needs the result of block j by cycle
t + 472 - B + floor(jk/64), with B = ceil(D(W)/64), because that result's first
word is read five cycles later, and the result of block 27 also by t + 480 - B,
because the first beat carries the weight errors of all 28 blocks. At
LIFT = 256 the second bound is the one that binds. Some frames
of the unit bench (test ``dm_unit_out``) deliver every result exactly at these
cycles. With beats in consecutive cycles and the dematcher's fixed latency of
3(N - 1) + 9 cycles, the least margin over every W and block is:

.. list-table::
   :header-rows: 1

   * - LIFT
     - Dematcher latency
     - Least margin
     - Where
   * - 256
     - 390
     - 35
     - W = 56 (B = 94), block 27
   * - 128
     - 198
     - 254
     - W = 29 (B = 47), block 27
   * - 64
     - 102
     - 349
     - W = 13 (B = 23), block 27
   * - 32
     - 54
     - 394
     - W = 1 (B = 7), block 27

The margin is the same for back-to-back frames and for two frames 200 cycles
apart, because the latency of the dematcher does not depend on the spacing.

Every frame that the deframer stores is announced with ``store_valid``, and
the output unit keeps a queue of up to four result groups, one per shaped
frame, so it knows the slot and k(W) of each result before it arrives. A frame
that ends in a framing error can already have blocks in the dematcher. The
deframer frees its buffer in the cycle that ends the frame and reports the
number of blocks with
``abort_valid``, and the output unit drops that many results. Such results can
arrive after the next frame has taken the buffer, and they neither write its
weight errors nor outlast its own results, which come after them.

The receive side holds two frames. By the codec's release latencies, frames
two apart leave the codec at least 656 cycles apart (two periods of 456 cycles
less the largest step of the release latency, 256 cycles), so a buffer is
always free when a frame begins. Packets never overlap, because two frames
that end well are at least 24Z/64 beats apart and no packet is longer, but two
packets can touch. The next packet can then start while the last items of the
previous one are still in the gearbox, so every stage after the read takes its
settings from the slot that travels with the item.

Sizing
------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Reason
   * - TX_LANES x TX_INTERLEAVE
     - 12 x 4
     - a block holds its slot for 4N = 512 cycles, so the 48 slots take the 28
       blocks of a frame in 299 cycles, 34% inside the shortest frame (456
       cycles). With 10 lanes (358 cycles) the loopback tests at Z = 256 and
       W >= 1 (``dm_loop_w1_z256`` and others) saw a fill frame after the
       first data frame of a codec at 6/7, because the second frame after an
       idle matcher waits for the first frame's slots.
   * - RX_LANES x RX_INTERLEAVE
     - 20 x 3
     - the loop needs three stages at 600 MHz, because the multiply of R by
       the ratio alone takes most of a cycle; L x P >= 56 holds the blocks of
       two frames 200 cycles apart at once, so no block waits for a slot

The planned 14 x 2 does not fit. Besides its two-stage loop, blocks that come
every second cycle would all meet the same phase of a two-stage loop, so only
14 of a frame's 28 blocks could start without waiting. At 20 x 3 blocks two
cycles apart fall on the three phases in turn. In ``dm_unit_burst_z256``
(frames of 28 blocks, one every second cycle, last beats 200 cycles apart) no
block waited for a slot.

Lane timing
~~~~~~~~~~~

The cycles below are fixed for every block. The matcher's are counted from the
cycle in which the block starts in a lane, which is its handover cycle when the
queue is empty and a slot is free.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
     - LIFT 256
     - LIFT 32
   * - matcher start
     - ``match_valid``
     - 4(N - 1) + 5
     - 513
     - 65
   * - ``block_valid`` of the dematcher
     - ``result_valid``
     - 3(N - 1) + 9
     - 390
     - 54

The receive latency budget at Z = 256: block 27 of a frame is complete on
``s_info`` 40 cycles before the frame's last beat t, and with one cycle in the
deframer its result is held from t + 351. The packet's first beat, which
carries the weight-error flag of all 28 blocks, is at t + 387 for W >= 56, and
the output unit needs that result by t + 386, which leaves 35 cycles (see
`Receive`_ for every LIFT).

Unit interfaces
---------------

Every valid below is a single-cycle pulse with its data, and none has a ready
unless listed. Settings reach the units from ``nyk_dm_csr`` as plain levels.
The units take the parameter ``LIFT``, and the lanes also ``LANES`` and
``INTERLEAVE`` (TX_LANES and TX_INTERLEAVE, or RX_LANES and RX_INTERLEAVE, of
the top).

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
   * - nyk_dm_frame
     - nyk_dm_in
     - ``frame_grant`` (a buffer is free for a new frame; level)
   * - nyk_dm_in
     - nyk_dm_frame
     - ``begin_valid``, ``begin_weight`` (7); ``raw_valid``, ``raw_data``
       (64), in stream order
   * - nyk_dm_in
     - nyk_dm_match
     - ``block_valid``, ``block_data`` (N, the block's first input bit at bit
       N-1, zeros below its k(W) bits), ``block_weight`` (7); ``block_ready``
       from the matcher (its queue has room)
   * - nyk_dm_in
     - nyk_dm_csr
     - ``tx_underrun`` (a cycle with ``s_data_tready`` high and
       ``s_data_tvalid`` low)
   * - nyk_dm_match
     - nyk_dm_frame
     - ``match_valid``, ``match_data`` (N, output bit i at bit i), in block
       order
   * - nyk_dm_frame
     - nyk_dm_csr
     - ``tx_frame_sent``, ``tx_frame_shaped`` (with the last beat's handshake)
   * - nyk_dm_deframe
     - nyk_dm_dematch
     - ``block_valid``, ``block_data`` (N, received bit i at bit i),
       ``block_weight`` (7)
   * - nyk_dm_dematch
     - nyk_dm_out
     - ``result_valid``, ``result_data`` (N, the index x in its low k(W)
       bits), ``result_weight_error``, in block order
   * - nyk_dm_deframe
     - nyk_dm_out
     - ``store_valid`` with ``store_buffer``, ``store_weight`` (7) in the
       cycle after the first beat of a frame that is stored;
       ``abort_valid`` with ``abort_buffer``, ``abort_blocks`` (5, the blocks
       already handed to the dematcher) in the cycle after the beat or the
       cycle without a beat that ends a stored frame with a framing error;
       ``frame_valid`` in the cycle after a
       frame's last beat with ``frame_weight`` (7), ``frame_change``,
       ``frame_uncorrectable``, ``frame_rate`` (4), ``frame_buffer``;
       ``raw_read_*`` read port of the frame buffers (``raw_read_enable``,
       ``raw_read_buffer``, ``raw_read_addr`` (beat), ``raw_read_data`` (64)
       one cycle later)
   * - nyk_dm_out
     - nyk_dm_deframe
     - ``buffer_free`` with ``buffer_index`` in the cycle of a packet's last
       beat
   * - nyk_dm_out
     - nyk_dm_csr
     - ``rx_packet_done``, ``rx_packet_shaped``, ``rx_packet_bad``,
       ``rx_packet_weight_errors`` (5) in the cycle of the last beat
   * - nyk_dm_deframe
     - nyk_dm_csr
     - ``rx_framing_error``, ``rx_frame_begin`` with ``rx_begin_weight``,
       ``rx_busy``
   * - nyk_dm_csr
     - units
     - ``tx_enable``, ``tx_weight``, ``rx_enable``, ``rx_weight``,
       ``rx_guard``

The block handshake into the matcher is a transfer in the cycle in which
``block_valid`` is high, and ``nyk_dm_in`` raises it only in a cycle in which
``block_ready`` is high. ``raw_read_data`` is valid in the cycle after
``raw_read_enable``, with ``raw_read_addr`` the beat of the frame and
``raw_read_buffer`` its buffer.

``nyk_dm_csr`` registers every event pulse once before the counters, as the
codec's registers do, and sets an IRQ_STATUS bit at the end of the pulse's
cycle. The pulses therefore come in the cycle that the Counters table of the
interface specification names: ``rx_packet_*`` in the cycle of the packet's
last beat and ``rx_framing_error`` in that of the beat, or of the cycle
without a beat, that ends the frame.
``rx_frame_begin`` and ``rx_begin_weight`` come in the cycle of the frame's
first beat on ``s_info``, so STATUS.RX_W holds the W from the next cycle.
``rx_busy`` is read as it is, so it must already be the level that
STATUS.RX_BUSY shows in that cycle. The AXI4-Lite handshake sits in
``nyk_dm_axil``, which holds the address and data until both have arrived and
returns the response that the register decode gives.

The checkers bound to the top (``dv/checkers/nyk_dm_checker.sv``) hold the
concurrent assertions on every handshake, the weight of every matcher block,
frame order, the start mark on ``m_info_tuser``, the fixed receive latency
and the composition taking effect at a frame boundary. Their model of the
receive frames follows the same gap rule as the deframer.

Lane testbench
--------------

The lanes have their own testbench (``dv/dm/unit``), which holds
``nyk_dm_match`` and ``nyk_dm_dematch`` side by side at the sizing above. The
runner writes the blocks and the cycles at which they are offered, and checks
the trace against the model (``model/dm/arith.py``): every matcher block
against ``match``, every result and weight-error flag against ``dematch``,
the order of both, the fixed latencies of the table above, and, where a case
says so, that every lane took a block. In the loop cases the dematcher takes
the matcher's blocks as they leave and must return the matcher's input. The
cases are registered in ``dv/tests/suite.d/dm_unit.txt`` at LIFT 32 and 256.

The testbench builds in the checkers bound to the lanes
(``dv/checkers/nyk_dm_lanes_checkers.f``). They assert that the dematcher's
queue takes every block and no block waits more than 3 cycles for a slot,
that each unit starts at most one block a cycle and only in a free slot, that
a carry out of a lane's bottom register never meets a set carry bit, and both
fixed latencies.

.. list-table::
   :header-rows: 1

   * - Case
     - Blocks
   * - exhaustive (LIFT 32)
     - every input of every W in the loop
   * - random
     - 20 random inputs of every W, with 0, all ones, powers of two and the
       inputs of the fewest and the most doublings, in the loop
   * - errors
     - received blocks as sent, with one 1 too many, one too few, all zeros,
       all ones, random bits and the outputs of the fewest and the most
       doublings, in frames at the deframer's pace
   * - burst
     - frames of 28 blocks with last beats 200 cycles apart, then 456 apart,
       every lane of both units used
   * - crowd (LIFT 256)
     - runs of 45 blocks three cycles apart, which make blocks wait up to two
       cycles for a slot
   * - reset
     - a reset of three cycles with blocks in every lane, then new blocks
       from the first cycle after it

Planted faults, each in a copy of the sources, were all found by at least one
case: a carry out of the bottom register dropped, the round-up term left out,
the carry select between chunks left out, the forced-bit weight error never
set, the matcher's compare made strict, the fixed-latency hold ignored, and
the lanes' valid bits left out of reset.
