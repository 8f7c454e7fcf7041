STACK_BUILD := $(BUILD)/unit/stack
STACK_RTL := -f $(SIM_F) -f rtl/xrt_common.f rtl/xrt_fp_pkg.sv rtl/xrt_pkg.sv rtl/xrt_stack_mem.sv rtl/xrt_stack_slots.sv \
	rtl/xrt_stack.sv

# The packages hold items and reference bits that this unit never uses.
# Lint of the whole design still reports unused items of the unit itself.
STACK_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL

UNIT_TESTS += test-stack

.PHONY: test-stack
test-stack:
	mkdir -p $(STACK_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) $(STACK_WAIVERS) --binary --top-module tb_stack \
	  -Mdir $(STACK_BUILD) -o tb_stack $(STACK_RTL) dv/unit/stack/tb_stack.sv
	$(STACK_BUILD)/tb_stack +verilator+rand+reset+2 +verilator+seed+7 $(call cov_file,stack)
	@if $(FOUR_STATE_SIM) $(STACK_BUILD)/four_state tb_stack 7 $(STACK_RTL) dv/unit/stack/tb_stack.sv \
	  > $(STACK_BUILD)/four_state.log 2>&1 && grep -q '^PASS tb_stack:' $(STACK_BUILD)/four_state.log; \
	then echo "stack four-state seed 7: pass"; \
	else echo "stack four-state seed 7: FAIL, see $(STACK_BUILD)/four_state.log"; exit 1; fi
