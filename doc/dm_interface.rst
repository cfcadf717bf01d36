Distribution matcher interface specification
============================================

The distribution matcher and dematcher (``nyk_dm``) adds probabilistic
amplitude shaping to one subcarrier. On transmit it turns the client's uniform
bits into information frames for the codec in which the bits that the codec's
shaped line order places on amplitude lanes have fewer ones. On receive it
turns the codec's decoded information frames back into the client's bits. It
sits between the client and the codec in both directions. This document
defines everything that can be seen at its ports and registers. It binds the
RTL, the reference model and the tests.

The block has one clock (``clk``) and one synchronous, active-high reset
(``rst``). The product runs at 600 MHz. Every number of cycles below is in
``clk`` cycles. A value "held in cycle x" is the output of its register during
cycle x. The codec's own part of shaping (the shaped line order, its prior and
the estimator's offset) is specified in ``doc/interface.rst`` under `Shaped
line order`.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``LIFT``
     - 32, 64, 128, 256
     - Lifting size Z of the codec. The block size is N = Z/2 (128 in the
       product, 16 at the layout size).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high
   * - ``s_data_tdata``
     - in
     - 64
     - Client bits to send
   * - ``s_data_tvalid`` / ``s_data_tready``
     - in / out
     - 1
     - AXI4-Stream handshake (no ``tlast``, the client stream is continuous)
   * - ``m_info_tdata``
     - out
     - 64
     - Information beats to the codec's ``s_info``
   * - ``m_info_tvalid`` / ``m_info_tready``
     - out / in
     - 1
     - AXI4-Stream handshake
   * - ``m_info_tlast``
     - out
     - 1
     - Last beat of an information frame
   * - ``m_info_tuser``
     - out
     - 1
     - First beat of an information frame (the codec's start mark)
   * - ``s_info_tdata``
     - in
     - 64
     - Decoded information beats from the codec's ``m_info``
   * - ``s_info_tvalid``
     - in
     - 1
     - Beat valid (no ready, the block never stalls the codec)
   * - ``s_info_tlast``
     - in
     - 1
     - Last beat of a frame
   * - ``s_info_tuser``
     - in
     - 9
     - The codec's sideband: rate (3:0), iterations (7:4), uncorrectable (8)
   * - ``m_data_tdata``
     - out
     - 64
     - Client bits received
   * - ``m_data_tvalid``
     - out
     - 1
     - Beat valid (no ready, the client cannot stall)
   * - ``m_data_tlast``
     - out
     - 1
     - Last beat of a packet (one packet per frame)
   * - ``m_data_tuser``
     - out
     - 15
     - Sideband, see `Packets`_
   * - ``s_axil_*``
     -
     -
     - AXI4-Lite slave, the same ports and widths as the codec's (12-bit
       addresses, 32-bit data)
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled sticky event is set

Bit order
---------

The client stream is a sequence of bits. Bit i of the j-th beat taken on
``s_data`` is stream bit 64j + i, counting from the first beat after reset.
The bits of a packet on ``m_data`` are numbered the same way within the
packet. Information bit n of a frame is bit n mod 64 of information beat
n/64 (rounded down), as on the codec's ports.

Information frame
-----------------

An information frame has K = 24Z bits (6,144 at Z = 256). With the
composition W (0..N/2) it is laid out the same way at every code rate:

* W = 0 (unshaped): all K bits are client bits, in stream order.
* W >= 1: bits jN .. jN+N-1 hold matcher block j (j = 0..27), each with
  exactly W ones, and bits 28N .. K-1 (10Z bits) hold client bits in stream
  order.

A frame carries D(W) client bits, D(0) = 24Z and D(W) = 28 k(W) + 10Z, with
k(W) the matcher's input size below. The client bits of a frame at W >= 1 are
taken in stream order as follows: block 0's k(W) bits, block 1's, and so on
to block 27, then the 10Z raw bits. The k(W) bits of a block form the integer
x whose most significant bit is the first of them. Output bit i of a block
(the bit of step i below, i = 0 first) is information bit jN + i.

The 28N bits of the blocks are the information columns 0..13, which the
codec's shaped line order sends on amplitude lanes, and the raw bits are
columns 14..23.

Matcher
-------

The matcher is a binary constant-composition arithmetic coder with a range of
B = 12 bits and split ratios with Q = 14 fraction bits. Its state is the
number of positions left n, the ones left w, the range R and the window V.
A block starts with n = N, w = W, R = 4096 and V equal to the first 12 bits
of x (bits beyond k(W) read as 0). Each of the N steps does the following:

#. The split is T0 = R when w = 0, T0 = 0 when w = n, and otherwise
   T0 = (R * (n - w) * inv(n)) >> 14 with inv(n) = floor((2^15 + n) / (2n)),
   which is round(2^14 / n). For 0 < w < n this gives 1 <= T0 <= R - 1.
#. If V < T0 the output bit is 0 and R = T0. Otherwise the output bit is 1,
   V = V - T0, R = R - T0 and w = w - 1.
#. n = n - 1. Then, while R < 2048, R = 2R and V = 2V + the next bit of x
   (0 once all k(W) bits are read). The number of these doublings over the
   block is the shift count s.

Every block therefore has exactly W ones. The product (n - w) * inv(n) is
below 2^14 for every n up to 128, and inv(n) is the generated table
``rtl/nyk_dm_inverse_table.v``.

Input size
~~~~~~~~~~

The interval of the inputs that give an output y has the width
R_end(y) / 2^(12 + s(y)) in units of the input's least significant bit, with
R_end(y) the final range and s(y) the shift count of y's steps. The matcher is
therefore injective exactly when R_end(y) * 2^k <= 2^(12 + s(y)) for every
output y. k(W) is the largest k for which this holds, taken over every path
through every reachable state (n, w, R) by a dynamic program
(``model/gen_dm_tables.py``). The same program checks k(W) >=
floor(log2 C(N, W)) - 2 for every W and writes ``rtl/nyk_dm_size_table.v``.
It also finds k(W) - 1 <= s <= k(W) + 2 on every path, which sets the width
of the dematcher's index below.

At N = 128, k(W) for W = 1..64 is 6 12 17 22 26 31 35 39 43 46 50 53 56 59 62
65 68 70 73 75 78 80 82 84 86 88 90 92 94 96 97 99 100 102 103 105 106 107 109
110 111 112 113 114 115 116 116 117 118 119 119 120 120 121 121 122 122 122
123 123 123 123 123 123. At N = 16, for W = 1..8, it is 3 6 9 10 12 12 13 13.

Dematcher
---------

The dematcher runs the same recursion on a received block of N bits with
n = N, w = W, R = 4096, an index low = 0 and s = 0. At each step it forms T0
as above and takes the received bit c:

* When w = 0 the bit is forced to 0 and when w = n it is forced to 1, whatever
  c is. A forced bit that differs from c is a weight error of the block.
* A bit 0 sets R = T0. A bit 1 sets low = low + T0, R = R - T0 and w = w - 1.
* n = n - 1, then while R < 2048, R = 2R, low = 2 low and s = s + 1.

The block's output is x = ((low + 2^m - 1) >> m) mod 2^k(W) with
m = 12 + s - k(W), which is ceil(low / 2^m) with the round-up carried across
all k(W) bits. For every block that the matcher sends this returns the
matcher's input exactly. Note that the top bits of low alone are off by one
for most inputs, because the matcher's final window is generally nonzero.
Since m >= 11 and low < 2^(14 + k(W)), the index needs at most 137 bits at
N = 128.

A block of the wrong weight (a frame that did not decode, or a composition
that differs between the two ends) always meets a forced bit that differs
from the received one, so it always has a weight error. Its output is still
the x above and its packet is flagged.

Transmit direction
------------------

Client input
~~~~~~~~~~~~

``s_data`` is one continuous stream. A beat is taken in every cycle with
``s_data_tvalid`` and ``s_data_tready`` high. ``s_data_tready`` does not
depend on ``s_data_tvalid``. It is low while ``rst`` is high, while the
transmit direction is idle (below) and while the input holds as many bits as
it can. No client bit is lost or repeated and the stream's order is kept,
across frames, composition changes and idle periods. A reset discards the
bits held.

Frames
~~~~~~

The transmit direction begins a frame when it starts to hand out the frame's
first client bit. It samples CONTROL.TX_ENABLE and TX_COMPOSITION.W when it
begins a frame, and the frame uses that W throughout. While TX_ENABLE is 0 no
frame begins and the direction is idle; a frame already begun is completed
and sent. Which frame is the first at a newly written W depends on how far
the input has run ahead of the codec. Each frame's W is a value that
TX_COMPOSITION.W held, with TX_ENABLE set, in some cycle from the cycle in
which the beat with the frame's first client bit was taken on ``s_data`` to
the cycle before the frame's first beat on ``m_info``, and these cycles never
go back from one frame to the next.

A frame is offered on ``m_info`` only once all its bits are held, so nothing
is offered while the client is dry and the codec then sends fill frames.
Frames are offered in the order they began. Each takes 24Z/64 beats (96 at
Z = 256) with ``m_info_tuser`` on its first beat and ``m_info_tlast`` on its
last beat, and ``m_info_tvalid`` stays high from its first beat until its last
beat has been taken. The block holds at most two complete frames.

With the client valid in every cycle, the block keeps the codec's information
store supplied, so that the codec sends no fill frame after the first data
frame at any W, rate mix or rate step. A change of W before the block has
run ahead of the codec (just after reset) can cost one fill frame.

Receive direction
-----------------

Frames
~~~~~~

A frame on ``s_info`` is 24Z/64 valid beats in consecutive cycles, and the
first valid beat after reset, after a beat with ``s_info_tlast`` or after a
cycle without ``s_info_tvalid`` begins one. The codec keeps the
last beats of two frames at least 200 cycles apart, and the block relies on
that spacing. The block samples CONTROL.RX_ENABLE, RX_COMPOSITION.W and
RX_COMPOSITION.GUARD at a frame's first beat. A frame that begins while
RX_ENABLE is 0 is ignored: it ends by the same rules as any other frame, but
gives no packet, counts nothing, not even a framing error, and leaves STATUS
and the guard as they were. A frame begun
with RX_ENABLE set is received, and takes its place in the guard, even if it
ends in a framing error.

A frame whose ``s_info_tlast`` comes before its last beat ends at that beat.
A frame whose last beat lacks ``s_info_tlast`` ends there, and the beats up to
and including the next beat with ``s_info_tlast`` or before the next cycle
without ``s_info_tvalid`` are discarded. A frame whose beats stop before its
last beat ends in the first cycle without ``s_info_tvalid``, because the codec
never leaves a gap inside a frame. Each of these frames is a framing error: it
is discarded and counted, and gives no packet. A reset of either block alone
in the middle of a codec burst therefore makes one framing error, and the
next frame is received whole.

The block holds two frames, each from its first beat to its packet's last
beat. The codec's release rule keeps the last beats of frames i and i+2 at
least 656 cycles apart, so a third frame never arrives while two are held
within the codec's rules. A frame that begins while two are held is discarded
and counted as a framing error at its last beat.

The rate and the uncorrectable flag of a frame are ``s_info_tuser`` of its
last beat.

Packets
~~~~~~~

Every frame received with RX_ENABLE set and no framing error gives exactly
one packet on ``m_data``. A packet holds the frame's D(W) client bits in
stream order: the dematcher's output x of block 0 (k(W) bits, most
significant first), of block 1 and so on to block 27, then information bits
28N .. K-1. At W = 0 it is the K information bits. It takes ceil(D(W) / 64)
beats in consecutive cycles, and its last beat, with ``m_data_tlast`` high, is
on the port in cycle t + 480, where t is the cycle of the frame's last beat on
``s_info``. This latency holds for every composition, rate and spacing of
frames. Packets leave in the order of their frames.

``m_data_tuser`` is the same on every beat of a packet except VALID:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - UNCORRECTABLE
     - The codec's uncorrectable flag of the frame
   * - 1
     - WEIGHT_ERROR
     - At least one block of the frame had a weight error
   * - 2
     - CHANGE
     - The frame is within the guard after a composition change (below)
   * - 3
     - BAD
     - UNCORRECTABLE, WEIGHT_ERROR or CHANGE
   * - 7:4
     - RATE
     - The codec's rate index of the frame
   * - 14:8
     - VALID
     - Valid bits in this beat, 64 on every beat but the last, and
       D(W) - 64 (ceil(D(W)/64) - 1) on the last

Bits of the last beat above VALID are zero. ``m_data_tdata``,
``m_data_tlast`` and ``m_data_tuser`` are zero while ``m_data_tvalid`` is low.

Composition changes
~~~~~~~~~~~~~~~~~~~

A frame whose W differs from the W of the frame received before it starts a
guard. That frame and the next GUARD - 1 frames received are flagged CHANGE
(none when GUARD is 0). A change within a running guard starts it again
with its own GUARD. The first frame after reset starts no guard. GUARD must cover
the frames in flight from end to end. Through the codec at 6/7 up to five
frames are in flight when the receiver is set 400 cycles after the
transmitter, which the reset value of 8 covers and a GUARD of 4 does not.

Both ends must be set alike, and the header has no field that announces the
composition. A frame matched at one W and dematched at another W >= 1 always
has weight errors, so it is never delivered as good. Weights cannot be checked
at W = 0, so the guard covers a change to or from W = 0 at the receiver. To
go from unshaped to shaped, firmware sets the receiver first; to go back, the
transmitter first. Every frame in flight across either change then leaves
flagged.

Registers
---------

The register conventions are the codec's (``doc/interface.rst``): 32-bit
registers, address bits 1:0 ignored, SLVERR for an unmapped address, a write
to a read-only register and a refused value, unmapped reads return zero,
strobes honoured per byte with the range check applied after the strobes are
merged, and a write without strobes to a writable register answers OKAY and
changes nothing. With cycle t the later of the write's two handshakes, the
write takes effect at the end of cycle t + 1 (the new value is held from cycle
t + 2) and ``s_axil_bvalid`` rises in cycle t + 2. A read accepted in cycle t
answers in cycle t + 2 with every field as held in cycle t + 1. One write and
one read can be outstanding, and each ready stays low from its handshake until
the response has been taken. ``irq`` follows IRQ_STATUS one cycle later.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 31:0 0x4E594B20
   * - 0x004
     - CONTROL
     - RW
     - 0 TX_ENABLE (1), 1 RX_ENABLE (1)
   * - 0x008
     - TX_COMPOSITION
     - RW
     - 6:0 W (0); W above N/2 is refused
   * - 0x00C
     - RX_COMPOSITION
     - RW
     - 6:0 W (0), 11:8 GUARD (8); W above N/2 refuses the write whole
   * - 0x010
     - STATUS
     - RO
     - 6:0 RX_W (W of the last frame begun on ``s_info``, 0 after reset),
       8 RX_BUSY (a frame begun whose packet has not ended)
   * - 0x014
     - IRQ_STATUS
     - W1C
     - sticky events (0)
   * - 0x018
     - IRQ_ENABLE
     - RW
     - event enables (0)
   * - 0x01C
     - COUNTER_CONTROL
     - WO
     - 0 SNAPSHOT, 1 CLEAR
   * - 0x100..0x11C
     - counters
     - RO
     - snapshot values

Unused bits read as zero and ignore writes. STATUS.RX_W takes a frame's W
from the cycle after its first beat. RX_BUSY is 1 from the cycle after a
frame's first beat until the cycle of its packet's last beat (or of its
framing error), inclusive. The software header is ``sw/nyk_dm_regs.h``.

Events and interrupt
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - WEIGHT_ERROR (a packet with a weight error)
   * - 1
     - FLAGGED (a packet with BAD)
   * - 2
     - UNDERRUN (a transmit underrun cycle)
   * - 3
     - FRAMING_ERROR

An event sets its IRQ_STATUS bit at the end of the cycle in which its counter
increments below, so the bit is held from the next cycle. Writing 1 clears a
bit. When an event and a clear of the same bit take effect at the end of the
same cycle, the bit stays set.

Counters
~~~~~~~~

Every counter is 32 bits, saturates at 0xFFFFFFFF and follows the codec's
snapshot and clear rules: reads return the snapshot taken by
COUNTER_CONTROL.SNAPSHOT, CLEAR zeroes the live counters, SNAPSHOT with CLEAR
takes the value before the clear, an increment in the cycle of a snapshot is
not in it, and an increment in the cycle of a clear is kept.

.. list-table::
   :header-rows: 1

   * - Address
     - Counter
     - Increments
   * - 0x100
     - TX_FRAMES
     - 1 in the cycle of a frame's last beat handshake on ``m_info``
   * - 0x104
     - TX_BLOCKS
     - 28 with TX_FRAMES for a frame at W >= 1
   * - 0x108
     - TX_UNDERRUNS
     - 1 in every cycle with ``s_data_tready`` high and ``s_data_tvalid`` low
   * - 0x10C
     - RX_FRAMES
     - 1 in the cycle of a packet's last beat
   * - 0x110
     - RX_BLOCKS
     - 28 with RX_FRAMES for a packet at W >= 1
   * - 0x114
     - RX_WEIGHT_ERRORS
     - the packet's blocks with a weight error, with RX_FRAMES
   * - 0x118
     - RX_FLAGGED
     - 1 with RX_FRAMES for a packet with BAD
   * - 0x11C
     - RX_FRAMING_ERRORS
     - 1 in the cycle of the beat, or of the first cycle without a beat,
       that ends a frame with a framing error

Reset
-----

The block has one clock domain, so a reset covers both directions. While
``rst`` is high ``s_data_tready``, ``s_axil_awready``, ``s_axil_wready`` and
``s_axil_arready`` are low and ``s_info`` is ignored. ``m_info_tvalid``,
``m_data_tvalid``, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low in
every cycle in which ``rst`` is high. Reset discards the client bits held,
the frames in assembly and in the frame buffers, the frames being received
and the packets not yet sent, and sets every register to its reset value. The
first cycle after ``rst`` falls may carry a transfer on every port. A frame
being offered on ``m_info`` when reset rises is cut short. The first frame
after reset carries ``m_info_tuser`` on its first beat, so the codec discards
the cut frame there with one framing error and encodes every frame sent after
reset. The stream on ``s_data`` restarts with the first beat taken after
reset. A frame being received on ``s_info`` when reset rises is lost. The
rest of its beats after reset form a frame that ends early, which is a
framing error with RX_ENABLE set.
