CTRL_BUILD := $(BUILD)/unit/ctrl
CTRL_RTL := rtl/xrt_fp_pkg.sv rtl/xrt_pkg.sv rtl/xrt_ctrl.sv
CTRL_TB := dv/unit/ctrl/tb_ctrl.sv
# The testbench keeps its register model in plain procedural code, so lint
# rules for synthesizable code are off for it. It preloads error counters by
# hierarchical writes into the DUT, which Verilator counts as a second driver.
CTRL_VFLAGS := $(VERILATOR_FLAGS) --binary --top-module tb_ctrl -Wno-fatal -Wno-lint -Wno-style \
	-Wno-MULTIDRIVEN
CTRL_SEEDS ?= 1 2 3

UNIT_TESTS += test-ctrl

$(CTRL_BUILD)/Vtb_ctrl: $(CTRL_RTL) $(CTRL_TB)
	mkdir -p $(CTRL_BUILD)
	$(VERILATOR) $(CTRL_VFLAGS) -Mdir $(CTRL_BUILD) -o Vtb_ctrl $(CTRL_RTL) $(CTRL_TB)

.PHONY: test-ctrl
test-ctrl: $(CTRL_BUILD)/Vtb_ctrl
	@fail=0; \
	for s in $(CTRL_SEEDS); do \
	  if $(CTRL_BUILD)/Vtb_ctrl +verilator+seed+$$s +verilator+rand+reset+2 $(call cov_file,ctrl_seed_$$s) \
	    > $(CTRL_BUILD)/seed_$$s.log 2>&1; then echo "ctrl seed $$s: pass"; \
	  else echo "ctrl seed $$s: FAIL, see $(CTRL_BUILD)/seed_$$s.log"; fail=1; fi; \
	done; \
	exit $$fail
