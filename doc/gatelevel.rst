Gate-level simulation
=====================

We run the synthesized netlist of the whole top at ``LIFT`` = 32 through
top-level cases of the testbench, with the same trace checks as the RTL runs.
``make gatelevel`` synthesizes ``rtl/nyk_fec_z32.f`` with the script of
``make synth`` into ``build/gatelevel/synth`` and runs each case of
``GATE_CASES`` (by default ``top_smoke_loopback`` and ``top_reset``) on the
netlist in the second simulator, with every register and memory of the
design unknown at the start. The target is outside CI.

Set-up
------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Netlist
     - ``build/gatelevel/synth/nyk_fec.v``: 170,966 cells, 38,364 of them
       registers, 35,054 um2, with the seven units kept as modules of their
       own
   * - Register files
     - 74 of 32 x 46 and 20 of 64 x 64, simulated by
       ``syn/regfile_models_asap7.v`` (``syn/macros.rst``)
   * - Standard cells
     - the kit's RVT Verilog models under
       ``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read in place, zero
       delay with the specify blocks off
   * - Simulator
     - the second simulator, four-state, from unknown values
       (``--start x``)
   * - Testbench
     - ``dv/tb`` with ``NYK_TB_NETLIST`` and ``NYK_TB_UNKNOWN_START``
       defined, without the bound checkers (``--no-checkers``)

The bound checkers are left out because they read signals inside the RTL
units that synthesis renames or removes. The buffer probe that writes
``decode.trc`` binds to ports of ``nyk_buf``, which the netlist keeps, so
the checks of frame closes, decode entries and decode slack still run.
``NYK_TB_NETLIST`` drops the ``LIFT`` parameter from the design instance,
because the netlist has its size built in.

With ``NYK_TB_UNKNOWN_START`` the testbench asserts that the valids, readies
and ``irq`` are known from the second cycle of reset, and that these,
``m_info_tlast`` and ``m_info_tuser`` are known in every cycle after reset.
The AXI4-Lite responses and the output data are checked whenever their valid
is high.

Results
-------

These are the figures of the netlist of the release. Both default cases pass
on it, with every trace check and with every control output known after
reset. The whole target took about 90 seconds on a loaded machine: 53 for
the synthesis on 2 threads, and 18 and 19 for the two cases, compilation
included.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
     - Result
     - Run time (s)
   * - ``top_smoke_loopback``
     - 16,000
     - pass, 23 frames delivered, 15 counters checked
     - 7
   * - ``top_reset``
     - 21,000
     - pass, 26 frames delivered, a reset of 5 cycles in traffic
     - 10

We also ran every other top-level case at ``LIFT`` = 32 on the same netlist
in the same way (``GATE_CASES``), 39 cases in all, among them the reset,
firmware, loop and release cases. All of them pass. Each case was also run
on the RTL in the same simulator from the same start, without the bound
checkers, and every one of the 13 trace files of every case is identical
between the netlist and the RTL. That comparison was made by hand with
``cmp`` and is not part of the target. The cases at ``LIFT`` = 256 do not
apply to this netlist.

To check that the runs can fail, we changed two copies of the netlist by
hand and ran ``top_smoke_loopback`` on each. Both failed from the first cycle.

.. list-table::
   :header-rows: 1

   * - Change
     - Failure
   * - One ``AND2`` cell of ``nyk_out`` made an ``OR2``
     - a valid output high in reset, unknown values on an output data bus
   * - The ``bvalid`` register of ``nyk_csr`` made to hold its value, as a
       register without reset would
     - ``s_axil_bvalid`` unknown after reset

Start mark
----------

We ran ``make gatelevel`` again on the RTL with the start mark
``s_info_tuser``, with the top-level testbench that drives it. The netlist
has 174,206 cells, 39,148 of them registers, and 35,552 um2. It is larger
than the netlist of the release above, because the shaped line order came in
between. Both default cases pass on it with every trace check and every
control output known after reset. In both the testbench holds
``s_info_tuser`` low, so they run the framing by tlast alone. On a machine
under a load of about 18, the synthesis took 193 s and the two cases 49 s and
65 s.

To run the start mark itself on the netlist, we ran the same target with
three more cases in ``GATE_CASES`` and a build folder of its own. All three
pass with every trace check:

.. list-table::
   :header-rows: 1

   * - Case
     - Start mark
     - Run time (s)
   * - ``top_start_mark_restart``
     - six source restarts in mid-frame, each on a marked beat, with the
       idle level high
     - 84
   * - ``top_start_mark_random``
     - random marks and restarts in a random case, missing tlast
     - 144
   * - ``top_framing``
     - low, early and missing tlast
     - 54

