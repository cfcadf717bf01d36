# Nanyuki-FEC build, lint and test entry points.

BUILDS     := z256 z32
TOP        := nyk_fec
BUILD_DIR  := build
JOBS       ?= $(shell nproc 2>/dev/null || echo 2)
PYTHON     ?= python3

# Carrier-phase recovery
CPR_TOP    := nyk_cpr
CPR_LIST   ?= rtl/nyk_cpr.f

# Distribution matcher, in the product size and at LIFT = 32
DM_TOP     := nyk_dm
DM_LIST    ?= rtl/nyk_dm.f
DM_LIST_Z32 ?= rtl/nyk_dm_z32.f
DM_BUILDS  := $(DM_LIST) $(DM_LIST_Z32)

# Tool-specific commands (synthesis, its lint, the second simulator)
include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang test coverage elab model accuracy accuracy-est-frames accuracy-dm accuracy-cpr-search accuracy-cpr-freq synth synth-cpr synth-dm pnr pnr-cpr unit-paths top-paths equivalence gatelevel gatelevel-cpr mutants formal clean

all: lint elab test

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "verilator -Wall $$build"; \
	  verilator --lint-only -Wall --top-module $(TOP) -f rtl/nyk_fec_$$build.f || exit 1; \
	done

lint-slang:
	@mkdir -p $(BUILD_DIR)
	@for build in $(BUILDS); do \
	  echo "slang $$build"; \
	  slang --top $(TOP) -Wextra --error-limit=50 -f rtl/nyk_fec_$$build.f > $(BUILD_DIR)/slang_$$build.log 2>&1; \
	  status=$$?; cat $(BUILD_DIR)/slang_$$build.log; \
	  [ $$status -eq 0 ] && grep -q " 0 warnings" $(BUILD_DIR)/slang_$$build.log || exit 1; \
	done

.PHONY: lint-cpr-verilator lint-cpr-slang elab-cpr

lint: lint-cpr-verilator lint-cpr-slang

lint-cpr-verilator:
	@echo "verilator -Wall $(CPR_TOP)"
	@verilator --lint-only -Wall --top-module $(CPR_TOP) -f $(CPR_LIST)

lint-cpr-slang:
	@mkdir -p $(BUILD_DIR)
	@echo "slang $(CPR_TOP)"
	@slang --top $(CPR_TOP) -Wextra --error-limit=50 -f $(CPR_LIST) > $(BUILD_DIR)/slang_cpr.log 2>&1; \
	  status=$$?; cat $(BUILD_DIR)/slang_cpr.log; \
	  [ $$status -eq 0 ] && grep -q " 0 warnings" $(BUILD_DIR)/slang_cpr.log

# The distribution matcher in both sizes
.PHONY: lint-dm-verilator lint-dm-slang elab-dm test-dm

lint: lint-dm-verilator lint-dm-slang

lint-dm-verilator:
	@for list in $(DM_BUILDS); do \
	  echo "verilator -Wall $(DM_TOP) $$list"; \
	  verilator --lint-only -Wall --top-module $(DM_TOP) -f $$list || exit 1; \
	done

lint-dm-slang:
	@mkdir -p $(BUILD_DIR)
	@for list in $(DM_BUILDS); do \
	  echo "slang $(DM_TOP) $$list"; \
	  slang --top $(DM_TOP) -Wextra --error-limit=50 -f $$list > $(BUILD_DIR)/slang_dm.log 2>&1; \
	  status=$$?; cat $(BUILD_DIR)/slang_dm.log; \
	  [ $$status -eq 0 ] && grep -q " 0 warnings" $(BUILD_DIR)/slang_dm.log || exit 1; \
	done

# TESTS
# With COVERAGE_DATA set, the Verilator benches are built with line and branch
# coverage and write their data there, so that one run serves both targets.
COVERAGE_DATA ?=

test:
	$(PYTHON) dv/run_tests.py -j $(JOBS) $(if $(COVERAGE_DATA),--coverage $(COVERAGE_DATA) --all)

# Distribution matcher suite alone and chained with the codec
test-dm:
	$(PYTHON) dv/run_tests.py -j $(JOBS) -k dm_

# LINE AND BRANCH COVERAGE OF THE RTL
coverage:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --coverage $(BUILD_DIR)/coverage/data
	$(PYTHON) dv/scripts/coverage_report.py --data $(BUILD_DIR)/coverage/data

coverage-report:
	$(PYTHON) dv/scripts/coverage_report.py --data $(or $(COVERAGE_DATA),$(BUILD_DIR)/coverage/data)

# ELABORATION CHECK BY SYNTHESIS
elab:
	@for build in $(BUILDS); do \
	  echo "elab $$build"; \
	  $(call ELAB_CMD,$(TOP),rtl/nyk_fec_$$build.f) || exit 1; \
	done

elab: elab-cpr

elab-cpr:
	@echo "elab $(CPR_TOP)"
	@$(call ELAB_CMD,$(CPR_TOP),$(CPR_LIST))

elab: elab-dm

elab-dm:
	@for list in $(DM_BUILDS); do \
	  echo "elab $(DM_TOP) $$list"; \
	  $(call ELAB_CMD,$(DM_TOP),$$list) || exit 1; \
	done

# MODELS OUTSIDE CI
model:
	bash model/run_murphi.sh

