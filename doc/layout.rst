Layout
======

We place and route the reduced-size design (``LIFT`` = 32,
``rtl/nyk_fec_z32.f``) on ASAP7 at 600 MHz with ``make pnr``. Synthesis of
the whole top at that size gives 163,353 cells, 94 of them register files,
which is far above the 40,000 cells that we lay out as one block. Each of the
seven units of the top is therefore laid out as a block of its own, from the
same settings and constraints:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Register files
   * - ``nyk_enc``
     - 11,143
     - 0
   * - ``nyk_sync``
     - 18,789
     - 0
   * - ``nyk_buf``
     - 27,049
     - 48
   * - ``nyk_dec``
     - 85,049
     - 46
   * - ``nyk_est``
     - 16,378
     - 0
   * - ``nyk_out``
     - 3,480
     - 0
   * - ``nyk_csr``
     - 5,526
     - 0

The units are not yet assembled into a top-level layout, so the paths
between units are timed only through the port budgets below.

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
``nyk_sync`` and ``nyk_buf`` is a later run than for the others.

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
     - +783.3
     - +48.6
     - +866.2
     - +9.2
     - 18,481
     - 2,385
     - 4,287
     - 18,566 of 18,566
     - 0
     - 45 s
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

Layout times are on 3 cores, with synthesis (under a minute a unit) before
them. The whole ``make pnr`` takes about 10 minutes.

Runs
----

Each unit was laid out twice while the settings were tuned, and once more
with the same settings on the final RTL, which is the run above for every
unit but ``nyk_sync`` and ``nyk_buf``. The first run had the port delays counted from the
ideal clock edge, hold repaired with no margin and ``nyk_buf`` at 45%
utilization:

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

Equivalence
-----------

``make equivalence`` proves one routed unit (``nyk_out`` by default,
``EQUIV_UNIT`` for another) equivalent to its RTL, with the register files
compared at their pins. The routed netlists of all seven units passed, and
so did that of the fourth ``nyk_sync`` run and that of ``nyk_buf`` with the
spacing guard.

What is left out
----------------

* The top-level assembly of the units and the timing of paths between them.
* The full-size design (``LIFT`` = 256).
* DRC and LVS beyond the router's own check, IR drop, and power.
* The register files have one Liberty corner, which is used at ``BC`` as
  well, so paths into and out of them are timed with slow macros there.
