PNR_UNITS ?= xrt_mem_port xrt_ctrl xrt_sched xrt_return xrt_trav xrt_intake xrt_raystore \
	xrt_box xrt_stack xrt_fetch xrt_xform xrt_tri
PNR_DIR = $(BUILD)/pnr
PNR_THREADS ?= 4
PNR_CONFIG := $(abspath syn/config.mk)
LAYPNR_EXE ?= $(shell command -v $(LAYPNR))
EQCHECK_WALL ?= 3600

# The flow's make is called through its own variable, because a recipe line
# that names MAKE runs even under make -n.
FLOW_MAKE := $(MAKE)

PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
PNR_SYNTH_FLAGS = --threads $(PNR_THREADS) --same-polarity --sdc syn/xrt.sdc \
	$(foreach l,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),--lib $(l)) $(foreach l,$(SYNTH_LEFS),--lef $(l)) \
	$(foreach p,$(PNR_DONT_USE),--dont-use '$(p)')

.PHONY: pnr pnr-unit pnr-netlist pnr-layout pnr-report pnr-eqcheck

# LAYOUT OF EVERY UNIT
# Every unit runs even after a failure, and the last line counts them.
pnr:
	@pass=0; fail=0; failed=""; \
	for unit in $(PNR_UNITS); do \
	  if $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); failed="$$failed $$unit"; fi; \
	done; \
	[ -z "$$failed" ] || echo "failed units:$$failed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

pnr-unit: pnr-report pnr-eqcheck

# NETLIST
# The stages guide the equivalence check of the routed netlist.
PNR_WORK = $(PNR_DIR)/$(PNR_UNIT)
PNR_NETLIST = $(PNR_WORK)/netlist/$(PNR_UNIT).v

pnr-netlist:
	@[ -n "$(PNR_UNIT)" ] || { echo "pnr: PNR_UNIT is not set"; exit 1; }
	rm -rf $(PNR_WORK)/netlist
	mkdir -p $(PNR_WORK)/netlist
	$(GATESYN) --top $(PNR_UNIT) $(PNR_SYNTH_FLAGS) --stages $(PNR_WORK)/netlist/stages \
	  -o $(PNR_NETLIST) -f $(RTL_F) > $(PNR_WORK)/netlist/synth.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/netlist/synth.log; exit 1; }

# ROUTING
# The flow runs in the unit's own folder. Its synthesis step only copies the
# netlist.
pnr-layout: pnr-netlist
	@[ -n "$(LAYPNR_EXE)" ] || { echo "pnr: $(LAYPNR) is not installed"; exit 1; }
	@[ -d "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME does not name the flow"; exit 1; }
	rm -rf $(PNR_WORK)/flow
	mkdir -p $(PNR_WORK)/flow
	set -o pipefail; start=$$(date +%s); \
	cd $(PNR_WORK)/flow && env -u MAKEFLAGS -u MAKELEVEL $(FLOW_MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(PNR_UNIT) XRT_NETLIST=$(abspath $(PNR_NETLIST)) \
	  OPENROAD_EXE=$(LAYPNR_EXE) PRE_FLOORPLAN_TCL=$(abspath tools/pnr_floorplan.tcl) NUM_CORES=$(PNR_THREADS) WORK_HOME=. finish > flow.log 2>&1; \
	code=$$?; echo "$$(( $$(date +%s) - start ))" > run_seconds; \
	[ $$code -eq 0 ] || { tail -30 flow.log; exit $$code; }

pnr-report: pnr-layout
	syn/pnr_report.sh $(PNR_WORK)/flow $(PNR_UNIT)

# EQUIVALENCE
# eqcheck refuses inputs in its working folder, so they go one folder below.
# The check copies the routed netlist and the stages, so it waits for the
# layout. Under make -j it could otherwise read an earlier run's files. To
# check the last layout again without redoing it, add -o pnr-layout.
PNR_EQ = $(PNR_WORK)/eqcheck

pnr-eqcheck: pnr-layout
	@[ -n "$(PNR_UNIT)" ] || { echo "pnr: PNR_UNIT is not set"; exit 1; }
	rm -rf $(PNR_EQ)
	mkdir -p $(PNR_EQ)/in
	$(GATESYN) ref --top $(PNR_UNIT) $(foreach l,$(SYNTH_MACRO_LIBS),--lib $(l)) \
	  --findings $(PNR_EQ)/in/ref.found -o $(PNR_EQ)/in/ref.v -f $(RTL_F) > $(PNR_EQ)/ref.log 2>&1 \
	  || { tail -20 $(PNR_EQ)/ref.log; exit 1; }
	cp $(PNR_WORK)/flow/results/asap7/$(PNR_UNIT)/base/6_final.v $(PNR_EQ)/in/net.v
	cp -r $(PNR_WORK)/netlist/stages $(PNR_EQ)/in/stages
	cd $(PNR_EQ) && $(abspath tools/eqcheck_job.sh) $(PNR_UNIT) $(EQCHECK_WALL) $(PNR_THREADS) $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS) > job.yaml
	cd $(PNR_EQ) && start=$$(date +%s); $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; code=$$?; \
	echo "$$(( $$(date +%s) - start ))" > run_seconds; \
	tail -5 eqcheck.log; echo "eqcheck $(PNR_UNIT): $$(cat run_seconds) s"; \
	if [ $$code -eq 0 ]; then echo "eqcheck $(PNR_UNIT): equivalent"; \
	else echo "eqcheck $(PNR_UNIT): exit $$code, not proved"; exit 1; fi

