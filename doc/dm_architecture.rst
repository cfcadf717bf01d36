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
(``frame_grant``), so nothing after the input ever stalls. At a frame's
beginning it samples TX_ENABLE and W, tells the frame unit (``begin_valid``,
``begin_weight``) and then hands out the frame's 28 blocks to the matcher and
its raw bits to the frame unit as 64-bit beats, in stream order. At W = 0 it
sends 24Z/64 raw beats and no block.

``nyk_dm_match`` holds TX_LANES lanes. Blocks are assigned to lanes in turn
and each lane interleaves TX_INTERLEAVE blocks in its loop pipeline, taking
one step of one block a cycle. The ratios (n - w) inv(n) of both possible next
states are formed a step ahead, so the loop holds one multiply of R by a
ratio, the compare with V, the subtract and the normalizing shift. Every block
takes the same number of cycles, so blocks leave in the order they entered,
one a cycle at most, and no reorder buffer is needed. A lane reads the block's
input bits from its own copy, left aligned, one bit per doubling.

``nyk_dm_frame`` keeps two frame buffers of 24Z/64 words of 64 bits in
``nyk_ram_1r1w``. Raw beats are written at their place as they come, blocks as
they leave the matcher, and a frame whose last block and last raw beat are
written is offered to the codec, oldest first, under ``m_info_tready``. A
buffer is granted again to ``nyk_dm_in`` once its last beat has been taken.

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

``nyk_dm_dematch`` holds RX_LANES lanes of RX_INTERLEAVE blocks each. Its loop
is the matcher's without the compare, because the received bit is known. The
index low is added outside the loop in carry-save form (the bottom register
and a carry vector that shift with it), and the carries are resolved with the
final round-up over several cycles after the block's last step, so no wide add
sits in one cycle. Results leave in block order.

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

Every shaped frame that the deframer stores is announced with ``store_valid``,
so the output unit knows the slot and k(W) of each result before it arrives.
A frame that ends in a framing error can already have blocks in the
dematcher. The deframer reports their number with ``abort_valid``, and the
output unit drops that many results before it frees the buffer.

The receive side holds two frames. By the codec's release latencies, frames
two apart leave the codec at least 656 cycles apart (two periods of 456 cycles
less the largest step of the release latency, 256 cycles), so a buffer is
always free when a frame begins. A frame that still finds both buffers held is
discarded as a framing error, and a packet whose start falls within the one
being sent is dropped. Neither can happen within the codec's release rule.

Sizing
------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Reason
   * - TX_LANES x TX_INTERLEAVE
     - 10 x 4
     - 28 blocks of N + 2 cycles per lane turn take about 364 cycles, 25%
       inside the shortest frame (456 cycles)
   * - RX_LANES x RX_INTERLEAVE
     - 14 x 2
     - every block of a frame starts as it arrives; with bursts 200 cycles
       apart the second frame's blocks wait at most about 60 cycles for a
       slot, which the 480-cycle latency covers

The receive latency budget at Z = 256, for the second of two frames 200
cycles apart: its last block arrives about 56 cycles after its first beat,
waits up to about 60 cycles, takes about 2(N + 2) = 260 cycles and its carry
resolution, and its packet then needs its last block's bits and 40 raw beats.
The packet's last beat at t + 480 leaves about 80 cycles of margin.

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
       from the matcher (a lane slot is free)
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
       already handed to the dematcher) in the cycle after the beat that ends a
       stored frame with a framing error; ``frame_valid`` in the cycle after a
       frame's last beat with ``frame_weight`` (7), ``frame_change``,
       ``frame_uncorrectable``, ``frame_rate`` (4), ``frame_buffer``;
       ``raw_read_*`` read port of the frame buffers (``raw_read_enable``,
       ``raw_read_buffer``, ``raw_read_addr`` (beat), ``raw_read_data`` (64)
       one cycle later)
   * - nyk_dm_out
     - nyk_dm_deframe
     - ``buffer_free`` with ``buffer_index`` in the cycle of a packet's last
       beat, or after the last result of a frame with a framing error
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
last beat and ``rx_framing_error`` in that of the beat that ends the frame.
``rx_frame_begin`` and ``rx_begin_weight`` come in the cycle of the frame's
first beat on ``s_info``, so STATUS.RX_W holds the W from the next cycle.
``rx_busy`` is read as it is, so it must already be the level that
STATUS.RX_BUSY shows in that cycle. The AXI4-Lite handshake sits in
``nyk_dm_axil``, which holds the address and data until both have arrived and
returns the response that the register decode gives.

The checkers bound to the top (``dv/checkers/nyk_dm_checker.sv``) hold the
concurrent assertions on every handshake, the weight of every matcher block,
frame order, the fixed receive latency and the composition taking effect at a
frame boundary.
