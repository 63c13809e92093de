# ============================================================================
# Makefile : lint, elaboration, tests, models, proofs and synthesis
# ============================================================================

SHELL      := /bin/bash
AGL_ROOT   := $(CURDIR)
export AGL_ROOT
export TMPDIR ?= /tmp

FILELIST   := rtl/agl_iocb.f
TOP        := agl_iocb
BUILD      := build
PYTHON     ?= python3

# Parallel test and compile jobs, one per core unless given
JOBS       ?= $(shell nproc)

# Shipped builds: default, without merge engine, without relaxed ordering
BUILDS     := default no_merge no_relaxed
PARAMS_default    :=
PARAMS_no_merge   := MERGE_EN=0
PARAMS_no_relaxed := RELAXED_EN=0

# IOMMU builds: full size and the reduced size of most of its tests
IOMMU_FILELIST := rtl/agl_iommu.f
IOMMU_TOP      := agl_iommu
IOMMU_BUILDS   := iommu iommu_small
PARAMS_iommu       :=
PARAMS_iommu_small := TXQ_DEPTH=4 TLB_ENTRIES=8 WALKS=2 CTX_ENTRIES=2 S1W_ENTRIES=2 \
                      S2_ENTRIES=4 LOCAL_RSP=2 OUTSTANDING=8 FAULT_DEPTH=4 CONTAIN_ENTRIES=2

# File list, top and waivers of a build
is_iommu    = $(filter $(1),$(IOMMU_BUILDS))
filelist_of = $(if $(call is_iommu,$(1)),$(IOMMU_FILELIST),$(FILELIST))
top_of      = $(if $(call is_iommu,$(1)),$(IOMMU_TOP),$(TOP))
waivers_of  = $(if $(call is_iommu,$(1)),rtl/agl_iommu.vlt,rtl/agl_iocb.vlt)

vl_params   = $(foreach p,$(PARAMS_$(1)),-G$(p))
sl_params   = $(foreach p,$(PARAMS_$(1)),-G $(p))

.PHONY: all lint elab test coverage regress model model-faulty formal age-area synth synth-iommu synth-reduced mutants clean

all: lint elab test coverage formal mutants

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-,$(BUILDS) $(IOMMU_BUILDS))
	@echo "lint: all builds clean"

lint-%:
	@echo "== verilator -Wall ($*)"
	@verilator --lint-only -Wall $(call waivers_of,$*) -f $(call filelist_of,$*) \
	  --top-module $(call top_of,$*) $(call vl_params,$*)
	@echo "== slang ($*)"
	@slang --quiet -f $(call filelist_of,$*) --top $(call top_of,$*) $(call sl_params,$*)

# ============================================================================
# Elaboration checks
# ============================================================================

elab: $(addprefix elab-,$(BUILDS) $(IOMMU_BUILDS))
	@echo "elab: all builds clean"

# The slang front end ties an undriven net to x, so a module-level connection
# to an x constant in the written netlist marks an undriven net
elab-%:
	@mkdir -p $(BUILD)/elab/$*
	@echo "== yosys ($*)"
	@cd $(BUILD)/elab/$* && yosys -q -l yosys.log \
	  -p "read_slang -f $(AGL_ROOT)/$(call filelist_of,$*) --top $(call top_of,$*) --unroll-limit=1000000 $(call sl_params,$*); hierarchy -check -top $(call top_of,$*); script $(AGL_ROOT)/syn/elab_check.ys"
	@if grep -E "^  connect .* [0-9]+'x+$$" $(BUILD)/elab/$*/elab.il; then \
	  echo "elab: undriven nets in $*"; exit 1; fi
	@rm -f $(BUILD)/elab/$*/elab.il

# ============================================================================
# Tests
# ============================================================================