# GATE-LEVEL SIMULATION
# The whole top's netlist runs in four states from an unknown start, with the
# kit's cell models and no timing. The netlist is rebuilt when the RTL
# changes, without the timing report of make synth, which fails while the
# whole top misses the clock.
GATE_DIR = $(BUILD)/gate
GATE_NETLIST = $(BUILD)/synth/xrt_top.v
GATE_CELLS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_PACKAGES = rtl/xrt_fp_pkg.sv rtl/xrt_pkg.sv
GATE_CASE ?= ancestor_loop
GATE_TIMEOUT ?= 7200
# Arguments: top module and seed
gate_sim = $(FOUR_STATE_SIM) $(GATE_DIR) $(1) $(2) -nospecify --threads 2 --build-threads 2 \
	$(GATE_PACKAGES) -f rtl/xrt_macros_sim.f $(GATE_NETLIST) $(foreach f,$(GATE_CELLS),-v $(f))

.PHONY: gate-netlist gate-test gate-reset

$(GATE_NETLIST): SYNTH_TOP = xrt_top
$(GATE_NETLIST): $(wildcard rtl/*.sv rtl/*.f) syn/xrt.sdc tools/synth.tcl
	mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) > $(BUILD)/synth/xrt_top.log 2>&1 || { tail -20 $(BUILD)/synth/xrt_top.log; exit 1; }
	grep -q '^### end' $(BUILD)/synth/xrt_top.log

gate-netlist: $(GATE_NETLIST)

# One top-level case against the reference model
gate-test: $(GATE_NETLIST)
	@[ -f dv/tests/cases/$(GATE_CASE).cfg ] || { echo "gate-test: no case $(GATE_CASE)"; exit 1; }
	mkdir -p $(GATE_DIR)
	$(MAKE) --no-print-directory $(TB_BUILD)/xrt_ref_test
	$(TB_BUILD)/xrt_ref_test dv/tests/cases/$(GATE_CASE).cfg
	seed=$$(sed -n 's/^seed *= *//p' dv/tests/cases/$(GATE_CASE).cfg); start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(call gate_sim,tb_top,$$seed) -D XRT_GATE_NETLIST $(filter-out dv/tb/tb_reads.sv,$(TB_SV)) \
	  $(TB_C_SRC) -Idv/ref -Isw \
	  +case=dv/tests/cases/$(GATE_CASE).cfg > $(GATE_DIR)/$(GATE_CASE).log 2>&1; \
	code=$$?; echo "$(GATE_CASE): $$(( $$(date +%s) - start )) s, exit $$code"; \
	grep -E '^cycles|^MEASURE' $(GATE_DIR)/$(GATE_CASE).log; \
	[ $$code -eq 0 ] && grep -q '^TEST PASSED' $(GATE_DIR)/$(GATE_CASE).log \
	  && ! grep -q -e '^ERROR' -e '%Error' $(GATE_DIR)/$(GATE_CASE).log \
	  || { grep -m5 -E '^ERROR|%Error|rror' $(GATE_DIR)/$(GATE_CASE).log; exit 1; }

# Control outputs leave reset known
gate-reset: $(GATE_NETLIST)
	mkdir -p $(GATE_DIR)
	timeout $(GATE_TIMEOUT) $(call gate_sim,tb_gate_reset,1) dv/gate/tb_gate_reset.sv \
	  > $(GATE_DIR)/reset.log 2>&1; code=$$?; \
	grep -E '^ERROR|^cycles' $(GATE_DIR)/reset.log | head -20; \
	[ $$code -eq 0 ] && grep -q '^TEST PASSED' $(GATE_DIR)/reset.log || exit 1
