Protocol and schedule models
============================

Three models back the receive-side design. Two Murphi models check the rate
signaling between the peers and the ownership of the four frame buffers. A
cycle-level Python model of the decoder's issue schedule checks that every
frame finishes eight iterations before its deadline. The Murphi models run
outside CI with ``make model`` (which calls ``model/run_murphi.sh``), and the
schedule model runs in CI as the test ``schedule_budget``.

``model/run_murphi.sh`` needs the Debian package ``rumur``. It generates each
verifier, compiles it with ``gcc -O2 -mcx16``, runs it on two threads with a
five-minute limit and exits non-zero on any violation, deadlock or time-out.
Both models check for deadlock in the verifier's default (stuttering) mode.

Rate signaling
--------------

``model/murphi/rate_signaling.m`` holds two peers. Each peer has a
transmitter and a receiver, and the transmitter of one peer feeds the
receiver of the other. One rule sends one frame on one direction, so a step
is a whole frame with its control word. The transmitter follows the request
that its own receiver accepted (follow mode) and announces a change with
NEXT and COUNTDOWN 3, 2, 1, 0 before it switches. Each recommender can change
its value at any time until the link becomes clean.

A control word reaches the receiver in one of three ways:

* received as sent,
* lost (CRC failure on the soft sum and on both copies),
* falsely accepted, carrying any value other than the one sent.

The receiver follows the specification's rate tracking: the expected rate
from the last accepted or predicted word, a confirmed frame when the word is
valid and its CURRENT is the expected rate, the nine-length rule for an
unconfirmed frame and for a confirmed frame whose next alignment word is not
at N(CURRENT), prediction when no word is accepted, and the three-word filter
on REQUEST. The rate handed to the decoder is the length found, and a
confirmed frame's word stays accepted whatever length is found.

Message check
~~~~~~~~~~~~~

