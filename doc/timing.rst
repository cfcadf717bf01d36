Timing
======

We synthesize the full-size design (``LIFT`` = 256, ``rtl/nyk_fec_z256.f``)
with ``make synth`` on ASAP7 at 600 MHz and time it for setup at the slow
corner. Every figure in this note was measured by ``make synth`` and can be
read again in ``build/synth``.

Set-up
------

* Standard cells: ASAP7 RVT, slow corner (SS, 0.63 V, 100 C), with the same
  cells barred as in the layout flow (the smallest fractional drives, scan
  flops and clock gates).
* RAMs: the RAM wrapper is mapped to the kit's 1R1W register files
  (``syn/macros.rst``). Their Liberty models have one corner.
* Constraints: ``syn/nyk_fec.sdc``, as below. The clock is not relaxed
  anywhere and there are no timing exceptions.
* The seven units of the top (``nyk_enc``, ``nyk_sync``, ``nyk_buf``,
  ``nyk_dec``, ``nyk_est``, ``nyk_out``, ``nyk_csr``) are kept as modules of
  their own. Each is built once, with the times at its ports taken from the
  whole design, and the whole is then timed across the units.
* Slack comes from the layout estimate of synthesis: wires from a rough
  placement, a clock tree of about 270 ps with its skew, and the buffers that
  placement will add on wide nets. Slack of a unit is that of its own
  register-to-register and port paths. Slack of the top is that of the whole
  design, across units.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 1,666.7 ps (600 MHz)
   * - Clock uncertainty
     - 50 ps
   * - Input and output delay, maximum
     - 333.3 ps (a fifth of the period), ``rst`` included
   * - Input and output delay, minimum
     - 20 ps

The run takes about 3 minutes on 2 threads and peaks at 1.2 GB, so the whole
top is synthesized in one run.

Results
-------

The design met 600 MHz up to the issue and write-back changes near the end
of this note, with 3 ps to spare after them. The runs of the shaped line
order and of the start mark miss it, the latest by 3 ps. The
figures in this section are those of the run with the sequenced estimator
(third run), which met the clock with 5 ps to spare over the whole design,
across the units.
Its latest path is inside ``nyk_csr``, from ``increment_reg[9][0]`` to
``g_counter[9].event_counter.count_reg[0]``, which was already at +4.8 ps in
the earlier runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Worst slack (ps)
   * - ``nyk_enc``
     - 12,722
     - 2,846
     - 10
     - 3,260
     - +15.2
   * - ``nyk_sync``
     - 24,774
     - 8,873
     - 0
     - 4,212
     - +1.8
   * - ``nyk_buf``
     - 68,953
     - 10,974
     - 408
     - 44,191
     - -13.9
   * - ``nyk_dec``
     - 326,509
     - 58,784
     - 538
     - 112,715
     - -22.2
   * - ``nyk_est``
     - 16,127
     - 3,119
     - 0
     - 2,244
     - +7.5
   * - ``nyk_out``
     - 4,546
     - 658
     - 0
     - 600
     - +4.8
   * - ``nyk_csr``
     - 5,425
     - 1,450
     - 0
     - 781
     - +4.8
   * - Top (``nyk_fec``)
     - 459,056
     - 86,704
     - 956
     - 168,003
     - +5

Cells include the macros. Of the top's area, 102,293 um2 are register files
and 65,710 um2 standard cells. The decoder holds 71% of the cells.

The estimator's own worst path now runs from the step counter
(``u_frame.step_reg[3]``) through the operand select of the row blend into
``u_frame.u_near_snr.difference_reg[15]``, 24 cells, most of them a 17-bit
ripple subtract. Synthesis builds such an add as small as the period allows,
so a few picoseconds of slack do not mean deep logic here. Every product of
the unit is now built one Booth digit a cycle, and no path holds a
multiplier.

