# Commands of the synthesis, layout, simulation and equivalence tools.

GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck
LAYPNR ?= laypnr

# Macro models are trusted sources for the structural checks: they stand in
# for the PDK's black boxes and are never synthesized.
MACRO_MODELS := $(shell sed -e 's/\#.*//' rtl/xrt_macros_sim.f 2>/dev/null)
ELAB_OURS := $(foreach m,$(MACRO_MODELS),--ours $(m))

ELAB_CMD = $(GATESYN) lint --top xrt_top --rules chip --no-latches $(ELAB_OURS) -f rtl/xrt_top.f

# SYNTHESIS
# Slow corner RVT libraries as the layout flow lists them; macros come last
# because the first library sets the time unit.
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_DIR)/lib/NLDM
SYNTH_THREADS ?= 4
# Modules kept as blocks (empty: flattened). The word units keeps every
# unit of the top, so each path is named by the units it crosses.
SYNTH_KEEP ?=
SYNTH_UNITS := xrt_intake xrt_sched xrt_fetch xrt_mem_port xrt_box xrt_tri xrt_xform xrt_trav xrt_stack \
	xrt_raystore xrt_return xrt_ctrl
SYNTH_KEPT = $(if $(filter units,$(SYNTH_KEEP)),$(SYNTH_UNITS),$(SYNTH_KEEP))
SYNTH_MACROS := $(notdir $(basename $(MACRO_MODELS)))
SYNTH_LIBS = $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_MACRO_LIBS = $(foreach m,$(SYNTH_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
SYNTH_LEFS = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(foreach m,$(SYNTH_MACROS),$(ASAP7_DIR)/lef/$(m).lef)
SYNTH_CMD = $(GATESYN) tools/synth.tcl $(SYNTH_TOP) $(BUILD)/synth syn/xrt.sdc $(RTL_F) $(SYNTH_THREADS) \
	$(foreach l,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),-lib $(l)) $(foreach l,$(SYNTH_LEFS),-lef $(l)) \
	$(foreach m,$(SYNTH_KEPT),-keep $(m))

# FOUR-STATE SIMULATION
# Arguments: working folder, top module, seed, then sources, file lists,
# defines and plusargs. The scratch files stay in the working folder.
export POPPY
FOUR_STATE_SIM = tools/four_state_sim.sh

# TOOL CHECK
# Tools of lint, elab and the unit tests, each missing one named
CI_TOOLS = $(VERILATOR) $(SLANG) $(GATESYN) $(POPPY)

.PHONY: tools-check
tools-check:
	@missing=""; \
	for tool in $(CI_TOOLS); do command -v $$tool > /dev/null || missing="$$missing $$tool"; done; \
	[ -z "$$missing" ] || { echo "missing tools:$$missing" >&2; exit 1; }

# A plain make keeps the first target of the including makefiles
.DEFAULT_GOAL :=

# LAYOUT
