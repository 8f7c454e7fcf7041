RETURN_BUILD := $(BUILD)/unit/return
RETURN_RTL := rtl/xrt_fp_pkg.sv rtl/xrt_pkg.sv -f $(SIM_F) rtl/xrt_ram_1r1w.sv rtl/xrt_fifo.sv \
	rtl/xrt_skid.sv rtl/xrt_return.sv
RETURN_TB := dv/unit/return/tb_return.sv
# The testbench keeps its models in plain procedural code, so lint rules for
# synthesizable code are off for it. The packages hold items the unit never uses.
RETURN_VFLAGS := $(VERILATOR_FLAGS) --binary --top-module tb_return -Wno-fatal -Wno-lint -Wno-style
RETURN_SEEDS ?= 1 2 3

UNIT_TESTS += test-return

$(RETURN_BUILD)/small/Vtb_return: $(RETURN_TB) $(filter %.sv,$(RETURN_RTL))
	mkdir -p $(RETURN_BUILD)/small
	$(VERILATOR) $(RETURN_VFLAGS) -Mdir $(RETURN_BUILD)/small -o Vtb_return $(RETURN_RTL) $(RETURN_TB)

$(RETURN_BUILD)/default/Vtb_return: $(RETURN_TB) $(filter %.sv,$(RETURN_RTL))
	mkdir -p $(RETURN_BUILD)/default
	$(VERILATOR) $(RETURN_VFLAGS) +define+RETURN_TB_DEFAULT -Mdir $(RETURN_BUILD)/default \
	  -o Vtb_return $(RETURN_RTL) $(RETURN_TB)

.PHONY: test-return
test-return: $(RETURN_BUILD)/small/Vtb_return $(RETURN_BUILD)/default/Vtb_return
	@fail=0; \
	for s in $(RETURN_SEEDS); do \
	  if $(RETURN_BUILD)/small/Vtb_return +verilator+seed+$$s +verilator+rand+reset+2 $(call cov_file,return_small_$$s) \
	    > $(RETURN_BUILD)/small_$$s.log 2>&1; then echo "return small seed $$s: pass"; \
	  else echo "return small seed $$s: FAIL, see $(RETURN_BUILD)/small_$$s.log"; fail=1; fi; \
	done; \
	if $(RETURN_BUILD)/default/Vtb_return +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,return_default_1) \
	  > $(RETURN_BUILD)/default_1.log 2>&1; then echo "return default seed 1: pass"; \
	else echo "return default seed 1: FAIL, see $(RETURN_BUILD)/default_1.log"; fail=1; fi; \
	for size in small default; do \
	  define=""; [ $$size = small ] || define=+define+RETURN_TB_DEFAULT; \
	  if $(FOUR_STATE_SIM) $(RETURN_BUILD)/four_state tb_return 1 $$define $(RETURN_RTL) $(RETURN_TB) \
	    > $(RETURN_BUILD)/four_state_$$size.log 2>&1 && grep -q '^PASS$$' $(RETURN_BUILD)/four_state_$$size.log; \
	  then echo "return four-state $$size seed 1: pass"; \
	  else echo "return four-state $$size seed 1: FAIL, see $(RETURN_BUILD)/four_state_$$size.log"; fail=1; fi; \
	done; \
	exit $$fail
