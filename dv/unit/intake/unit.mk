INTAKE_BUILD := $(BUILD)/unit/intake
INTAKE_RTL := -f rtl/xrt_fp.f rtl/xrt_pkg.sv -f rtl/xrt_macros_sim.f rtl/xrt_fifo.sv rtl/xrt_ram_1r1w.sv \
	rtl/xrt_alloc.sv rtl/xrt_bin_choice.sv rtl/xrt_bin.sv rtl/xrt_intake.sv
INTAKE_DPI := dv/unit/intake/intake_ref.c dv/unit/box/xf_ref.c

# The packages hold items that this unit alone never uses. Lint of the whole
# design still reports unused items of the unit itself.
INTAKE_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL

UNIT_TESTS += test-intake

# The default and the small configuration, each in its own build folder
.PHONY: test-intake
test-intake:
	mkdir -p $(INTAKE_BUILD)/default $(INTAKE_BUILD)/small
	$(VERILATOR) $(VERILATOR_FLAGS) $(INTAKE_WAIVERS) --binary --top-module tb_intake \
	  -Mdir $(INTAKE_BUILD)/default -o tb_intake -CFLAGS "$(CFLAGS_DPI) -I$(CURDIR)/dv/unit/box" \
	  $(INTAKE_RTL) dv/unit/intake/tb_intake.sv $(INTAKE_DPI)
	$(VERILATOR) $(VERILATOR_FLAGS) $(INTAKE_WAIVERS) --binary --top-module tb_intake \
	  -GSMALL_CONFIG=1 -Mdir $(INTAKE_BUILD)/small -o tb_intake \
	  -CFLAGS "$(CFLAGS_DPI) -I$(CURDIR)/dv/unit/box" $(INTAKE_RTL) dv/unit/intake/tb_intake.sv \
	  $(INTAKE_DPI)
	$(INTAKE_BUILD)/default/tb_intake +verilator+rand+reset+2 +verilator+seed+12 $(call cov_file,intake_default)
	$(INTAKE_BUILD)/small/tb_intake +verilator+rand+reset+2 +verilator+seed+14 $(call cov_file,intake_small)
