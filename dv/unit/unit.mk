# Unit tests of the FP library and the common blocks, run from the repository root.

UNIT_BUILD ?= $(or $(BUILD),build)/unit
UNIT_VERILATOR ?= $(or $(VERILATOR),verilator)
UNIT_VERILATOR_FLAGS = --binary --assert -Wall -j 0 --output-groups 0 -CFLAGS "-ffp-contract=off" \
                       -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
UNIT_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+7

UNIT_FP_TESTS = fp_pkg fp_add fp_mul fp_wsub fp_rcp xf_add xf_mul xf_rcp xf_add_dir xf_rot_mul
UNIT_COMMON_TESTS = fifo arb ram

UNIT_FP_RTL = $(shell cat rtl/xrt_fp.f)
UNIT_COMMON_RTL = $(shell cat rtl/xrt_common.f rtl/xrt_macros_sim.f)

.PHONY: test-fp test-common

UNIT_TESTS += test-fp test-common

$(UNIT_BUILD)/fp/%/sim: dv/unit/fp/tb_%.sv dv/unit/fp/fp_ref.c $(UNIT_FP_RTL) rtl/xrt_fp.f
	@mkdir -p $(@D)
	$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) --top-module tb_$* -Mdir $(@D) -o sim \
	  -f rtl/xrt_fp.f $< dv/unit/fp/fp_ref.c

$(UNIT_BUILD)/common/%/sim: dv/unit/common/tb_%.sv dv/unit/common/%_harness.sv $(UNIT_COMMON_RTL)
	@mkdir -p $(@D)
	$(UNIT_VERILATOR) $(UNIT_VERILATOR_FLAGS) --top-module tb_$* -Mdir $(@D) -o sim \
	  -f rtl/xrt_common.f -f rtl/xrt_macros_sim.f dv/unit/common/$*_harness.sv $<

test-fp: $(foreach test,$(UNIT_FP_TESTS),$(UNIT_BUILD)/fp/$(test)/sim)
	@set -e; for test in $(UNIT_FP_TESTS); do \
	  $(UNIT_BUILD)/fp/$$test/sim $(UNIT_RUN_FLAGS) $(call cov_file,fp_$$test); \
	done

test-common: $(foreach test,$(UNIT_COMMON_TESTS),$(UNIT_BUILD)/common/$(test)/sim)
	@set -e; for test in $(UNIT_COMMON_TESTS); do \
	  $(UNIT_BUILD)/common/$$test/sim $(UNIT_RUN_FLAGS) $(call cov_file,common_$$test); \
	done

# One FP module's test alone, for example test-fp-fp_add
test-fp-%: $(UNIT_BUILD)/fp/%/sim
	$< $(UNIT_RUN_FLAGS) $(call cov_file,fp_$*)