accuracy:
	$(PYTHON) model/accuracy.py
	$(PYTHON) model/est_accuracy.py
	for w in 28 37 46; do for e in 8 0; do \
	  $(PYTHON) model/est_accuracy.py --shaped $$w --rate $$e --frames 100 || exit 1; done; done
	$(PYTHON) model/cpr_accuracy.py
	$(MAKE) accuracy-dm

accuracy-est-frames:
	mkdir -p $(BUILD_DIR)
	$(PYTHON) model/est_frames.py --jobs 3 --output $(BUILD_DIR)/est_frames.txt

accuracy-dm:
	mkdir -p $(BUILD_DIR)
	$(PYTHON) model/dm_accuracy.py --output $(BUILD_DIR)/dm_accuracy.txt

accuracy-cpr-search:
	$(PYTHON) model/cpr_search.py

accuracy-cpr-freq:
	mkdir -p $(BUILD_DIR)
	$(PYTHON) dv/cpr/freq_capture.py --jobs $(JOBS) --build-dir $(BUILD_DIR)/cpr_freq_capture \
	  --output $(BUILD_DIR)/cpr_freq_capture.txt

synth:
	$(call SYNTH_CMD,$(TOP),rtl/nyk_fec_z256.f,$(BUILD_DIR)/synth)

synth-cpr:
	$(call SYNTH_CPR_CMD,nyk_cpr,rtl/nyk_cpr.f,$(BUILD_DIR)/synth_cpr)

synth-dm:
	$(call SYNTH_DM_CMD,$(DM_TOP),$(DM_LIST),$(BUILD_DIR)/synth_dm)

# PLACE AND ROUTE AT LIFT = 32, UNIT BY UNIT
PNR_UNITS ?= nyk_enc nyk_sync nyk_buf nyk_dec nyk_est nyk_out nyk_csr
PNR_LIST  ?= rtl/nyk_fec_z32.f

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(call PNR_CMD,$$unit,$(PNR_LIST),$(BUILD_DIR)/pnr/$$unit) || status=1; \
	  $(PYTHON) syn/check_layout.py $(BUILD_DIR)/pnr/$$unit $$unit || status=1; \
	done; \
	exit $$status

# The carrier-phase recovery, unit by unit from its own file list
CPR_UNITS := nyk_cpr_nco nyk_cpr_bps nyk_cpr_phase nyk_cpr_rotate nyk_cpr_frame nyk_cpr_csr

pnr-cpr:
	$(MAKE) pnr PNR_UNITS="$(CPR_UNITS)" PNR_LIST=$(CPR_LIST)

# PATHS BETWEEN UNITS
# From the layouts of the seven units, or from a layout of the whole top
# (make pnr PNR_UNITS=nyk_fec)
unit-paths:
	$(PYTHON) syn/check_unit_paths.py $(BUILD_DIR)/pnr

top-paths:
	$(PYTHON) syn/check_unit_paths.py $(BUILD_DIR)/pnr --whole-top $(TOP)

# EQUIVALENCE OF ONE ROUTED UNIT WITH ITS RTL
EQUIV_UNIT ?= nyk_out
EQUIV_LIST ?= rtl/nyk_fec_z32.f

equivalence:
	$(call EQUIV_CMD,$(EQUIV_UNIT),$(EQUIV_LIST),$(BUILD_DIR)/pnr/$(EQUIV_UNIT),$(BUILD_DIR)/equivalence/$(EQUIV_UNIT))

# GATE-LEVEL RUNS OF THE WHOLE TOP AT LIFT = 32
GATE_CASES ?= top_smoke_loopback top_reset

gatelevel:
	$(call GATELEVEL_CMD,$(TOP),rtl/nyk_fec_z32.f,$(BUILD_DIR)/gatelevel,$(GATE_CASES))

# GATE-LEVEL RUN OF THE CARRIER-PHASE RECOVERY
CPR_GATE_CASES ?= cpr_smoke

gatelevel-cpr:
	$(call GATELEVEL_CMD,$(CPR_TOP),$(CPR_LIST),$(BUILD_DIR)/gatelevel_cpr,$(CPR_GATE_CASES))

mutants:
	$(PYTHON) dv/mutants/run_mutants.py -j $(JOBS)

# FORMAL PROOFS
PROOFS ?= $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_DIR ?= $(BUILD_DIR)/formal

# One proof at a time by default, the longest first. Several at once beside
# the test suite starved the longer proofs of their time limits.
FORMAL_JOBS ?= 1
FORMAL_FIRST := check_flag

formal:
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) -k $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(filter $(FORMAL_FIRST),$(PROOFS)) $(filter-out $(FORMAL_FIRST),$(PROOFS)))); \
	  status=$$?; cat $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(PROOFS))) 2>/dev/null; \
	  for proof in $(PROOFS); do [ -f $(FORMAL_DIR)/$$proof.result ] || { echo "$$proof FAIL (no result)"; status=1; }; done; \
	  exit $$status

# One proof; the result line is written whatever the outcome, and the target
# fails with the proof
$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@rm -f $@; start=$$(date +%s); \
	  if (cd formal && sby -f -d ../$(FORMAL_DIR)/$* $*.sby) > $(FORMAL_DIR)/$*.log 2>&1; \
	  then result=PASS; else result=FAIL; fi; \
	  echo "$* $$result ($$(( $$(date +%s) - start )) s)" > $@; \
	  [ $$result = PASS ]

.PHONY: FORCE coverage-report
FORCE:

clean:
	rm -rf $(BUILD_DIR)
