FETCH_DIR := $(BUILD)/unit/fetch
FETCH_RTL := rtl/xrt_fp_pkg.sv rtl/xrt_pkg.sv rtl/xrt_mem_port.sv rtl/xrt_fetch_tags.sv \
	rtl/xrt_fetch_mshr.sv rtl/xrt_fetch_replay.sv rtl/xrt_fetch.sv
FETCH_RAMS ?= -f $(SIM_F) rtl/xrt_ram_1p.sv
FETCH_TB := dv/unit/fetch/tb_fetch.sv
# The testbench reads DUT internals for its coverage counters, and its models
# use blocking updates across always blocks on purpose.
FETCH_VFLAGS := $(VERILATOR_FLAGS) --binary --top-module tb_fetch -Wno-fatal -Wno-lint -Wno-style
FETCH_SMALL_TESTS := random stress errors overflow invalidate reset steal inst_jump inst_start install \
	error_same_line append_last install_line victim_hit stall_append urgent_miss record_merge \
	record_append record_hold record_error formats motion_shapes motion_hit motion_append motion_error \
	motion_collision
FETCH_DEFAULT_TESTS := random stress errors overflow steal inst_jump inst_start install formats \
	motion_collision
FETCH_SEEDS ?= 1 2 3
# With FAIL_FAST set the target stops at its first failing run (the mutant runs)
FAIL_FAST ?=
# Four-state runs from an unknown start, shorter
FETCH_FOUR_STATE_TESTS := stress errors install reset inst_jump

UNIT_TESTS += test-fetch

$(FETCH_DIR)/small/Vtb_fetch: $(FETCH_RTL) $(FETCH_TB)
	mkdir -p $(FETCH_DIR)/small
	$(VERILATOR) $(FETCH_VFLAGS) -Mdir $(FETCH_DIR)/small -o Vtb_fetch $(FETCH_RAMS) $(FETCH_RTL) $(FETCH_TB)

$(FETCH_DIR)/default/Vtb_fetch: $(FETCH_RTL) $(FETCH_TB)
	mkdir -p $(FETCH_DIR)/default
	$(VERILATOR) $(FETCH_VFLAGS) +define+FETCH_TB_DEFAULT -Mdir $(FETCH_DIR)/default -o Vtb_fetch \
		$(FETCH_RAMS) $(FETCH_RTL) $(FETCH_TB)

.PHONY: test-fetch
test-fetch: $(FETCH_DIR)/small/Vtb_fetch $(FETCH_DIR)/default/Vtb_fetch
	@fail=0; \
	for t in $(FETCH_SMALL_TESTS); do for s in $(FETCH_SEEDS); do \
	  if $(FETCH_DIR)/small/Vtb_fetch +test=$$t +verilator+seed+$$s +verilator+rand+reset+2 \
	    $(call cov_file,fetch_small_$${t}_$${s}) \
	    > $(FETCH_DIR)/small_$${t}_$${s}.log 2>&1; then echo "fetch small $$t seed $$s: pass"; \
	  else echo "fetch small $$t seed $$s: FAIL, see $(FETCH_DIR)/small_$${t}_$${s}.log"; fail=1; [ -z "$(FAIL_FAST)" ] || exit 1; fi; \
	done; done; \
	for t in $(FETCH_DEFAULT_TESTS); do \
	  if $(FETCH_DIR)/default/Vtb_fetch +test=$$t +verilator+seed+1 +verilator+rand+reset+2 \
	    $(call cov_file,fetch_default_$${t}) \
	    > $(FETCH_DIR)/default_$${t}.log 2>&1; then echo "fetch default $$t: pass"; \
	  else echo "fetch default $$t: FAIL, see $(FETCH_DIR)/default_$${t}.log"; fail=1; [ -z "$(FAIL_FAST)" ] || exit 1; fi; \
	done; \
	for t in $(FETCH_FOUR_STATE_TESTS); do \
	  if $(FOUR_STATE_SIM) $(FETCH_DIR)/four_state tb_fetch 1 $(FETCH_RAMS) $(FETCH_RTL) $(FETCH_TB) +test=$$t +picks=5000 \
	    > $(FETCH_DIR)/four_state_$${t}.log 2>&1 && grep -q PASSED $(FETCH_DIR)/four_state_$${t}.log; \
	  then echo "fetch four-state $$t: pass"; \
	  else echo "fetch four-state $$t: FAIL, see $(FETCH_DIR)/four_state_$${t}.log"; fail=1; [ -z "$(FAIL_FAST)" ] || exit 1; fi; \
	done; \
	exit $$fail