The negative slacks of ``nyk_buf`` and ``nyk_dec`` are those of the units
alone. They come from flops that drive a unit output with no logic behind
them, to which synthesis gave less time than the flop needs, because the unit
on the other side uses most of the cycle:

* ``nyk_buf``: ``u_read.chk_post_b_reg[277]`` to ``chk_rd_post_b[277]``,
  -13.9 ps, and the other ``chk_rd_post_a`` and ``chk_rd_post_b`` bits,
* ``nyk_dec``: ``g_lane[1].u_lane.wr_valid`` to ``dec_wr_valid[1]``,
  -22.2 ps, then ``dec_wr_valid[0]`` and ``dec_wr_enable_a``.

In the timing of the whole design these paths continue into the other unit,
and every path there, these included, has at least +5 ps, because that is the
worst slack of the whole. The run reports no figure for them alone.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Depth (cells)
     - Slack (ps)
   * - ``nyk_csr``
     - ``increment_reg[9][0]``
     - ``g_counter[9].event_counter.count_reg[0]``
     - 30
     - +4.8
   * - ``nyk_est``
     - ``u_frame.step_reg[3]``
     - ``u_frame.u_near_snr.difference_reg[15]``
     - 24
     - +7.5
   * - ``nyk_sync``
     - ``u_hunter.result_seq[1]``
     - ``u_tracker.header_seq_reg[11]``
     - 24
     - +8.1
   * - ``nyk_enc``
     - ``parity_engine.rotator.g_stage[1].valid_reg``
     - ``parity_engine.pivot_reg[106]``
     - 7
     - +15.2
   * - ``nyk_dec``
     - ``g_lane[0].u_lane.q_free_reg[1]``
     - ``u_issue.pending_reg[93]``
     - 29
     - +15.6

Synthesis sizes cells down until a path just meets its time, so slacks of a
few picoseconds are normal here. The margin of the whole is small, and layout
adds wire delay that the estimate only approximates, so the ``nyk_csr``
counter path is the first to watch after layout.

Earlier runs
------------

The first run missed the clock by 17 ps and the second by 18 ps, both in the
estimator's per-frame arithmetic. The first failing path was the product
``error_reg * gain_reg`` into ``step_product_reg`` (33 cells). The second
run split that product and the variance sum over more steps, and the miss
moved to the next product, ``gain_reg`` to ``step_low_reg``. The same run
pipelined the decoder write-back (``wb2_message_live_reg`` to ``wr_post_b``,
-14.5 ps in the first run), which now has +30.2 ps.

For the third run the estimator's frame processing was redesigned as a
longer sequence of narrow steps (``doc/estimator.rst``). The estimate now
lands 55 cycles after the frame end instead of 46, and the unit has 119
more cells and 329 more registers than in the first run.

Buffer and decoder borders
--------------------------

The border paths of ``nyk_buf`` and ``nyk_dec`` now end in registers on the
consuming side, and neither costs a decoder schedule cycle:

* The check engine registers the hard decisions of ``chk_rd_post`` and the
  channel bits of ``chk_rd_hard`` ahead of its shifters. A check takes one
  cycle more, at most 60 of the 64 cycles it is given.
* The decoder lanes give their write control one cycle ahead of the
  posteriors, and ``nyk_buf`` registers it, so the write muxes are steered
  from flops of ``nyk_buf``. The first write-back of a row still lands 7
  cycles after the row's last issue.

In the ``make synth`` run that followed, neither border was among the worst
paths of its unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Worst path
   * - ``nyk_buf``
     - -15.4
     - port border ``out_rd_post`` (``u_read.out_post_reg``), which drives
       ``nyk_out``
   * - ``nyk_dec``
     - -13.0
     - port border ``check_uncorrectable``. Inside the unit -3.0
       (``g_lane[0].u_lane.wb2_pair_reg`` to ``wr_post_a``), a write-back
       path whose logic did not change and which had +30.2 in the second
       run
   * - ``nyk_est``, ``nyk_csr``, ``nyk_sync``, ``nyk_out``, ``nyk_enc``
     - +0.9, +4.8, +1.9, +4.8, +15.2
     - as in the second run
   * - Top (``nyk_fec``)
     - -66
     - ``u_dec.u_issue.cand_column_a_reg`` to ``u_issue.pending_reg``

