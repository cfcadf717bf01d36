Layout
======

We place and route the reduced-size design (``LIFT`` = 32,
``rtl/nyk_fec_z32.f``) on ASAP7 at 600 MHz with ``make pnr``. Synthesis of
the whole top at that size gives 170,966 cells, 94 of them register files,
which is far above the 40,000 cells that we lay out as one block. Each of the
seven units of the top is therefore laid out as a block of its own, from the
same settings and constraints:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Register files
   * - ``nyk_enc``
     - 13,615
     - 0
   * - ``nyk_sync``
     - 18,789
     - 0
   * - ``nyk_buf``
     - 27,057
     - 48
   * - ``nyk_dec``
     - 85,944
     - 46
   * - ``nyk_est``
     - 15,827
     - 0
   * - ``nyk_out``
     - 3,526
     - 0
   * - ``nyk_csr``
     - 5,622
     - 0

Each unit is timed against the port budgets below. The paths between units
are then checked by adding their two halves from the unit layouts, and the
whole top has been laid out once as a check of the assembly (see `Paths
between units`_).

Flow
----

For each unit ``make pnr`` runs these steps into ``build/pnr/UNIT``:

* synthesis of the unit alone, as ``make synth`` does for the whole top,
  with ``syn/nyk_ram_1r1w_asap7.v`` in place of the RAM wrapper,
* the OpenROAD flow scripts from floorplan to the final report on that
  netlist, with ``syn/config.mk`` and ``syn/nyk_fec.sdc``,
* ``syn/check_layout.py``, which reads the reports and fails the unit if a
  section is missing or a target is missed.

