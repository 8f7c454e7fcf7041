TRI_BUILD := $(BUILD)/unit/tri
TRI_RTL := -f rtl/xrt_fp.f rtl/xrt_pkg.sv -f rtl/xrt_tri.f
TRI_DPI := dv/unit/tri/tri_ref.c

# Package items that only other units use would fail the build here. The
# design-wide lint still catches unused items inside the triangle pipe.
TRI_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL

UNIT_TESTS += test-tri

.PHONY: test-tri
test-tri:
	mkdir -p $(TRI_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) $(TRI_WAIVERS) --binary --top-module tb_tri -Mdir $(TRI_BUILD) \
	  -o tb_tri -CFLAGS "$(CFLAGS_DPI)" $(TRI_RTL) dv/unit/tri/tb_tri.sv $(TRI_DPI)
	$(TRI_BUILD)/tb_tri +verilator+rand+reset+2 +verilator+seed+7 $(call cov_file,tri)