The top has 459,484 cells, 87,740 registers and 168,128 um2. Its worst path
ran from the issue pick through the selected column and the index sum into
the scoreboard. After that run the scoreboard was changed to set its bits
from each frame's own candidate column, gated by the issue decision alone.
With the issue stage synthesized on its own, its latest path into
``pending_reg`` went from +58 ps to +147 ps by the estimate. ``nyk_out`` was
then changed like the check engine. It registers the hard decisions of
``out_rd_post`` ahead of its rotation and starts its reads one cycle earlier,
so its beats leave at the same cycle as before.

Issue and write-back paths
--------------------------

The ``make synth`` run after the border changes missed the clock by 13 ps,
with 469,356 cells, 88,569 registers and 169,179 um2. Its latest paths were in
``nyk_dec``:

* the issue decision, from ``u_issue.cand_column_a_reg[8]`` through the
  scoreboard lookup of the candidate column to
  ``u_issue.cand_iteration_reg[15]``, -12.5 ps in 24 cells,
* the write-back sum, from ``g_lane[0].u_lane.wb2_q_bypass_reg`` through the
  choice of Q and the saturating sum to ``wr_post_a``, -11.7 ps.

We then changed the decoder as follows. No schedule cycle moves and every
port keeps its values.

* The issue stage holds a hazard flop per frame. In the cycle before, it
  looks up the scoreboard after that cycle's commits and sets, both for the
  candidate as it stands and for its successor, and the issue that advances
  the candidate picks between the two. The queue room is also compared for
  both lanes before the lane choice.
* Each write lane holds the bypass select of Q and the pair index in one flop
  for each group of eight lanes of the word, 32 copies at ``LIFT`` = 256.
  The copies have the ``keep`` attribute, because synthesis would otherwise
  join them again.
* The check engine ends a check by its registered rate. Row 0 is never the
  last row, so the cycle of ``check_start`` needs no rate and ``check_rate``
  loads only ``rate_reg``.

The ``make synth`` run that followed meets 600 MHz with 3 ps to spare over
the whole design. Its latest path is in ``nyk_csr``, from
``increment_reg[7][0]`` to ``g_counter[7].event_counter.snapshot_value[7]``
(29 cells, +2.5 ps). The top has 472,797 cells, 88,868 registers and
169,466 um2, which is 3,441 cells, 299 registers and 287 um2 more than the
run before.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area (um2)
     - Worst slack (ps)
     - Worst path
   * - ``nyk_enc``
     - 22,478
     - 3,262
     - 4,251
     - +9.3
     - ``parity_engine.rotator.g_stage[1].valid_reg`` to
       ``parity_engine.pivot_reg[159]``
   * - ``nyk_sync``
     - 24,807
     - 8,984
     - 4,237
     - -1.3
     - port border ``col_valid``
   * - ``nyk_buf``
     - 67,477
     - 11,010
     - 44,163
     - -7.3
     - port border ``chk_rd_post_a``
   * - ``nyk_dec``
     - 331,183
     - 60,121
     - 113,085
     - -14.1
     - port border ``check_uncorrectable``. Inside the unit +7.1, from
       ``u_check.s1_column_a_reg[1]`` to ``u_check.align_a_reg[2][7]``
       (21 cells)
   * - ``nyk_est``
     - 16,130
     - 3,119
     - 2,243
     - +6.0
     - ``u_frame.step_reg[0]`` to
       ``u_frame.u_near_variance.difference_reg[15]``
   * - ``nyk_out``
     - 4,919
     - 923
     - 669
     - +5.4
     - ``rot_shift`` to ``read_shift_reg[0]``
   * - ``nyk_csr``
     - 5,803
     - 1,449
     - 817
     - +2.5
     - ``increment_reg[7][0]`` to
       ``g_counter[7].event_counter.snapshot_value[7]``
   * - Top (``nyk_fec``)
     - 472,797
     - 88,868
     - 169,466
     - +3
     - in ``nyk_csr``, as above

