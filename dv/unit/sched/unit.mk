SCHED_BUILD := $(BUILD)/unit/sched
SCHED_RTL := rtl/xrt_fp_pkg.sv rtl/xrt_pkg.sv -f $(SIM_F) rtl/xrt_ram_1r1w.sv rtl/xrt_fifo.sv \
	rtl/xrt_sched.sv
SCHED_TB := dv/unit/sched/tb_sched.sv
# The testbench keeps its models in plain procedural code, so lint rules for
# synthesizable code are off for it. The packages hold items the unit never uses.
SCHED_VFLAGS := $(VERILATOR_FLAGS) --binary --top-module tb_sched -Wno-fatal -Wno-lint -Wno-style
SCHED_SEEDS ?= 1 2 3

UNIT_TESTS += test-sched

$(SCHED_BUILD)/small/Vtb_sched: $(SCHED_TB) $(filter %.sv,$(SCHED_RTL))
	mkdir -p $(SCHED_BUILD)/small
	$(VERILATOR) $(SCHED_VFLAGS) -Mdir $(SCHED_BUILD)/small -o Vtb_sched $(SCHED_RTL) $(SCHED_TB)

$(SCHED_BUILD)/tiny/Vtb_sched: $(SCHED_TB) $(filter %.sv,$(SCHED_RTL))
	mkdir -p $(SCHED_BUILD)/tiny
	$(VERILATOR) $(SCHED_VFLAGS) +define+SCHED_TB_TINY -Mdir $(SCHED_BUILD)/tiny \
	  -o Vtb_sched $(SCHED_RTL) $(SCHED_TB)

$(SCHED_BUILD)/default/Vtb_sched: $(SCHED_TB) $(filter %.sv,$(SCHED_RTL))
	mkdir -p $(SCHED_BUILD)/default
	$(VERILATOR) $(SCHED_VFLAGS) +define+SCHED_TB_DEFAULT -Mdir $(SCHED_BUILD)/default \
	  -o Vtb_sched $(SCHED_RTL) $(SCHED_TB)

.PHONY: test-sched
test-sched: $(SCHED_BUILD)/small/Vtb_sched $(SCHED_BUILD)/tiny/Vtb_sched $(SCHED_BUILD)/default/Vtb_sched
	@fail=0; \
	for size in tiny small; do \
	  for s in $(SCHED_SEEDS); do \
	    if $(SCHED_BUILD)/$$size/Vtb_sched +verilator+seed+$$s +verilator+rand+reset+2 $(call cov_file,sched_$${size}_$$s) \
	      > $(SCHED_BUILD)/$${size}_$$s.log 2>&1; then echo "sched $$size seed $$s: pass"; \
	    else echo "sched $$size seed $$s: FAIL, see $(SCHED_BUILD)/$${size}_$$s.log"; fail=1; fi; \
	  done; \
	done; \
	if $(SCHED_BUILD)/default/Vtb_sched +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,sched_default_1) \
	  > $(SCHED_BUILD)/default_1.log 2>&1; then echo "sched default seed 1: pass"; \
	else echo "sched default seed 1: FAIL, see $(SCHED_BUILD)/default_1.log"; fail=1; fi; \
	exit $$fail
	@for size in small default; do \
	  define=""; [ $$size = small ] || define=+define+SCHED_TB_DEFAULT; \
	  if $(FOUR_STATE_SIM) $(SCHED_BUILD)/four_state tb_sched 1 $$define $(SCHED_RTL) $(SCHED_TB) \
	    > $(SCHED_BUILD)/four_state_$$size.log 2>&1 && grep -q '^PASS' $(SCHED_BUILD)/four_state_$$size.log; \
	  then echo "sched four-state $$size seed 1: pass"; \
	  else echo "sched four-state $$size seed 1: FAIL, see $(SCHED_BUILD)/four_state_$$size.log"; exit 1; fi; \
	done