The model keeps the last word each transmitter sent. When a receiver is in
step with its transmitter (its tracked state equals that word) and gets a
genuine word, the word must be the prediction or the start of a new
announcement. Any other word is an error, which catches a transmitter that
alters a change during its countdown or a tracking rule that drifts.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - A delivered frame has the transmitted length
     - assertion on every frame
   * - Both peers agree on the rate of every delivered frame
     - assertion on every frame (the rate handed to the decoder equals the
       transmitter's)
   * - A pending change is never altered, idle change fields are
       NEXT = CURRENT and COUNTDOWN = 0
     - invariants
   * - A requested rate is in use once words stop being lost
     - invariant: once a transmitter has sent 12 frames on a clean link, it,
       the receiver of its frames and its own peer's request filter all hold
       the far recommender's value
   * - No deadlock
     - verifier check

Abstractions
~~~~~~~~~~~~

* Two rates, standing for e = 8 (the reset rate) and e = 0. A wrong CURRENT
  is then always the other rate, which is the case that matters for the
  length decision. Every rule compares rates only for equality, so a third
  rate adds states but no new kind of step.
* At most one falsely accepted word in a run, any number of lost words
  before the link becomes clean, and none after.
* Frames of the two directions interleave freely, but one direction runs at
  most two frames ahead of the other. Real frame periods differ by at most
  28% (456 to 584 cycles).
* Alignment words are found exactly where frames end and nowhere else, so
  the nine-length rule always returns the transmitted length. A missed
  alignment word, lock, hunting and fill frames are left to the unit tests of
  ``nyk_sync``.

The receiver updates its rate state once a frame, hundreds of cycles before
the next frame's length is needed, so no pipeline of ``nyk_sync`` is
modelled. The model explores 6.6 million states in 110 to 140 s on two
threads, depending on the machine's load. With three rates the verifier had covered 23 million states without a
violation when we stopped it after ten minutes, so the committed model keeps
two.

Findings
~~~~~~~~

**A forged CURRENT can set a wrong length.** With the rules as first written,
a confirmed frame's length came from its control word alone. The model found
this sequence: the far transmitter announces a change from e = 8 to e = 0,
all four announcements are lost, and the first e = 0 frame's word is
falsely accepted with CURRENT = 8. The receiver still expects 8, so the frame
is confirmed and takes N(8) beats, and it is delivered with the wrong length.
We therefore check a confirmed frame's end too. When no good alignment word
follows at N(CURRENT), the frame ends by the nine-length rule, and its word
stays accepted. The receiver then expects the old rate once more, and the
next genuine word is unconfirmed and accepted at the length found, which
puts the rate state back in step. The hunter already compares every
position, so a second buffer is needed only when the next header is missed
or lies at a shorter length. With this rule (``CHECK_ALIGN`` in the model)
both frame properties hold. Because alignment words are found only where
frames end, they then follow from the rule itself, and what the run adds is
that the accepted forged word never breaks the message check or the settling
bound. Without the rule the verifier finds the trace above in under a
second.

**The request filter counts accepted words only.** A failed control word
neither counts toward the three consecutive words nor breaks the run. A
falsely accepted word with another REQUEST restarts the run. Without this, a
loss rate near one word in three would hold off a new request for many
frames.

**Settling time.** Once the link is clean, a transmitter runs at the rate
that the far end requests, and the far receiver delivers at that rate,
within 12 of the transmitter's frames, and 11 are not enough. The worst case has the far transmitter in the
middle of a countdown toward a stale target when the link becomes clean: it
finishes that countdown, the request filter needs three words, and the new
change takes its own four announcements.

Frame buffers
-------------

``model/murphi/buffers.m`` models ``nyk_buf``'s ownership table, its three
decode slots, the check slot and the release timers, together with the part
of ``nyk_sync`` that asks for buffers. Time is counted in units of 8 cycles
and jumps from one scheduled event to the next. ``decode_done`` and
``check_done`` can fall between any two events, so no ordering of events is
lost by the jumps.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Cycles
     - Units
   * - F(0), F(8)
     - 456, 584
     - 57, 73
   * - L(0), L(8)
     - 1040, 1296
     - 130, 162
   * - Close after the stamp, end found
     - up to 19
     - 3
   * - Latest ``decode_done``
     - R - 171
     - R - 22
   * - ``check_start``
     - R - 170
     - R - 21
   * - Latest ``check_done``
     - R - 106
     - R - 13
   * - ``release_start``
     - R - 103
     - R - 12
   * - Relock after a lock loss
     - at least 912
     - 114

The model uses the two extreme rates, 6/7 and 2/3, which give both the
tightest buffer budget and the tightest release spacing. At every frame
start the sync picks one of four ways in which the frame's end is found:

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - found
     - The alignment word is at the expected end (or earlier). The frame
       closes 3 units after its stamp.
   * - later
     - Expected 6/7, found 2/3. A tentative buffer is taken at N(0), the
       decision comes one unit after N(8), the tentative buffer is freed and
       the next frame is granted then.
   * - fallback
     - No alignment word at any length. A tentative buffer is taken at the
       expected end and becomes the next frame. The frame closes one unit
       after the decision at N(8), up to 18 units after its stamp.
   * - loss
     - As fallback, and the missed header is the fifth, so the next frame is
       aborted and lock is lost.

Properties
~~~~~~~~~~

* a buffer is FILL exactly when the sync holds it (current, tentative or
  ended but not closed), and the sync's three pointers are distinct,
* every DECODE buffer holds exactly one decode slot and every taken slot
  belongs to a DECODE buffer,
* there is a free buffer at every grant and a free slot at every close,
* a frame is WAIT at its check start, only one frame is in CHECK, and it is
  RELEASE at ``release_start``,
* a closed frame's release time is later than every earlier frame's, the
  deadlines are in stamp order, and frames are released in stamp order, each
  once,
* the data tag written at the grant is unchanged at the close, so no frame
  is overwritten,
* from every state all four buffers can return to FREE (no leak), and no
  deadlock.

A confirmed frame whose next header lies at a shorter length takes its
second buffer at that header, which is where the next frame begins, and
closes when N(CURRENT) has been tested. For the buffers this is the fallback
case of the shorter length. The found case waits for the alignment word
after the frame, so its close moved from 2 to 3 units.

The model explores 1.0 million states in 40 to 110 s. We also ran it with
three buffers, with two slots, with L(8) raised by 80 cycles and with a
release start that leaves no time after the check, and each of these fails
as it should. After the close moved to 3 units we repeated the three-buffer,
two-slot and ``ABORT_FIRST`` runs, which still fail, and did not repeat the
other two.

Findings
~~~~~~~~

**The losing copy must be freed before the next grant.** When a frame
expected at 6/7 is found at 2/3, the sync learns both results in one cycle:
the tentative buffer has lost and the real next frame starts. If
``fill_start`` is answered before the abort of the tentative buffer takes
effect, no buffer is free. The model's trace is a 2/3 frame, a 6/7 frame and
then the later case. On a legal link this needs a receiver whose expected
rate is wrong, which one falsely accepted NEXT in steady 2/3 traffic gives,
and then the oldest frame is 1172 cycles past its stamp at the decision,
short of its release at 1296. After a real change from 6/7 to 2/3 the margin
is only 4 cycles. The sync therefore pulses ``abort_valid`` for the losing
copy at least one cycle before ``fill_start`` of the next frame, which costs
nothing because the next frame's first column arrives 8 beats after its
start. The model holds the grant back while an abort is due
(``ABORT_FIRST``). Without that the verifier finds the trace in under a
second.

**Four buffers and three slots suffice with the tentative copy.** The
tentative buffer is taken at the expected end, which is never earlier than a
6/7 frame end, so the budget of four buffers holds for it too. At most three
frames are closed and not yet past ``decode_done`` at once.

**A fallback frame enters DECODE late.** A frame whose length falls back to
the expected rate closes up to 144 cycles after its stamp, so its decode
window is shorter by that much. The schedule model covers this case.

Left out
~~~~~~~~

The model has no reset, no fill-frame decision (a fill frame owns its buffer
the same way), and rates between the two extremes, whose frame periods and
latencies fall between those checked. The decoder's issue and write-back
pipeline is abstracted to ``decode_done`` within its window. Its timing is
the schedule model's job.

Decoder schedule
----------------

``model/schedule.py`` runs the decoder's issue schedule cycle by cycle on the
orders of ``model/code_table.txt``. It follows the pipeline contract of the
decoder:

* one issue slot a cycle, reading one pair (a word of bank A and a word of
  bank B) of one frame,
* Q written to the lane's Q store and merged at issue + 5,
* a row's first write-back 9 cycles after its last pair's issue, then one
  pair a cycle in the row's write order, on the lane chosen when its group
  issued,
* two write lanes with a Q store each, a frame keeping its lane while it has
  writes outstanding,
* a pair issues only when no column of it has a write outstanding from an
  earlier group of the same frame, and the last such write landed at least one
  cycle before,
* at a group boundary the earliest-deadline frame in DECODE whose next
  group's first pair can issue now is picked, and inside a group pairs stall
  one by one,
* the early-stop decision is known 6 cycles after an iteration's last write
  (``--stop-delay``), and groups issued before it are squashed but still take
  their issue cycles and lane cycles,
* no row issues at or after R - 200.

Groups are each core row alone, rows 4..7 and rows 8..11, each with only its
active rows. Traffic is at Z = 256: frames back to back (F(e) = 456 + 16e
cycles), DECODE 20 cycles after the stamp, R = stamp + L(e) and the deadline
R - 200. A frame's slack is its deadline minus the cycle in which the last
write of its eighth iteration lands.

Besides the slack, the model checks every read against the writes of earlier
groups of its frame on its own (the hazard count, which does not use the
scoreboard), that a lane never has two writes in a cycle, that two lanes never
write one buffer in a cycle, and that no write-back waits for its lane. It
also reports the peak occupancy of each Q store and the number of cycles in
which both lanes write.

Results
~~~~~~~

The slacks below come from ``python3 model/schedule.py --detail`` on the
committed table, with the write-back 9 cycles after the last issue and the
early-stop decision 6 cycles after the last write. No frame stops early
except in the mixed case. Slack is in cycles.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Frames
     - Smallest slack
   * - Lone frame, e = 0 .. 8
     - 1 each
     - 199, 213, 228, 237, 267, 221, 244, 267, 262
   * - Steady traffic, e = 0 .. 8
     - 12 each
     - 192, 173, 200, 185, 216, 182, 192, 213, 185
   * - Step from 2/3 to 6/7
     - 6 + 8
     - 154 (the first 6/7 frame)
   * - Step from 6/7 to 2/3
     - 6 + 8
     - 192
   * - Random rates changing every five frames (seed 1)
     - 20 x 40
     - 141
   * - Random rates, about a quarter of the frames never converge and the
       rest stop early at a random iteration (280 squashed cycles)
     - 40
     - 182
   * - Steady traffic with frame 6 entering DECODE 160 cycles after its
       stamp, e = 0 and e = 8
     - 12 each
     - 52 and 38 (the late frame)

Slack of every frame, in stamp order:

.. code-block:: text

    steady e=0       192 192 192 192 192 192 192 192 192 192 192 196
    steady e=1       205 182 181 180 173 190 189 188 187 186 185 196
    steady e=2       221 200 200 200 200 200 200 200 200 200 200 216
    steady e=3       227 199 198 197 196 195 194 193 192 191 185 221
    steady e=4       250 246 242 238 234 216 239 235 216 239 235 241
    steady e=5       199 182 182 182 182 182 182 182 182 182 182 205
    steady e=6       221 192 202 192 202 192 202 192 202 192 202 217
    steady e=7       253 213 213 213 213 213 213 213 213 213 213 239
    steady e=8       250 185 186 187 188 189 190 191 192 193 194 230
    step 2/3 to 6/7  250 185 186 187 188 193 154 192 192 192 192 192 192 196
    step 6/7 to 2/3  192 192 192 192 192 196 213 195 196 196 196 196 196 232

Every frame of every scenario finishes eight iterations. No read ever comes
before a pending write of its frame, no write-back waits for its lane, each Q
store holds at most 10 pairs, and at most two frames are decoding at once.
The decode windows of three frames overlap after a step from 2/3 to 6/7, but
the oldest has finished its eight iterations by the time the third enters.
In steady e = 8 traffic both lanes write in the same cycle 833 times in 12
frames, so a single Q store would need two read ports. The per-lane Q stores
need one each.

The CI test ``schedule_budget`` runs ``python3 model/schedule.py --margin
100``, which takes about 10 s. It fails when any frame of the standard
scenarios (lone, steady, steps and the 20 random sequences) misses eight
iterations or has less than 100 cycles of slack, when a read comes before a
pending write, or when a write-back has to wait for its lane.

Orders
~~~~~~

The orders first written into the table, which were picked for the
dependency chain of a lone frame, did not meet the budget. A row's first pair
was often ready long before its later pairs, so the EDF pick started the
group and the issue slot then idled while pairs stalled one by one. Steady
e = 8 traffic lost 148 issue cycles a frame to such stalls, 8 of its 12
frames fell short of eight iterations, and so did frames after every rate
step and in 19 of the 20 random sequences. We replaced the read and write
lines (pair order, pairing inside each row and write order) with the result
of a hill-climbing search that scores short runs of the same scenarios with
this model. The search stops on time, so a rerun will not give the same
orders:

.. code-block:: text

    python3 model/schedule.py --search 2400 --seed 1 --output build/schedule/orders.txt

The search writes a copy of the table with new read and write lines. We
copied them into ``model/code_table.txt`` and ran ``model/check_code.py`` and
``model/gen_code_table.py``. The pairing changes the edge index k of the
min-sum tie rule, which the reference model and the RTL both take from the
table.

The budget is sensitive to the write-back latency. With the first orders a
latency of 7 cycles instead of 9 already gave 117 cycles of slack in steady
traffic at every rate. If a later table change eats the margin, shortening
the write-back path is the pipeline change to make.

Second-review cases
~~~~~~~~~~~~~~~~~~~

**Writes of the group before last.** The model can run with a scoreboard that
looks only at the previous group (``scoreboard of previous groups`` in the
output). With the first orders, a lone e = 1 frame then reads columns 24 and 7
in row 0 (pair 5) of its second iteration in the very cycle in which row 3 of
the first iteration writes them, 14 early reads in all and 142 over the
standard scenarios. With the tuned orders no standard scenario shows an early
read, but the scoreboard still tracks every outstanding group so that the
result does not depend on the orders.

**Two Q reads in one cycle.** Both lanes write back in the same cycle in
every scenario with more than one frame, which a single 1R1W Q store cannot
serve. Each lane has its own Q store, and the model checks that a lane never
has two write-backs in one cycle.

Left out
~~~~~~~~

The model has no datapath values, so convergence is an input and not a
result. It does not model the message store, the final check engine or
``nyk_buf``'s ports, which have their own bounds. It uses the largest
write-back latency the contract allows, so a shorter pipeline only adds
margin.