Neither decoder path is among the four latest register paths of ``nyk_dec``
any more. The latest of those is in the check engine's read alignment, which
did not change, and the next ones have +30.3 ps and more. ``check_rate`` is no
longer among the latest port paths of ``nyk_buf``.

The other decoder borders did not improve. ``check_uncorrectable`` stays at
-14.1 ps, ``check_bits`` went from -9.0 to -11.5 ps and
``decode_done_stopped`` from -0.8 to -6.9 ps. Each is driven by a flop that
has no other reader, so a copy of the flop cannot help. Their receivers are in
``nyk_out``, ``nyk_csr`` and ``nyk_buf``, and in the whole design these paths
have at least the +3 ps of the whole.

Release run
-----------

The RTL of the release adds rings in place of the shift lines of
``nyk_sync``, the release spacing guard at the close in ``nyk_buf`` and a
later slot free in ``nyk_enc``. ``make synth`` on it meets the clock with
2 ps to spare over the whole design (477,510 cells, 87,592 registers,
169,542 um2). Its latest path runs in the ``nyk_sync`` hunter, from
``u_hunter.cw_pointer_reg[2]`` to ``u_hunter.after_cw[11]``, through the read
of the control-word ring. The worst path of each unit alone is:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Path
   * - ``nyk_enc``
     - +24.3
     - ``line.take`` to ``ev_frame_sent``
   * - ``nyk_sync``
     - -1.3
     - ``col_valid`` to its port
   * - ``nyk_buf``
     - -7.7
     - ``u_read.out_post_reg[1016]`` to its port
   * - ``nyk_dec``
     - -13.8
     - ``u_check.check_uncorrectable`` to its port
   * - ``nyk_est``
     - +6.0
     - ``u_frame.step_reg[0]`` to ``u_frame.u_near_variance.difference_reg[15]``
   * - ``nyk_out``
     - +5.4
     - ``rot_shift`` to ``read_shift_reg[0]``
   * - ``nyk_csr``
     - +2.5
     - ``increment_reg[7][0]`` to
       ``g_counter[7].event_counter.snapshot_value[7]``

As before, the negative unit figures are border flops whose receivers are in
other units, and across the whole design every path has at least the +2 ps
of the whole.

Shaped line order run
---------------------

The shaped line order adds the sign stream to the encoder line, the second
staging, the prior and the column-write order to the ``nyk_sync`` lanes, the
channel decisions on ``col_hard`` and the offset of ``nyk_est``. ``make
synth`` on it gives 492,857 cells, 91,395 registers and 171,676 um2, and by
the estimate of the layout it misses the clock by 7 ps over the whole design.
The latest path runs in ``nyk_sync``, from ``u_hunter.result_seq[10]`` to
``u_tracker.header_seq_reg[11]``, logic that the change did not touch. The
worst path of each unit alone is:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Path
   * - ``nyk_enc``
     - +29.2
     - ``line.take`` to ``ev_frame_sent``
   * - ``nyk_sync``
     - -5.2
     - ``col_valid`` to its port
   * - ``nyk_buf``
     - -6.5
     - ``u_read.chk_post_b_reg[1188]`` to its port
   * - ``nyk_dec``
     - -13.8
     - ``u_check.check_uncorrectable`` to its port
   * - ``nyk_est``
     - +6.2
     - ``u_frame.table_index_reg[5]`` to ``u_frame.cell_variance_reg[1]``
   * - ``nyk_out``
     - +5.4
     - ``rot_shift`` to ``read_shift_reg[0]``
   * - ``nyk_csr``
     - +4.1
     - ``increment_reg[8][0]`` to
       ``g_counter[8].event_counter.snapshot_value[19]``

