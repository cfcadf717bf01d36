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
     - 14,512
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
``nyk_dec`` it inserted some 24,000 buffers, and in ``nyk_sync`` and
``nyk_buf`` it stopped at its limit of buffers (a fifth of the cells) with a
few paths short by less than 1 ps.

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

These are the figures of the last ``make pnr``. Cells exclude fill and tap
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
     - +728.7
     - +60.3
     - +835.6
     - +8.6
     - 16,102
     - 2,071
     - 3,635
     - 16,186 of 16,186
     - 0
     - 39 s
     - pass
   * - ``nyk_sync``
     - +293.9
     - +39.3
     - +958.7
     - -0.1
     - 22,582
     - 3,045
     - 5,205
     - 23,443 of 23,443
     - 0
     - 49 s
     - hold missed at ``BC``
   * - ``nyk_buf``
     - +353.5
     - +42.0
     - +723.0
     - -0.3
     - 47,596
     - 10,616
     - 29,627
     - 50,892 of 50,892
     - 0
     - 102 s
     - hold missed at ``BC``
   * - ``nyk_dec``
     - +215.8
     - +51.0
     - +622.3
     - +7.4
     - 120,279
     - 22,074
     - 42,730
     - 125,600 of 125,600
     - 0
     - 152 s
     - pass
   * - ``nyk_est``
     - +124.3
     - +68.1
     - +821.9
     - +8.9
     - 20,472
     - 2,669
     - 5,127
     - 22,255 of 22,255
     - 0
     - 42 s
     - pass
   * - ``nyk_out``
     - +861.5
     - +44.3
     - +905.0
     - +10.0
     - 5,564
     - 674
     - 1,112
     - 5,843 of 5,843
     - 0
     - 27 s
     - pass
   * - ``nyk_csr``
     - +226.7
     - +63.7
     - +777.4
     - +8.4
     - 7,988
     - 997
     - 1,733
     - 8,147 of 8,147
     - 0
     - 31 s
     - pass

Layout times are on 3 cores, with synthesis (under a minute a unit) before
them. The whole ``make pnr`` takes about 10 minutes.

Failing paths
-------------

Both misses are hold at ``BC``, where the hold repair ran out of buffers:

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Slack (ps)
   * - ``nyk_sync``
     - ``pending_llr_reg[33]``
     - ``col_llr[33]``
     - -0.1
   * - ``nyk_buf``
     - input ``dec_wr_word_a[6]``
     - ``g_frame[2].u_frame.u_post_a`` register file, ``waddr_in[1]``
     - -0.3

Runs
----

Each unit was laid out twice. The first run had the port delays counted from
the ideal clock edge, hold repaired with no margin and ``nyk_buf`` at 45%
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

Equivalence
-----------

``make equivalence`` proves one routed unit (``nyk_out`` by default,
``EQUIV_UNIT`` for another) equivalent to its RTL, with the register files
compared at their pins. The routed netlists of all seven units passed.

What is left out
----------------

* The top-level assembly of the units and the timing of paths between them.
* The full-size design (``LIFT`` = 256).
* DRC and LVS beyond the router's own check, IR drop, and power.
* The register files have one Liberty corner, which is used at ``BC`` as
  well, so paths into and out of them are timed with slow macros there.
