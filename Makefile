# =============================================================================
# Makefile : lint, test, elaboration and synthesis of Marmolada-VRM
# =============================================================================

RTL_F     := rtl/mrm.f
SYN_SDC   := syn/mrm_top.sdc
BUILD     := build
SYNTH_DIR := $(BUILD)/synth
NPROC     := $(shell nproc)
TESTS     ?= .

include tools/tools.mk

.PHONY: all lint test test-verilator coverage elab synth mutants formal clean

all: lint test elab

# ---------------------------------------------------------------------------
# Lint: Verilator and slang on the shipped file list
# ---------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall --top-module mrm_top rtl/lint_waivers.vlt -f $(RTL_F)
	slang --top mrm_top -Werror -f $(RTL_F)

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

# ---------------------------------------------------------------------------
# Elaboration check
# ---------------------------------------------------------------------------
elab:
	$(ELAB_CMD)

# ---------------------------------------------------------------------------
# Synthesis and timing at the slow corner
# ---------------------------------------------------------------------------
synth:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) 2>&1 | tee $(SYNTH_DIR)/synth.log

clean:
	rm -rf $(BUILD)