The other top-level cases were not run on this netlist, and no trace was
compared with the RTL's.

Limits
------

* The cells run without delays, so these runs say nothing about timing. The
  timing is in ``doc/timing.rst`` and ``doc/layout.rst``.
* The register-file models follow the assumptions of ``syn/macros.rst``,
  chiefly that a read port holds its output while idle. The runs cannot show
  that the real macros do.
* No run starts from random two-state values. Verilator had not built the
  netlist with the testbench after 35 minutes, and the second simulator's
  random start, a trial mode there, did not finish ``top_smoke_loopback``
  on the netlist within the 600 s limit of ``run_top.py``.
* The bound checkers do not run on the netlist, so their properties are
  covered only by the trace checks at the ports and by the RTL runs.

Carrier-phase recovery
----------------------

``make gatelevel-cpr`` runs the synthesized netlist of ``nyk_cpr`` through
the block's own top-level testbench (``dv/cpr/tb``). It synthesizes
``rtl/nyk_cpr.f`` with the script of ``make synth-cpr`` into
``build/gatelevel_cpr/synth`` and runs each case of ``CPR_GATE_CASES``
(``cpr_smoke`` by default) through ``dv/cpr/run_cpr.py --simulator second
--start x --no-checkers`` on the netlist, the kit's cell models without
delays and the testbench. Every run is compared with the model by
``dv/scripts/cpr_check.py`` and checked against the case's targets, as on
the RTL. The netlist of the RTL with the rotator's rings and the split table
products has 87,461 cells, 20,729 of them registers, and 13,529 um2, with
the six units kept.

With ``NYK_TB_UNKNOWN_START`` the block's testbench skips the first edge of
reset, because every register is unknown before it. From the second edge on
it asserts that the readies, the valids and ``irq`` are low in reset, that
``m_sym_valid``, ``m_sym_user``, ``m_sym_data``, the readies, ``bvalid``,
``rvalid`` and ``irq`` are known in every cycle after reset, and that the
AXI4-Lite responses are known whenever their valid is high. The bound
checkers are left out, for the reason given for the codec.

Results
~~~~~~~

``cpr_smoke`` passes on the netlist with every control output known after
reset:

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
     - Result
     - Run time (s)
   * - ``cpr_smoke``
     - 6,000
     - pass, 5,926 valid beats, 42 reads and 2 writes compared with the model
       with no mismatch, acquired from frame 1, no slip
     - 7

All 23 cases of the block alone (``CPR_GATE_CASES``) pass on that netlist,
each compared with the model with no mismatch, in 4 minutes on a machine
under a load of about 25 (33 s of synthesis, 5 to 28 s a case).

On the netlist of the RTL with the frame tracker fix (78,186 cells), the
target took 49 s on a loaded machine, 42 of them for the synthesis on
2 threads, and all 23 cases passed as well, ``cpr_regs_traffic`` and
``cpr_zero_sat`` included, which fail on the RTL before the fix. There every
trace file of every case was identical to that of the RTL in the same
simulator from unknown values, where all 23 pass with the bound checkers.
That comparison was made by hand with ``cmp`` and was not repeated on the
present netlist.

On the RTL before the fix the traces of the netlist and of the RTL were
identical in the second simulator as well. Against the Verilator runs,
``cpr_random_203`` and ``cpr_regs_traffic`` differed: the testbench places
some firmware accesses one cycle apart in the two simulators, and with them
the cycle at which ``irq`` rises. The model comparison gave the same result
on both runs of each case, so this is a difference of the testbench between
the simulators and not of the design.

Three copies of the netlist were changed by hand, and ``cpr_smoke`` failed
on each:

.. list-table::
   :header-rows: 1

   * - Change
     - Failure
   * - The ``bvalid`` register of ``nyk_cpr_csr`` made to hold its value,
       as a register without reset would
     - ``s_axil_bvalid`` unknown from the first cycle after reset
   * - The ``AND2`` cell that drives ``m_sym_data[1]`` made an ``OR2``
     - an invalid beat carries data from the first cycle after reset
   * - An ``AND2`` cell in the derotation of ``nyk_cpr_nco`` made an ``OR2``
     - 1,669 output beats differ from the model, while the testbench's own
       checks and the targets pass

Limits
~~~~~~

* The four system cases, which run the block beside the codec, were not run
  on the netlist.
* No run starts from random two-state values.
* The limits given for the codec apply to the block as well.
