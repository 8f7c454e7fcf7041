XFORM_BUILD := $(BUILD)/unit/xform
XFORM_RTL := -f rtl/xrt_fp.f rtl/xrt_pkg.sv -f rtl/xrt_xform.f
XFORM_DPI := dv/unit/xform/xform_ref.c dv/unit/box/xf_ref.c

# The packages hold items that this unit alone never uses. Lint of the whole
# design still reports unused items of the unit itself.
XFORM_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL

UNIT_TESTS += test-xform

.PHONY: test-xform
test-xform:
	mkdir -p $(XFORM_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) $(XFORM_WAIVERS) --binary --top-module tb_xform \
	  -Mdir $(XFORM_BUILD) -o tb_xform -CFLAGS "$(CFLAGS_DPI) -I$(CURDIR)/dv/unit/box" \
	  $(XFORM_RTL) dv/unit/xform/tb_xform.sv $(XFORM_DPI)
	$(XFORM_BUILD)/tb_xform +verilator+rand+reset+2 +verilator+seed+13 $(call cov_file,xform)