# Every build carries line and cover-point coverage, so the test run also
# writes the data that the coverage target merges. The builds are compiled
# first, in parallel, so that no two test workers wait on one build.
COV_RUNS := $(BUILD)/dv/*-cov/runs $(BUILD)/unit/*-cov/runs

test:
	rm -rf $(COV_RUNS) $(BUILD)/dv/perf $(BUILD)/iommu/perf $(BUILD)/coverage
	AGL_COVERAGE=1 $(PYTHON) dv/build_all.py --jobs $(JOBS)
	@AGL_COVERAGE=1 $(PYTHON) -m pytest -q -p no:cacheprovider -n $(JOBS) --dist loadgroup dv; \
	  status=$$?; cat $(BUILD)/dv/perf/*.txt $(BUILD)/iommu/perf/*.txt 2>/dev/null; exit $$status

# ============================================================================
# Coverage
# ============================================================================
# Merges the data of the last test run; run alone, it runs the tests first

coverage: test
	$(PYTHON) dv/coverage/report.py $(BUILD)/coverage $(COV_RUNS)

# Random top-level tests on 50 seeds per reduced-size build (outside CI)
REGRESS_JOBS ?= 3

regress:
	$(PYTHON) dv/tests/regress.py
	@mkdir -p $(BUILD)
	set -o pipefail; $(PYTHON) -m pytest -q -rf -n $(REGRESS_JOBS) dv/tests/regress.py 2>&1 | tee $(BUILD)/regress.log

# ============================================================================
# Protocol models, proofs, synthesis
# ============================================================================

model:
	bash dv/protocol/run_models.sh $(BUILD)/model

# Deliberate test bugs in copies of the protocol models, each of which must fail
model-faulty:
	bash dv/protocol/run_faulty.sh $(BUILD)/model_faulty

# Every task must end PASS, so an undecided or timed-out proof fails
formal:
	rm -rf $(BUILD)/formal
	bash dv/formal/run_formal.sh $(CURDIR)/$(BUILD)/formal
	@set -e; found=0; for status in $$(find $(BUILD)/formal -mindepth 2 -maxdepth 2 -name status | sort); do \
	  found=1; echo "$$(dirname $$status): $$(cat $$status)"; \
	  grep -q "^PASS" $$status || { echo "formal: $$(dirname $$status) did not pass"; exit 1; }; \
	done; [ $$found = 1 ] || { echo "formal: no proof status found"; exit 1; }

# Generic Yosys mapping of the full-size age matrix alone, for its cell count
age-area:
	@mkdir -p $(BUILD)/age
	cd $(BUILD)/age && yosys -q -l yosys.log -p "read_slang -I $(AGL_ROOT)/rtl/include $(AGL_ROOT)/rtl/order/agl_age_matrix.sv --top agl_age_matrix -G ENTRIES=128; synth -top agl_age_matrix -flatten -noabc; tee -o stat.txt stat"
	@sed -n '/cells$$/,/^$$/p' $(BUILD)/age/stat.txt

# The full size is mapped with the flow's area script, because its speed
# script spent over half an hour on the first four units alone
synth:
	bash syn/synth.sh ABC_AREA=1

# The full-size IOMMU, mapped with the speed script
synth-iommu:
	AGL_BLOCK=agl_iommu AGL_SYN_WORK=$(CURDIR)/$(BUILD)/syn_iommu bash syn/synth.sh

# Reduced sizes, for a timing figure while the full size is too slow to map
SYNTH_REDUCED := WR_TRACKERS 32 RD_TRACKERS 32 LINE_RECORDS 64 B_SLOTS 64 AR_QUEUE 32

synth-reduced:
	AGL_SYN_WORK=$(CURDIR)/$(BUILD)/syn_reduced bash syn/synth.sh VERILOG_TOP_PARAMS="$(SYNTH_REDUCED)"

clean:
	rm -rf $(BUILD)

# ============================================================================
# Mutants
# ============================================================================
# Each table is drawn once by dv/mutants/draw.py (the IOMMU's with --block
# iommu). The IOMMU's table runs even after the bridge's fails, so that both
# print their counts, and the target still fails at the end.

mutants:
	status=0; \
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) || status=1; \
	$(PYTHON) dv/mutants/run.py --block iommu --jobs $(JOBS) || status=1; \
	exit $$status

# ============================================================================
# Layout and gate-level simulation
# ============================================================================
# Layout runs unit by unit at the reduced sizes of syn/pnr/config.mk, one
# unit after another. PNR_UNITS picks a subset.

PNR_UNITS ?= agl_merge agl_csr agl_fab_engine agl_wr_order agl_axi_front \
             agl_rd_engine agl_snoop_hazard agl_line_buffer

.PHONY: pnr pnr-synth gls

pnr:
	@set -e; for unit in $(PNR_UNITS); do bash syn/pnr/pnr.sh $$unit; done

pnr-synth:
	@set -e; for unit in $(PNR_UNITS); do bash syn/pnr/pnr.sh $$unit synth; done

gls:
	bash dv/gls/run_gls.sh