The settings in ``syn/config.mk`` are:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Cells
     - ASAP7 RVT, the smallest fractional drives, scan flops and clock
       gates barred (the platform's list)
   * - Corners
     - ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C), both timed
       in every stage
   * - Register files
     - ``fakeregfile_32x46``, ``fakeregfile_64x64`` and
       ``fakeregfile_128x64``, one Liberty corner used at both, halo 2 um
   * - Core utilization
     - 45%, and 30% for ``nyk_buf``
   * - Core utilization of the whole top
     - 30%, as for ``nyk_buf`` (assembly check only)
   * - Hold repair margin of the whole top
     - 20 ps (assembly check only)
   * - Placement density
     - 0.60
   * - Hold repair margin
     - 10 ps
   * - Routing layers
     - M2 to M7 (the platform's)

Constraints
-----------

The layout takes the synthesis constraints, ``syn/nyk_fec.sdc``. The clock
is 1,666.7 ps with 50 ps of uncertainty, and every port but ``clk`` has a
maximum delay of 333.3 ps and a minimum delay of 20 ps outside the block.
There are no timing exceptions. The reset is synchronous and is timed as a
data input.

The port delays count from the clock at one of the block's own registers
(``-reference_pin``), which stands for the registers beyond the port on the
same clock tree. In the first runs they counted from the ideal clock edge.
Once the tree was built, every input then arrived one tree depth (a few
hundred picoseconds at ``WC``) too early for hold, and the hold buffers
placed on the inputs of ``nyk_dec`` took 500 ps from its setup paths.

Note that the uncertainty applies to hold as well as setup. Every path
between two registers must then take the 50 ps and the flop's hold time, so
hold repair pads many short paths (shift registers, pipeline copies). In
``nyk_dec`` it inserted some 24,000 buffers, and in ``nyk_buf`` it stopped
at its limit of buffers (a fifth of the cells) with a few paths short by less
than 1 ps.

A shift line is the worst case, because each stage feeds the next with no
logic between them and needs two or three buffers a bit. In ``nyk_sync`` the
delays of more than one cycle are therefore rings written in place
(``architecture.rst``). A bit of a ring that is not written holds its value
through the enable multiplexer, and that loop is short as well, so the hold
repair still puts one buffer before most ring bits, which also pads the path
from the write bus.

Checks
------

A unit passes when all of these hold:

* every net with two or more pins has wires,
* the router reports no DRC violation,
* the worst setup and hold slack at ``WC`` and at ``BC`` is 0 ps or more.

The check fails as well when any of these figures, the cell count or the
area is missing from the reports. It lists the failing paths with their
start and end points.

Results
-------

These are the figures of the last ``make pnr`` of each unit, which for
``nyk_sync``, ``nyk_enc`` and ``nyk_buf`` is a later run than for the others.

The ``nyk_buf`` row is a run on the RTL with the release spacing guard. Its
worst setup path at ``WC`` now runs from ``close_stamp`` through the guard to
the buffer states. The same settings on the RTL before the guard gave
+431.3 ps on the output column read, and with the gap written as an adder
and a subtractor the close path came to +58.8 ps. Cells exclude fill and tap
cells and include buffers, the clock tree and the register files. Area is
that of these cells, macros included.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Cells
     - Area (um2)
     - Core (um2)
     - Nets routed
     - DRC
     - Layout time
     - Result
   * - ``nyk_enc``
     - +706.9
     - +58.1
     - +835.2
     - +9.2
     - 18,886
     - 2,451
     - 4,419
     - 18,975 of 18,975
     - 0
     - 150 s
     - pass
   * - ``nyk_sync``
     - +303.5
     - +56.7
     - +900.3
     - +8.7
     - 24,446
     - 3,242
     - 6,026
     - 25,307 of 25,307
     - 0
     - 113 s
     - pass
   * - ``nyk_buf``
     - +320.5
     - +50.7
     - +782.2
     - +8.4
     - 47,132
     - 10,596
     - 29,720
     - 50,433 of 50,433
     - 0
     - 183 s
     - pass
   * - ``nyk_dec``
     - +186.6
     - +54.4
     - +591.0
     - +6.7
     - 122,427
     - 22,301
     - 43,043
     - 127,744 of 127,744
     - 0
     - 148 s
     - pass
   * - ``nyk_est``
     - +163.7
     - +50.5
     - +843.2
     - +8.5
     - 19,990
     - 2,573
     - 4,901
     - 21,409 of 21,409
     - 0
     - 47 s
     - pass
   * - ``nyk_out``
     - +859.3
     - +50.2
     - +903.6
     - +9.7
     - 5,783
     - 698
     - 1,144
     - 6,062 of 6,062
     - 0
     - 31 s
     - pass
   * - ``nyk_csr``
     - +169.3
     - +62.9
     - +704.5
     - +9.0
     - 7,922
     - 1,012
     - 1,787
     - 8,081 of 8,081
     - 0
     - 32 s
     - pass
   * - ``nyk_fec`` (whole top)
     - +110.5
     - +31.0
     - +615.2
     - +14.4
     - 253,973
     - 43,666
     - 121,934
     - 262,296 of 262,296
     - 0
     - 440 s
     - pass

Layout times are on 3 cores, with synthesis (under a minute a unit) before
them. The whole ``make pnr`` takes about 10 minutes. The whole top (last row)
is not part of it. It is laid out on 4 cores as a check of the assembly.

Paths between units
-------------------

A path from a register of one unit to a register of another is timed in two
halves, each against a port budget of a fifth of the cycle. We check the two
halves together in two ways: from the seven unit layouts, which are the
deliverable, and in a layout of the whole top.

From the unit layouts
~~~~~~~~~~~~~~~~~~~~~

``make unit-paths`` runs ``syn/check_unit_paths.py`` on ``build/pnr``. For
every routed unit and corner it runs sta on ``6_final.v`` with
``6_final.spef`` and ``6_final.sdc`` (``syn/unit_ports.tcl``). The port
budgets are replaced by zero delays from the ideal clock edge at ``clk`` and
the uncertainty is set to zero, so that sta gives, for each edge at each
port:

* at an output, the latest and earliest arrival from a register of the unit,
* at an input, the time that the path to the first register needs, setup or
  hold included,
* for every path that runs from an input straight to an output, its longest
  and shortest delay.

The script then follows every net between two units in ``rtl/nyk_fec.v``,
bit by bit and for each receiving unit. The latest arrival plus the time
needed at the input must fit in the cycle less the 50 ps uncertainty, and
the earliest arrival plus the hold time needed must exceed the uncertainty.
A path through a unit (``rot_column`` through ``nyk_dec`` back to
``nyk_out``, ``rx_locked`` through ``nyk_est``) is followed to the unit where
it ends, at its worst edge. A missing or unparsed report, a port of the top
that no report has, a net without a driver, or a loop between units fails
the check.

The wires between units are taken as zero, as if the units abut. The clock
is taken to reach the registers of every unit at the same time, as a
balanced top-level tree would, so each unit's times are counted from its own
insertion delay (the median clock latency of its registers):

.. list-table::
   :header-rows: 1

   * - Unit
     - Insertion delay WC (ps)
     - Insertion delay BC (ps)
   * - ``nyk_enc``
     - 134.9
     - 79.7
   * - ``nyk_sync``
     - 137.7
     - 83.9
   * - ``nyk_buf``
     - 302.2
     - 173.5
   * - ``nyk_dec``
     - 310.1
     - 179.8
   * - ``nyk_est``
     - 129.5
     - 77.5
   * - ``nyk_out``
     - 87.9
     - 53.5
   * - ``nyk_csr``
     - 95.8
     - 59.2

There are 93 nets between units, with 3,001 pairs of a driving and a
receiving port bit. Eleven are driven by a constant (``rot_shift[7:5]`` among
them) and eight reach no register in the receiving unit (``rot_buffer`` and
``rot_column`` in ``nyk_dec``, which only pass through to ``rot_shift``).
One path starts at a port of the top (``rst`` through ``nyk_buf`` to
``fill_grant``) and is left to the port budgets. On the unit layouts of the
results above the check passes:

.. list-table::
   :header-rows: 1

   * - Corner
     - Check
     - Worst slack (ps)
     - Net
     - Units
   * - ``WC``
     - setup
     - +260.4
     - ``decode_active[2]``
     - ``nyk_buf`` to ``nyk_dec``
   * - ``WC``
     - hold
     - +136.6
     - ``check_corrected[12]``
     - ``nyk_dec`` to ``nyk_csr``
   * - ``BC``
     - setup
     - +964.0
     - ``decode_active[2]``
     - ``nyk_buf`` to ``nyk_dec``
   * - ``BC``
     - hold
     - +33.5
     - ``check_corrected[1]``
     - ``nyk_dec`` to ``nyk_csr``

With ``--clock ports`` the clock is taken to reach the ``clk`` port of every
unit at the same time instead, so that the deeper trees of ``nyk_buf`` and
``nyk_dec`` capture late. On the unit layouts of the release, hold at ``BC``
then misses by up to 37.1 ps on ``close_stamp`` and 33.8 ps on ``col_llr``
(``nyk_sync`` to ``nyk_buf``), 31.9 ps on ``cfg_early_stop`` (``nyk_csr`` to
``nyk_dec``) and 31.6 ps on ``out_rd_valid`` (``nyk_out`` to ``nyk_buf``).
Setup is worst at +268.3 ps (``WC``) and hold at ``WC`` at +4.8 ps. Before
the spacing guard the worst hold miss was 31.9 ps. A top-level clock tree must therefore balance the insertion delays
of the units, or these paths need hold buffers.

As a cross-check, sta read the seven routed netlists and their parasitics
together, connected as in ``rtl/nyk_fec.v`` with the clock at every ``clk``
port at once, and timed the worst path from each unit to each other unit.
Its slacks were within 17 ps of those of the check with ``--clock ports``
either way (the check was the lower in 50 of the 78 pairs), and it found the
same three hold misses at ``BC`` (-21.0, -20.4 and -15.7 ps). We did not
trace the differences. They are expected at the ports, whose nets each unit
layout times with nothing outside the unit driving or loading them. This
cross-check is not kept as a script.

The check takes about 2.5 minutes on 2 jobs, most of it sta on ``nyk_dec``
and ``nyk_buf``, so it has a target of its own rather than a place in
``make pnr``. It needs all seven units laid out in ``build/pnr``.

Whole top
~~~~~~~~~

``make pnr PNR_UNITS=nyk_fec PNR_CORES=4 PNR_TIME_LIMIT=4500`` lays out the
whole top from the same settings and constraints, with two settings of its
own: the utilization of ``nyk_buf``, because the top holds its register files
and those of ``nyk_dec``, and a hold repair margin of 20 ps (below).
Synthesis keeps the seven units as modules of their own, as ``make synth``
does. The flow flattens them into one block with one clock tree and runs its
own placement, buffering and hold repair, so this layout is a check that the
units fit together and that the paths between them close when timed
together. It is not the deliverable.

We laid it out four times. The first run was on the ``nyk_sync`` with shift
lines, the second and third on rings in ``nyk_sync``, and the fourth on the
RTL of the release, which adds the release spacing guard in ``nyk_buf`` and
the later slot free in ``nyk_enc``:

.. list-table::
   :header-rows: 1

   * - Whole top
     - First run
     - Second run
     - Third run
     - Fourth run
   * - ``nyk_sync`` delays
     - shift lines
     - rings
     - rings
     - rings
   * - Hold repair margin (ps)
     - 10
     - 10
     - 20
     - 20
   * - Cells / registers after synthesis
     - 166,225 / 38,520
     - 170,609 / 38,341
     - 170,609 / 38,341
     - 170,966 / 38,364
   * - Setup / hold at ``WC`` (ps)
     - +122.7 / +14.8
     - +166.9 / +33.2
     - +149.1 / +36.7
     - +110.5 / +31.0
   * - Setup / hold at ``BC`` (ps)
     - +602.8 / +4.7
     - +602.4 / -3.8
     - +606.5 / +6.7
     - +615.2 / +14.4
   * - Cells / area (um2)
     - 240,256 / 42,325
     - 240,855 / 42,326
     - 254,181 / 43,686
     - 253,973 / 43,666
   * - Core (um2)
     - 120,637
     - 121,784
     - 121,784
     - 121,934
   * - Nets routed, DRC
     - 248,570 of 248,570, 0
     - 249,167 of 249,167, 0
     - 262,493 of 262,493, 0
     - 262,296 of 262,296, 0
   * - Layout time
     - 246 s
     - 268 s
     - 307 s
     - 440 s
   * - Paths between units, setup ``WC`` / hold ``BC`` (ps)
     - +289.9 / +7.8
     - +260.5 / +8.7
     - +243.7 / +17.7
     - +190.8 / +17.2
   * - ``syn/check_layout.py``
     - pass
     - hold ``BC`` missed
     - pass
     - pass

In the second run hold at ``BC`` missed by 3.8 ps inside ``nyk_dec`` (a
message queue register to ``g_lane[1].u_lane.message_reg[12]``) and by less
than 1 ps in four more paths inside ``nyk_dec`` and ``nyk_sync``. The repair
after global routing had left every hold path 10 ps in hand, and detailed
routing took up to 14 ps off some of them. The paths between units met hold
in that run as well. The top therefore repairs hold with 20 ps in hand, which
added some 13,000 cells, and the third run passes.

``make top-paths`` times the worst path from each unit to each other unit in
the layout with sta (``syn/top_unit_paths.tcl``, about 5 minutes with the
two corners in parallel). In the fourth run:

.. list-table::
   :header-rows: 1

   * - Corner
     - Check
     - Slack (ps)
     - From
     - To
     - Start point
     - End point
   * - ``WC``
     - setup
     - +190.8
     - ``nyk_buf``
     - ``nyk_dec``
     - ``state_reg[10]``
     - ``u_issue.issue_q_address[3]``
   * - ``WC``
     - hold
     - +92.9
     - ``nyk_buf``
     - ``nyk_dec``
     - ``check_rate_reg[3]``
     - ``u_check.rate_reg[3]``
   * - ``BC``
     - setup
     - +929.2
     - ``nyk_buf``
     - ``nyk_dec``
     - ``state_reg[10]``
     - ``u_issue.issue_q_address[3]``
   * - ``BC``
     - hold
     - +17.2
     - ``nyk_dec``
     - ``nyk_out``
     - ``u_check.check_done_buffer[1]``
     - ``request_buffer_reg[1]``

As in the check from the unit layouts, the worst setup path between units
runs from ``nyk_buf`` to ``nyk_dec`` at ``WC``. The worst setup path of the
whole top (+110.5 ps) is not one between units.

Runs
----

Each unit was laid out twice while the settings were tuned, and once more
with the same settings on the final RTL, which is the run above for every
unit but ``nyk_sync``, ``nyk_enc`` and ``nyk_buf``. The first run had the
port delays counted from the ideal clock edge, hold repaired with no margin
and ``nyk_buf`` at 45% utilization:

.. list-table::
   :header-rows: 1

   * - Unit
     - First run
     - Second run
   * - ``nyk_enc``
     - pass
     - pass
   * - ``nyk_sync``
     - pass (hold ``BC`` +1.3 ps)
     - hold ``BC`` -0.1 ps
   * - ``nyk_buf``
     - global routing stopped on congestion around the register files
     - hold ``BC`` -0.3 ps
   * - ``nyk_dec``
     - setup ``WC`` -49.8 ps (``check_start`` to ``u_check.s1_last_reg``,
       behind input hold buffers), hold ``BC`` -11.2 ps (registers to the
       register files' ``wdata_in``)
     - pass
   * - ``nyk_est``
     - pass
     - pass
   * - ``nyk_out``
     - pass
     - pass
   * - ``nyk_csr``
     - hold ``BC`` -0.3 ps
     - pass

In the third run ``nyk_sync`` missed hold at ``BC`` by 5.3 ps, on
``g_lane[1].u_lane.end_stamp_reg[3][1]``, a register that feeds itself
through its enable. That path was not the cause. The hold repair had run out
of buffers after padding the 11-stage shift line of the beat delay, the
three stages of the hunter's control words and the late start commands,
which alone took some 5,000 of its 7,180 buffers. We changed these to rings
written in place, counted the beat number again after the delay instead of
delaying it, and kept only one beat in the pending column register. With the
settings unchanged, the unit was then laid out a fourth time, which is the
run in the results above:

.. list-table::
   :header-rows: 1

   * - ``nyk_sync``
     - Third run
     - Fourth run (changed RTL)
   * - Cells after synthesis
     - 14,512
     - 18,789
   * - Registers after synthesis
     - 4,503
     - 4,324
   * - Hold end points failing before repair
     - 3,340
     - 3,398
   * - Hold TNS before repair (ps)
     - -60,094
     - -17,931
   * - Hold buffers after the clock tree
     - 3,263 (the limit)
     - 4,190 (the limit)
   * - Hold WNS left after the clock tree (ps)
     - -27.8
     - -1.7
   * - Hold buffers after global routing
     - 3,917 (the limit)
     - 310
   * - Setup / hold at ``WC`` (ps)
     - +281.4 / +46.0
     - +303.5 / +56.7
   * - Setup / hold at ``BC`` (ps)
     - +967.2 / -5.3
     - +900.3 / +8.7
   * - Cells / area (um2)
     - 22,697 / 3,070
     - 24,446 / 3,242
   * - Nets routed, DRC
     - 23,561 of 23,561, 0
     - 25,307 of 25,307, 0
   * - Layout time
     - 48 s
     - 113 s

The number of failing end points hardly changed, because every bit of a ring
still misses by a few picoseconds through its own enable. What changed is
the size of each miss, so the hold repair now closes inside its limit after
global routing. The enable and read multiplexers of the rings add about
4,300 cells after synthesis, and the area after layout grew by 6%.

``nyk_enc`` was laid out a fourth time, with the settings unchanged, after
its line stage was changed to free an information slot in the last line
cycle of its frame (``architecture.rst``). The change adds two registers and
a compare on the beat counter. We repeated the third run on the old RTL
beside it, and it gave the same figures but for the layout time:

.. list-table::
   :header-rows: 1

   * - ``nyk_enc``
     - Third run
     - Fourth run (changed RTL)
   * - Cells / registers after synthesis of the unit alone
     - 13,242 / 3,463
     - 13,240 / 3,465
   * - Setup / hold at ``WC`` (ps)
     - +783.3 / +48.6
     - +728.6 / +64.2
   * - Setup / hold at ``BC`` (ps)
     - +866.2 / +9.2
     - +835.5 / +8.7
   * - Cells / area (um2)
     - 18,481 / 2,385
     - 18,558 / 2,389
   * - Nets routed, DRC
     - 18,566 of 18,566, 0
     - 18,643 of 18,643, 0
   * - Layout time
     - 41 s (45 s before)
     - 64 s

The worst setup path of the fourth run is in the parity engine (``row_reg``
to ``pivot_shift_reg``) and does not pass the new registers. In the third run
it was from ``rst`` to ``m_code_valid``.

The fifth ``nyk_enc`` run is on the RTL with the start mark ``s_info_tuser``
on the information input, which is the run in the results above. The settings
are unchanged. The change adds a port and a few gates in front of the beat
counter and the write address, and no register. The unit had changed since
the fourth run (the shaped line order), so we laid out the RTL just before
the start mark beside it, in a copy of the tree, with ``make pnr
PNR_UNITS=nyk_enc``:

.. list-table::
   :header-rows: 1

   * - ``nyk_enc``
     - RTL before the start mark
     - Fifth run (start mark)
   * - Cells / registers after synthesis of the unit alone
     - 13,595 / 3,550
     - 13,615 / 3,550
   * - Setup / hold at ``WC`` (ps)
     - +713.1 / +59.7
     - +706.9 / +58.1
   * - Setup / hold at ``BC`` (ps)
     - +832.7 / +9.0
     - +835.2 / +9.2
   * - Cells / area (um2)
     - 18,840 / 2,445
     - 18,886 / 2,451
   * - Nets routed, DRC
     - 18,926 of 18,926, 0
     - 18,975 of 18,975, 0
   * - Layout time
     - 227 s
     - 150 s

Both runs pass ``syn/check_layout.py``. The layout times were taken on a
loaded machine and say little. The worst setup path of the fifth run is in the
parity engine (``pair_reg[0]`` to ``pivot_shift_reg[1][3]``), and that of the
run before the change from ``rst`` to ``s_info_tready``. Neither passes the
start mark. The unit meets its port budgets. ``make unit-paths``, which adds
the two halves of each path between units, was not run again, because it
needs the layouts of all seven units in one build folder and only ``nyk_enc``
was laid out. The new input comes from a port of the top, and no signal
between units changed.

Equivalence
-----------

``make equivalence`` proves one routed unit (``nyk_out`` by default,
``EQUIV_UNIT`` for another) equivalent to its RTL, with the register files
compared at their pins. The routed netlists of all seven units passed, and
so did those of the fourth ``nyk_sync`` run, the fourth and fifth
``nyk_enc`` runs and ``nyk_buf`` with the spacing guard.

What is left out
----------------

* A top-level assembly of the seven unit layouts as blocks, with its own
  clock distribution and the wires between them. The whole top is laid out
  only flat, as a check.
* The full-size design (``LIFT`` = 256).
* DRC and LVS beyond the router's own check, IR drop, and power.
* The register files have one Liberty corner, which is used at ``BC`` as
  well, so paths into and out of them are timed with slow macros there.

Carrier-phase recovery
----------------------

Synthesis of the whole ``nyk_cpr`` gives 87,461 cells (``make synth-cpr``),
above the 40,000 cells that we lay out as one block, so its six units are
laid out one by one with ``make pnr-cpr``. The whole block has also been laid
out once (`Whole block`_). ``make pnr-cpr`` runs ``make pnr`` with
``PNR_UNITS`` set to the six units and ``PNR_LIST=rtl/nyk_cpr.f``, from the
same ``syn/config.mk`` and ``syn/nyk_fec.sdc`` as the codec, into
``build/pnr/UNIT``. The block holds two instances of ``nyk_cpr_bps``, one for
each polarization, which share one layout. There are no register files.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Registers after synthesis
   * - ``nyk_cpr_nco``
     - 4,434
     - 734
   * - ``nyk_cpr_bps``
     - 27,295
     - 6,110
   * - ``nyk_cpr_phase``
     - 677
     - 147
   * - ``nyk_cpr_rotate``
     - 18,465
     - 4,977
   * - ``nyk_cpr_frame``
     - 7,708
     - 1,996
   * - ``nyk_cpr_csr``
     - 2,749
     - 647

Results
~~~~~~~

Every unit passes ``syn/check_layout.py``. These are the figures of
``make pnr-cpr`` on the RTL with the rotator's rings and the split table
products. The four other units have the same netlists as on the RTL with the
frame tracker fix, and gave the same figures. Cells and area are counted as
for the codec.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Cells
     - Area (um2)
     - Core (um2)
     - Nets routed
     - DRC
     - Layout time
   * - ``nyk_cpr_nco``
     - +270.4
     - +57.0
     - +965.7
     - +9.6
     - 5,645
     - 757
     - 1,439
     - 6,451 of 6,451
     - 0
     - 133 s
   * - ``nyk_cpr_bps``
     - +245.9
     - +64.9
     - +790.4
     - +7.5
     - 36,242
     - 4,994
     - 9,301
     - 41,403 of 41,403
     - 0
     - 376 s
   * - ``nyk_cpr_phase``
     - +107.0
     - +55.8
     - +853.4
     - +10.8
     - 930
     - 121
     - 217
     - 1,065 of 1,065
     - 0
     - 61 s
   * - ``nyk_cpr_rotate``
     - +555.7
     - +59.6
     - +821.3
     - +7.0
     - 26,095
     - 3,467
     - 6,224
     - 27,038 of 27,038
     - 0
     - 161 s
   * - ``nyk_cpr_frame``
     - +450.1
     - +73.5
     - +894.9
     - +8.3
     - 11,344
     - 1,507
     - 2,612
     - 11,869 of 11,869
     - 0
     - 72 s
   * - ``nyk_cpr_csr``
     - +263.0
     - +50.2
     - +753.1
     - +9.2
     - 3,702
     - 465
     - 838
     - 3,829 of 3,829
     - 0
     - 67 s

The six layouts hold 83,958 cells and 11,310 um2, and the block with its
second ``nyk_cpr_bps`` 120,200 cells and 16,303 um2. Layout times are on
2 cores of a shared machine under a load of about 25. The whole
``make pnr-cpr`` took 20 minutes, synthesis of each unit included. The worst
setup slack is +107.0 ps at ``WC`` (``nyk_cpr_phase``) and the worst hold
slack +7.0 ps at ``BC`` (``nyk_cpr_rotate``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup path (WC)
     - Worst hold path (BC)
   * - ``nyk_cpr_nco``
     - ``sine_odd_table.value[1]`` to ``g_slot[2].product_is_reg[17]``
     - ``g_slot[2].product_ic_reg[9]`` to ``g_slot[2].symbol_reg[0]``
   * - ``nyk_cpr_bps``
     - ``g_step[1]`` ``behind_reg[19]`` to
       ``g_phase[7].u_metric.clipped_reg[3][1]``
     - ``g_phase[12].u_metric.beat_metric[5]`` to
       ``u_window.metric_line_reg[1][113]``
   * - ``nyk_cpr_phase``
     - ``frequency_reg[0]`` to ``frequency_reg[14]``
     - ``frequency_write_data[17]`` to ``frequency_reg[17]``
   * - ``nyk_cpr_rotate``
     - ``lookup_x_reg[1]`` to ``g_slot[0].low_xs_reg[12]``
     - ``delay_reg[70]`` to ``lookup_data_reg[70]``
   * - ``nyk_cpr_frame``
     - ``threshold[1]`` to ``u_track.position_reg[8]``
     - ``u_match.soft_history_reg[399]`` to itself
   * - ``nyk_cpr_csr``
     - ``increment_reg[0]`` to ``g_counter[0].event_counter.snapshot_value[25]``
     - ``g_counter[4].event_counter.snapshot_value[0]`` to itself

The first ``make pnr-cpr``, on the RTL before the frame tracker fix, gave the
same figures for the five other units, because their netlists did not
change. Its ``nyk_cpr_frame`` had 7,273 cells after synthesis and passed
with setup +535.2 / +918.9 ps and hold +61.5 / +7.5 ps (``WC`` / ``BC``),
10,018 cells, 1,378 um2 and 10,543 nets routed with no violation.

Rotator hold repair
~~~~~~~~~~~~~~~~~~~

In the release the rotator held its symbols in two shift lines with no
logic between their stages, ``delay_data_reg`` (22 stages of 72 bits, to the
phase estimate) and the lookahead's ``data_reg`` (31 stages of 64 bits, to
the frame tracker's fix). Every stage needed hold buffers at ``BC``, and the
repair after the clock tree stopped at its limit with hold failing at both
corners. ``syn/config.mk`` therefore gave the rotator a hook after the clock
tree (``POST_CTS_TCL``) that repaired hold again with room for one buffer a
cell.

The symbols of both lines now wait in rings written in place, as in
``nyk_sync``, and only their valids are shifted. The rotator then closes
hold within the flow's own limits, so the hook and its script were removed.
The rings do not make the unit smaller, though. A ring bit that is not
written holds its value through a multiplexer and an inverter, because the
kit's flops have no enable and only an inverted output, and that loop is
still shorter than the 50 ps of uncertainty and the hold time, so most ring
bits still take a hold buffer. The rings also add the read multiplexers.

.. list-table::
   :header-rows: 1

   * - ``nyk_cpr_rotate``
     - Shift lines, with the hook
     - Rings, without the hook
   * - Cells / registers after synthesis
     - 9,313 / 4,774
     - 18,465 / 4,977
   * - Hold end points failing after the clock tree
     - 4,377
     - 4,319
   * - Hold buffers after the clock tree
     - 2,127 (the limit), then 10,236 in the hook
     - 4,141 (the limit)
   * - Hold buffers after global routing
     - 34
     - 2,274
   * - Setup / hold at ``WC`` (ps)
     - +357.6 / +68.2
     - +555.7 / +59.6
   * - Setup / hold at ``BC`` (ps)
     - +801.7 / +8.7
     - +821.3 / +7.0
   * - Cells / area (um2)
     - 22,308 / 3,034
     - 26,095 / 3,467
   * - Core (um2), filled
     - 4,241, 72%
     - 6,224, 56%

The two columns also differ in the rotation, whose products are now split
over two stages, but that is a small part of the difference: the unit with
the rings and the release's rotation synthesizes to 17,972 cells. A run of
the rings with the hook still in place gave 26,082 cells and 3,465 um2,
with 2,111 buffers in the hook and 150 after global routing, setup at
``WC`` 6.5 ps lower and the other slacks within 0.5 ps.

Equivalence of the units
~~~~~~~~~~~~~~~~~~~~~~~~

``make equivalence EQUIV_UNIT=UNIT EQUIV_LIST=rtl/nyk_cpr.f`` proves a
routed unit of the block equal to its RTL, as for the codec. All six routed
netlists of the results above are equivalent (exit 0). The times are from a
machine under a load of about 25:

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - Time with synthesis
   * - ``nyk_cpr_nco``
     - equivalent
     - 19 s
   * - ``nyk_cpr_bps``
     - equivalent
     - 91 s
   * - ``nyk_cpr_phase``
     - equivalent
     - 5 s
   * - ``nyk_cpr_rotate``
     - equivalent
     - 36 s
   * - ``nyk_cpr_frame``
     - equivalent
     - 20 s
   * - ``nyk_cpr_csr``
     - equivalent
     - 7 s

The routed netlists of the release's units were equivalent as well. The RTL of
``nyk_cpr_frame`` before the fix left x values in ``u_track.word`` and
``u_track.word_ok``, where the netlist was allowed any value, as for the
codec's units with open values. After the fix no unit leaves a value open. A copy of the routed
``nyk_cpr_phase`` with one ``AND2`` made an ``OR2`` is found not equivalent
(exit 1).

Whole block
~~~~~~~~~~~

``make pnr PNR_UNITS=nyk_cpr PNR_LIST=rtl/nyk_cpr.f PNR_CORES=6
PNR_TIME_LIMIT=4500`` lays out the whole block from the same settings and
constraints as its units, with a utilization of 45% and a hold repair
margin of 10 ps. Synthesis keeps the six units as modules of their own, as
``make synth-cpr`` does, and the flow flattens them into one block with one
clock tree, so every path between the units is timed in the layout. The
first run passed:

.. list-table::
   :header-rows: 1

   * - ``nyk_cpr``
     - Result
   * - Cells / registers after synthesis
     - 87,461 / 20,729
   * - Hold end points failing after the clock tree
     - 14,415
   * - Hold buffers after the clock tree
     - 18,818 (the limit)
   * - Hold buffers after global routing
     - 6,814
   * - Setup / hold at ``WC`` (ps)
     - +77.3 / +71.7
   * - Setup / hold at ``BC`` (ps)
     - +765.3 / +7.7
   * - Cells / area (um2)
     - 116,517 / 16,093
   * - Core (um2)
     - 29,916
   * - Nets routed, DRC
     - 129,034 of 129,034, 0
   * - Layout time
     - 574 s, on 6 cores under a load of about 25
   * - ``syn/check_layout.py``
     - pass

The worst setup path at ``WC`` is the frequency loop of ``nyk_cpr_phase``
(``frequency_reg[1]`` to ``frequency_reg[20]``), the same path that limits
the synthesis estimate. The worst hold path at ``BC`` is a stage of the
valid line of ``nyk_cpr_bps`` X (``valid_line_reg[2]`` to
``valid_line_reg[3]``). The whole block takes fewer cells and less area than
its unit layouts together (120,200 cells, 16,303 um2).

Not run for the block
~~~~~~~~~~~~~~~~~~~~~

* The paths between the units from the unit layouts.
  ``syn/check_unit_paths.py`` follows the nets of ``rtl/nyk_fec.v`` only, so
  ``make unit-paths`` does not cover the block, and each unit layout is
  timed against the port budgets alone. The paths between the units are
  timed only in the layout of the whole block.
* Equivalence of the whole block's layout with the RTL.
