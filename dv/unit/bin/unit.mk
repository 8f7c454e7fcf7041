BIN_BUILD := $(BUILD)/unit/bin
BIN_RTL := rtl/xrt_fp_pkg.sv rtl/xrt_pkg.sv -f $(SIM_F) rtl/xrt_ram_1r1w.sv rtl/xrt_alloc.sv \
	rtl/xrt_bin_choice.sv rtl/xrt_bin.sv
BIN_TB := dv/unit/bin/tb_bin.sv
# The testbench keeps its model in plain procedural code, so lint rules for
# synthesizable code are off for it.
BIN_VFLAGS := $(VERILATOR_FLAGS) --binary --top-module tb_bin -Wno-lint -Wno-style

# The default configuration, the small one at 8 and at 4 bins, and the
# proof size of 4 entries and 4 bins
BIN_SIZES := default small8 small4 tiny
BIN_DEFINES_default :=
BIN_DEFINES_small8 := +define+BIN_TB_SMALL +define+BIN_TB_BINS=8
BIN_DEFINES_small4 := +define+BIN_TB_SMALL +define+BIN_TB_BINS=4
BIN_DEFINES_tiny := +define+BIN_TB_TINY +define+BIN_TB_BINS=4
BIN_SEEDS_default := 1
BIN_SEEDS_small8 := 1 2
BIN_SEEDS_small4 := 3
BIN_SEEDS_tiny := 4

# Four-state runs: the testbench at the proof size and the default size,
# where the RAM starts unknown, and the proof harness on random stimulus,
# where its properties run as concurrent assertions
BIN_FOUR_STATE_SIZES := tiny default
BIN_FV_SOURCES := rtl/xrt_fp_pkg.sv rtl/xrt_pkg.sv rtl/xrt_ram_1r1w.sv rtl/xrt_alloc.sv \
	rtl/xrt_bin_choice.sv rtl/xrt_bin.sv dv/formal/xrt_fv_bin.sv
BIN_FV_SETS := order bound
BIN_FV_DEFINES_order := +define+FV_FLOW +define+FV_ORDER +define+FV_CHECKS
BIN_FV_DEFINES_bound := +define+FV_BOUND +define+FV_CHECKS
BIN_FV_SEEDS := 1 2

UNIT_TESTS += test-bin

# With FAIL_FAST set the target stops at its first failing run (the mutant runs)
FAIL_FAST ?=

$(BIN_BUILD)/%/Vtb_bin: $(BIN_TB) $(filter %.sv,$(BIN_RTL))
	mkdir -p $(@D)
	$(VERILATOR) $(BIN_VFLAGS) $(BIN_DEFINES_$*) -Mdir $(@D) -o Vtb_bin $(BIN_RTL) $(BIN_TB)

.PHONY: test-bin
test-bin: $(foreach size,$(BIN_SIZES),$(BIN_BUILD)/$(size)/Vtb_bin)
	@fail=0; \
	$(foreach size,$(BIN_SIZES),for s in $(BIN_SEEDS_$(size)); do \
	  log=$(BIN_BUILD)/$(size)_$$s.log; \
	  if $(BIN_BUILD)/$(size)/Vtb_bin +verilator+seed+$$s +verilator+rand+reset+2 \
	    $(call cov_file,bin_$(size)_$$s) > $$log 2>&1 && grep -q '^PASS tb_bin' $$log; \
	  then echo "bin $(size) seed $$s: pass"; \
	  else echo "bin $(size) seed $$s: FAIL, see $$log"; grep -m 20 -A 30 ERROR $$log; fail=1; [ -z "$(FAIL_FAST)" ] || exit 1; fi; \
	done;) \
	$(foreach size,$(BIN_FOUR_STATE_SIZES), \
	  log=$(BIN_BUILD)/four_state_$(size).log; \
	  if $(FOUR_STATE_SIM) $(BIN_BUILD)/four_state tb_bin 1 $(BIN_DEFINES_$(size)) $(BIN_RTL) $(BIN_TB) \
	    > $$log 2>&1 && grep -q '^PASS tb_bin' $$log; \
	  then echo "bin four-state $(size) seed 1: pass"; \
	  else echo "bin four-state $(size) seed 1: FAIL, see $$log"; fail=1; [ -z "$(FAIL_FAST)" ] || exit 1; fi;) \
	$(foreach set,$(BIN_FV_SETS),for s in $(BIN_FV_SEEDS); do \
	  log=$(BIN_BUILD)/four_state_$(set)_$$s.log; \
	  if $(FOUR_STATE_SIM) $(BIN_BUILD)/four_state tb_fv_bin $$s $(BIN_FV_DEFINES_$(set)) $(BIN_FV_SOURCES) \
	    > $$log 2>&1 && grep -q '^PASS tb_fv_bin' $$log; \
	  then echo "bin harness four-state $(set) seed $$s: pass"; \
	  else echo "bin harness four-state $(set) seed $$s: FAIL, see $$log"; fail=1; [ -z "$(FAIL_FAST)" ] || exit 1; fi; \
	done;) \
	exit $$fail