The new path from a lane's position through the prior and the write select
to ``col_hard`` has +3.8 ps in ``nyk_sync`` alone. A second run at higher
synthesis effort missed by 38 ps on a counter path of ``nyk_csr``, from
``increment_reg[7][0]`` to ``g_counter[7].event_counter.snapshot_value[17]``,
which the change did not touch either. The design therefore misses 600 MHz
before layout with this change, by 7 ps in the default run, and the layout
has not been run on it.

Start mark run
--------------

The start mark ``s_info_tuser`` adds an input port to ``nyk_enc`` and a few
gates in front of the beat counter and the write address of its information
input, and no register. ``make synth`` on the RTL with it gives 493,240
cells, 91,479 registers and 171,715 um2. By the estimate of the layout it
misses the clock by 3 ps over the whole design. The latest path runs in
``nyk_sync``, from ``aligned_seq_reg[2]`` to ``col_hard[253]``, which the
change does not reach. The run took 231 s of CPU time and peaked at
1.2 GB. The worst path of each unit alone is:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Path
   * - ``nyk_enc``
     - +0.6
     - ``line.take`` to ``ev_frame_sent``
   * - ``nyk_sync``
     - -4.4
     - ``col_valid`` to its port
   * - ``nyk_buf``
     - -6.5
     - ``u_read.chk_post_b_reg[1188]`` to its port
   * - ``nyk_dec``
     - -13.8
     - ``u_check.check_uncorrectable`` to its port
   * - ``nyk_est``
     - +13.7
     - ``u_frame.u_square.low_reg[1]`` to ``u_frame.u_square.high_reg[23]``
   * - ``nyk_out``
     - +5.4
     - ``rot_shift`` to ``read_shift_reg[0]``
   * - ``nyk_csr``
     - +4.1
     - ``increment_reg[8][0]`` to
       ``g_counter[8].event_counter.snapshot_value[19]``

No path from ``s_info_tuser`` is among the worst paths of ``nyk_enc``. The
unit's worst path is a register that drives a port through one inverter,
in the line stage, which the change does not touch.

For comparison we ran ``make synth`` on the RTL just before the start mark,
in a copy of the tree. It gave 493,198 cells, the same 91,479 registers and
171,711 um2, and missed the clock by 9 ps on the ``nyk_sync`` tracker
(``u_tracker.search_rate_reg[1]`` to ``u_tracker.header_seq_reg[11]``).
There ``nyk_enc`` alone had +21.7 ps on the same port path from
``line.take``, and every other unit had the figure of the table above. The
start mark thus costs 42 cells. The 21 ps that the port path lost and the
6 ps that the whole design gained are the spread of synthesis between two
netlists, since neither path passes the change.

A second run at higher synthesis effort, into a build folder of its own,
gave 490,587 cells and missed the clock by 34 ps, on the
``nyk_csr`` counter path from ``increment_reg[7][0]`` to
``g_counter[7].event_counter.snapshot_value[17]``. There ``nyk_enc`` alone
had +28.1 ps on the same port path. The best figure of the two runs is
therefore the miss by 3 ps of the default run.

What is left out
----------------

* Hold is not timed by synthesis, and neither is the fast corner. Both are
  checked after layout.
* The clock tree, wires and buffers are estimates. The reports that time the
  netlist as written (``paths.txt``, ``units.txt``) have no buffers on wide
  nets and show far worse slacks, so they only rank paths.
* The register files have a single corner in the kit (read data 218 ps after
  the clock, setup 50 ps), which is used as it is at the slow corner.
* The ``LIFT`` = 32 build is not part of ``make synth``.
* Power, area after layout and routing congestion are not estimated here.

Carrier-phase recovery
----------------------

