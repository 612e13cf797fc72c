# =============================================================================
# tools.mk : commands of the team simulation, synthesis and layout tools
# =============================================================================

# ---------------------------------------------------------------------------
# Simulation
# ---------------------------------------------------------------------------
SIM_RUN       := tools/sim.sh
SIM_VERSION   := $(shell poppy --version 2>/dev/null | head -n 1)

# ---------------------------------------------------------------------------
# Elaboration check: latches, loops, undriven and multiply driven nets
# ---------------------------------------------------------------------------
ELAB_CMD       = gatesyn lint --top mrm_top --rules chip --no-latches --no-async \
                 --rising-only --no-three-state -f $(RTL_F)
ELAB_DPC_CMD   = gatesyn lint --top mrm_dpc_top --rules chip --no-latches --no-async \
                 --rising-only --no-three-state -f $(DPC_RTL_F)

# ---------------------------------------------------------------------------
# Synthesis at the slow corner
# ---------------------------------------------------------------------------
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_WC_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYNTH_CMD      = gatesyn --top mrm_top $(addprefix --lib ,$(ASAP7_WC_LIBS)) \
                 --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
                 --dont-use 'SDF*' --dont-use 'ICG*' \
                 --sdc $(SYN_SDC) --same-polarity --threads $(NPROC) \
                 --stat $(SYNTH_DIR)/cells.txt --stages $(SYNTH_DIR)/stages \
                 -o $(SYNTH_DIR)/mrm_top.v -f $(RTL_F)

SYNTH_DPC_CMD  = gatesyn --top mrm_dpc_top $(addprefix --lib ,$(ASAP7_WC_LIBS)) \
                 --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
                 --dont-use 'SDF*' --dont-use 'ICG*' \
                 --sdc $(DPC_SYN_SDC) --same-polarity --threads $(NPROC) \
                 --stat $(SYNTH_DPC_DIR)/cells.txt --stages $(SYNTH_DPC_DIR)/stages \
                 -o $(SYNTH_DPC_DIR)/mrm_dpc_top.v -f $(DPC_RTL_F)

# ---------------------------------------------------------------------------
# Layout: the stock ASAP7 flow on the synthesized netlist
# ---------------------------------------------------------------------------
PNR_FLOW       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(abspath $(1)) \
                 WORK_HOME=$(abspath $(2)) \
                 SYNTH_NETLIST_FILES=$(abspath $(3)) \
                 OPENROAD_EXE=$(shell command -v laypnr) \
                 YOSYS_EXE=$(shell command -v yosys) \
                 NUM_CORES=$(NUM_CORES) finish

PNR_CMD        = $(call PNR_FLOW,$(PNR_CONFIG),$(PNR_DIR),$(SYNTH_DIR)/mrm_top.v)
PNR_DPC_CMD    = $(call PNR_FLOW,$(DPC_PNR_CONFIG),$(PNR_DPC_DIR),$(SYNTH_DPC_DIR)/mrm_dpc_top.v)

# ---------------------------------------------------------------------------
# Equivalence of the routed netlist and the RTL
# ---------------------------------------------------------------------------
EQUIV_CMD      = tools/equiv.sh mrm_top $(EQUIV_DIR) $(PNR_RESULTS)/6_final.v \
                 $(SYNTH_DIR)/stages $(RTL_F) $(ASAP7_WC_LIBS)
EQUIV_DPC_CMD  = tools/equiv.sh mrm_dpc_top $(EQUIV_DPC_DIR) $(PNR_DPC_RESULTS)/6_final.v \
                 $(SYNTH_DPC_DIR)/stages $(DPC_RTL_F) $(ASAP7_WC_LIBS)

# ---------------------------------------------------------------------------
# Presence of the team tools
# ---------------------------------------------------------------------------
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn laypnr eqcheck; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
