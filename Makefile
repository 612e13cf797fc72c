# =============================================================================
# Makefile : lint, test, synthesis and layout of Marmolada-VRM
# =============================================================================

RTL_F           := rtl/mrm.f
DPC_RTL_F       := rtl/mrm_dpc.f
SYN_SDC         := syn/mrm_top.sdc
DPC_SYN_SDC     := syn/mrm_dpc_top.sdc
PNR_CONFIG      := syn/config.mk
DPC_PNR_CONFIG  := syn/config_dpc.mk
BUILD           := build
SYNTH_DIR       := $(BUILD)/synth
SYNTH_DPC_DIR   := $(BUILD)/synth_dpc
PNR_DIR         := $(BUILD)/pnr
PNR_RESULTS     := $(PNR_DIR)/results/asap7/mrm_top/base
PNR_REPORTS     := $(PNR_DIR)/reports/asap7/mrm_top/base
PNR_DPC_DIR     := $(BUILD)/pnr_dpc
PNR_DPC_RESULTS := $(PNR_DPC_DIR)/results/asap7/mrm_dpc_top/base
PNR_DPC_REPORTS := $(PNR_DPC_DIR)/reports/asap7/mrm_dpc_top/base
EQUIV_DIR       := $(BUILD)/equiv
EQUIV_DPC_DIR   := $(BUILD)/equiv_dpc
GLS_DIR         := $(BUILD)/gls
GLS_DPC_DIR     := $(BUILD)/gls_dpc
GLS_NETLIST     ?= $(SYNTH_DIR)/mrm_top.v
GLS_DPC_NETLIST ?= $(SYNTH_DPC_DIR)/mrm_dpc_top.v
WALL_TIME       := $(BUILD)/wall_time
TESTS           ?= .

# Threads of synthesis and layout, lowered on a shared machine
NPROC           ?= $(shell nproc)
NUM_CORES       ?= $(NPROC)

# A failing command in a pipe fails its recipe
SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

# Wall time of a step, kept in $(WALL_TIME)/STEP.txt
timed = mkdir -p $(WALL_TIME) && /usr/bin/time -f '$(1) %e s' -o $(WALL_TIME)/$(1).txt

include tools/tools.mk

.PHONY: all lint test test-verilator coverage elab synth synth-dpc pnr pnr-dpc equiv equiv-dpc gls \
        gls-dpc mutants formal formal-controls clean

all: lint test elab

# ---------------------------------------------------------------------------
# Lint: Verilator and slang on each shipped file list
# ---------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall --top-module mrm_top rtl/lint_waivers.vlt -f $(RTL_F)
	slang --top mrm_top -Werror -f $(RTL_F)
	verilator --lint-only -Wall --top-module mrm_dpc_top -f $(DPC_RTL_F)
	slang --top mrm_dpc_top -Werror -f $(DPC_RTL_F)

# ---------------------------------------------------------------------------
# Tests: unit benches and top-level tests, in parallel
# ---------------------------------------------------------------------------
test:
	SIM_RUN=$(SIM_RUN) BUILD_DIR=$(CURDIR)/$(BUILD)/test dv/run_tests.sh dv/tests/cases/tests.txt '$(TESTS)'

test-verilator:
	BUILD_DIR=$(CURDIR)/$(BUILD)/verilator dv/vl_list.sh dv/tests/cases/tests.txt '$(TESTS)'

# ---------------------------------------------------------------------------
# Coverage: the whole list in Verilator from the same builds, then the report
# ---------------------------------------------------------------------------
coverage:
	BUILD_DIR=$(CURDIR)/$(BUILD)/verilator dv/coverage/run.sh dv/tests/cases/tests.txt

# ---------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run against its test in a copy
# ---------------------------------------------------------------------------
mutants:
	BUILD_DIR=$(CURDIR)/$(BUILD)/mutants dv/mutants/run.sh

# ---------------------------------------------------------------------------
# Formal proofs of the units at small sizes
# ---------------------------------------------------------------------------
formal:
	BUILD_DIR=$(CURDIR)/$(BUILD)/formal dv/formal/run.sh

# One-line faults in copies, each of which must break its DPC proof
formal-controls:
	BUILD_DIR=$(CURDIR)/$(BUILD)/formal_controls dv/formal/controls.sh

# ---------------------------------------------------------------------------
# Elaboration check
# ---------------------------------------------------------------------------
elab:
	$(ELAB_CMD)
	$(ELAB_DPC_CMD)

# ---------------------------------------------------------------------------
# Synthesis and timing at the slow corner
# ---------------------------------------------------------------------------
synth:
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(call timed,synth) $(SYNTH_CMD) 2>&1 | tee $(SYNTH_DIR)/synth.log

synth-dpc:
	rm -rf $(SYNTH_DPC_DIR)
	mkdir -p $(SYNTH_DPC_DIR)
	$(call timed,synth-dpc) $(SYNTH_DPC_CMD) 2>&1 | tee $(SYNTH_DPC_DIR)/synth.log

# ---------------------------------------------------------------------------
# Layout at the WC and BC corners, proof of the routed netlist, figures
# ---------------------------------------------------------------------------
pnr: synth
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	$(call timed,layout) $(PNR_CMD) > $(PNR_DIR)/flow.log 2>&1 || \
	  { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }
	$(MAKE) --no-print-directory equiv
	@cat $(addprefix $(WALL_TIME)/,synth.txt layout.txt equivalence.txt)
	python3 syn/check_layout.py $(PNR_REPORTS)

pnr-dpc: synth-dpc
	rm -rf $(PNR_DPC_DIR)
	mkdir -p $(PNR_DPC_DIR)
	$(call timed,layout-dpc) $(PNR_DPC_CMD) > $(PNR_DPC_DIR)/flow.log 2>&1 || \
	  { tail -n 40 $(PNR_DPC_DIR)/flow.log; exit 1; }
	$(MAKE) --no-print-directory equiv-dpc
	@cat $(addprefix $(WALL_TIME)/,synth-dpc.txt layout-dpc.txt equivalence-dpc.txt)
	python3 syn/check_layout.py $(PNR_DPC_REPORTS)

equiv:
	$(call timed,equivalence) $(EQUIV_CMD)

equiv-dpc:
	$(call timed,equivalence-dpc) $(EQUIV_DPC_CMD)

# ---------------------------------------------------------------------------
# Gate-level tests of the synthesized netlist
# ---------------------------------------------------------------------------
gls: synth
	$(call timed,gate-level) env SIM_RUN=$(SIM_RUN) BUILD_DIR=$(CURDIR)/$(GLS_DIR) \
	  dv/gls/run.sh $(GLS_NETLIST)
	@cat $(WALL_TIME)/gate-level.txt

gls-dpc: synth-dpc
	$(call timed,gate-level-dpc) env SIM_RUN=$(SIM_RUN) BUILD_DIR=$(CURDIR)/$(GLS_DPC_DIR) \
	  dv/gls/run.sh --dpc $(GLS_DPC_NETLIST)
	@cat $(WALL_TIME)/gate-level-dpc.txt

clean:
	rm -rf $(BUILD)