``make synth-cpr`` synthesizes ``nyk_cpr`` (``rtl/nyk_cpr.f``) into
``build/synth_cpr`` with the same script, libraries and constraints as the
codec, and keeps its six units as modules of their own. These are the
figures of the RTL with the rotator's rings and the split table products
(below). By the layout estimate the block misses 600 MHz by 2 ps over the
whole design, on the frequency loop of ``nyk_cpr_phase``
(``frequency_reg[0]`` to ``frequency_reg[7]``, a 22-bit add and its
clamp). That path is unchanged, and within its own unit it meets by
+6.9 ps. It is timed again in the whole design with the longer wires of a
larger die. Synthesis took 20 s of CPU time, in 241 MB.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area (um2)
     - Worst slack (ps)
     - Worst path
   * - ``nyk_cpr_nco``
     - 4,397
     - 734
     - 658
     - +10.1
     - ``sine_odd_table.value[1]`` to ``g_slot[2].product_is_reg[17]``
   * - ``nyk_cpr_bps`` (each of two)
     - 26,798
     - 6,114
     - 4,182
     - +13.5
     - ``g_step[7]`` ``x_cosine_added_reg[3]`` to its ``behind_reg[9]``
   * - ``nyk_cpr_phase``
     - 660
     - 147
     - 100
     - +6.9
     - ``frequency_reg[0]`` to ``frequency_reg[3]``
   * - ``nyk_cpr_rotate``
     - 18,504
     - 4,977
     - 2,815
     - +3.5
     - ``rst`` to its port ``m_sym_data[39]``
   * - ``nyk_cpr_frame``
     - 7,550
     - 1,996
     - 1,203
     - +62.6
     - ``u_track.event_found`` to its port
   * - ``nyk_cpr_csr``
     - 2,754
     - 647
     - 389
     - +3.4
     - ``threshold_reg[1]`` to its port ``threshold[1]``
   * - Top (``nyk_cpr``)
     - 87,461
     - 20,729
     - 13,529
     - -2
     - in ``nyk_cpr_phase``, as above

The synthesis trades any time to spare for area, so most units end a few
picoseconds above zero whatever their depth. The paths of the release from
the rotation tables into the multipliers are now split:

* The rotator forms the angle and its table entry in one cycle and
  registers each product as two partial products, by the high five and the
  low four bits of the entry, which the next stage adds. Its latest path
  from the table runs to ``g_slot[3].high_xc_reg[13]``.
* The phase search registers each constant product as the sums of its
  added and of its subtracted shifted copies, and the test rotation
  subtracts them. The latest paths of the unit now end in ``behind_reg``.

In ``paths.txt`` and ``endpoints.txt``, which time the netlist as written,
the rotator's path from its table registers went from -203 ps to -82 ps.
The phase search's paths from ``pair_reg`` were outside the 200 worst in
the release run but at -133 ps in a run of the same phase search beside the
rotator's rings, so these reports move by tens of picoseconds between runs.
They are now outside the 200 worst (above -52 ps). The worst of those
reports is -138 ps, from the oscillator's sine table to
``g_slot[1].product_ic_reg[17]``, which was -135 ps in the release.

The release RTL gave 78,186 cells, 21,202 registers and 12,711 um2, and met
the clock by 1 ps on ``lookup_y_reg[10]`` to
``g_slot[1].product_xc_reg[17]`` in the rotator. The rotator has grown from
9,347 to 18,504 cells and from 1,922 to 2,815 um2, nearly all of it for its
rings (a synthesis of the unit with the rings and the release's rotation
gave 17,972 cells). Every ring bit holds its value through a multiplexer
and an inverter, and each ring is read through a one-hot AND-OR tree.
Splitting the constant products of the phase search took 338 registers off
each instance, since the synthesis shares the registers of equal partial
sums.

After layout every unit meets setup and hold at both corners
(``make pnr-cpr``, ``doc/layout.rst``). Over the six units the worst setup
slack is +107.0 ps at ``WC`` and +753.1 ps at ``BC``, and the worst hold
slack +50.2 ps at ``WC`` and +6.5 ps at ``BC``. There are no timing
exceptions and the clock is not relaxed.
