TRAV_BUILD := $(BUILD)/unit/trav
TRAV_RTL := -f $(SIM_F) -f rtl/xrt_common.f -f rtl/xrt_fp.f rtl/xrt_pkg.sv -f rtl/xrt_trav.f

# The packages hold items and reference bits that this unit never uses.
# Lint of the whole design still reports unused items of the unit itself.
TRAV_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL

UNIT_TESTS += test-trav

.PHONY: test-trav
test-trav:
	mkdir -p $(TRAV_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) $(TRAV_WAIVERS) --binary --top-module tb_trav \
	  -Mdir $(TRAV_BUILD) -o tb_trav $(TRAV_RTL) dv/unit/trav/tb_trav.sv
	$(TRAV_BUILD)/tb_trav +verilator+rand+reset+2 +verilator+seed+5 $(call cov_file,trav)
