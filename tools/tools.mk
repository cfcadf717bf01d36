# Commands of the team's synthesis, lint and simulation tools.

GATESYN ?= gatesyn
POPPY   ?= poppy

# $(1) top module, $(2) file list. Warnings must be waived in elab_waivers.txt.
ELAB_CMD = GATESYN=$(GATESYN) bash tools/elab.sh $(1) $(2)

# Units kept as modules of their own
SYNTH_UNITS = nyk_enc nyk_sync nyk_buf nyk_dec nyk_est nyk_out nyk_csr

# $(1) top module, $(2) file list, $(3) output folder
SYNTH_CMD = bash tools/synth.sh $(1) $(2) $(3) $(SYNTH_UNITS)

# The carrier-phase recovery's units, kept as modules of their own
CPR_SYNTH_UNITS = nyk_cpr_nco nyk_cpr_bps nyk_cpr_phase nyk_cpr_rotate nyk_cpr_frame nyk_cpr_csr
SYNTH_CPR_CMD = bash tools/synth.sh $(1) $(2) $(3) $(CPR_SYNTH_UNITS)

# $(1) top module, $(2) file lists and sources, $(3) seed
POPPY_SIM = $(POPPY) sim $(2) --top $(1) --seed $(3)

# Top-level testbench in the second simulator, compiled and run in one step.
# $(1) scenario name, $(2) start state of the design (x, random or random:SEED)
TOP_SIM ?= tools/sim_top.sh
TOP_SECOND_CMD = POPPY=$(POPPY) NYK_SECOND_SIM=$(TOP_SIM) $(PYTHON) dv/scripts/run_top.py --simulator second --start $(2) $(1)

# $(1) top module, $(2) file list, $(3) output folder: synthesis, then the
# OpenROAD flow scripts on laypnr with syn/config.mk. A top that holds the
# units keeps them, those of the carrier-phase recovery when the file list is
# its own.
PNR_KEEP = $(if $(findstring nyk_cpr,$(2)),$(CPR_SYNTH_UNITS),$(SYNTH_UNITS))
PNR_CMD = bash tools/pnr.sh $(1) $(2) $(3) $(PNR_KEEP)

# $(1) unit, $(2) file list, $(3) its layout folder, $(4) output folder
EQUIV_CMD = bash tools/eqcheck.sh $(1) $(2) $(3) $(4)

# $(1) top module, $(2) file list, $(3) output folder, $(4) top-level cases:
# synthesis, then each case on the netlist in Verilator and, from unknown
# values, in the second simulator
GATELEVEL_CMD = GATESYN=$(GATESYN) POPPY=$(POPPY) PYTHON=$(PYTHON) bash tools/gatelevel.sh $(1) $(2) $(3) "$(4)" $(PNR_KEEP)

# The distribution matcher's units, kept as modules of their own
DM_SYNTH_UNITS = nyk_dm_in nyk_dm_match nyk_dm_frame nyk_dm_deframe nyk_dm_dematch nyk_dm_out nyk_dm_csr
SYNTH_DM_CMD = bash tools/synth.sh $(1) $(2) $(3) $(DM_SYNTH_UNITS)
