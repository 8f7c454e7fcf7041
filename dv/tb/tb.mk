TB_BUILD ?= $(or $(BUILD),build)/tb
TB_RTL_F ?= rtl/xrt_top.f
TB_MACROS_F ?= rtl/xrt_macros_sim.f
TB_CASES_DIR := dv/tests/cases
TB_KNOWN := dv/tests/known_issues.txt

TOP_TESTS += test-top
TB_CASES ?= blas_opaque blas_random zero_dir_planes ancestor_loop bad_rays window_fault \
            axi_read_error axi_error_any watertight resume_evicted tlas_opaque tlas_random nested_instance \
            reset_traffic malformed_mix deep_stack latency spill_write_error spill_write_late stack_fill_error \
            chain_write_end chain_write_log chain_fill_end chain_fill_log chain_fill_drop \
            loop_push1_limit1000 loop_push1_limit4096 loop_push3_limit1000 loop_push3_limit4096 \
            deep_overflow deep_overflow_blas window_spill_deep window_spill_blas window_spill_all \
            window_spill_limit window_spill_read window_spill_tlas window_spill_open \
            wide_blas_opaque wide_blas_random wide_planes wide_tlas_fp32_blas wide_blas_fp32_tlas \
            wide_mixed_blas wide_mixed_tlas wide_bad_nodes wide_bad_tlas wide_inverted wide_window_fault \
            wide_ancestor_loop wide_loop_push7_limit1000 wide_loop_push7_limit4096 wide_deep_stack \
            wide_deep_tlas wide_deep_overflow wide_deep_overflow_blas wide_resume_evicted wide_reset_traffic \
            motion_random motion_turn motion_mirror motion_mirror_half motion_bad_m1 motion_wide_tlas \
            motion_fp32_tlas motion_line_share motion_resume_evicted motion_axi_error motion_reset_traffic \
            bad_time_mix motion_latency \
            orient_mixed orient_rotations orient_thin orient_motion orient_bad_nodes orient_reset_traffic \
            orient_resume_evicted orient_planes \
            bin_off_random bin_octant_random bin_backpressure bin_reset_traffic bin_writes bin_one_cell \
            bin_every_cell bin_malformed window_after_accept \
            bin_order_cell bin_order_octant bin_order_skip bin_order_writes bin_order_reset \
            reread_limit2 reread_limit3 reread_limit4 reread_limit_tlas reread_limit_blas reread_limit_wide
TB_TARGET_CASES ?= bench bench_malformed bench_wide bench_motion bench_thin bench_thin_aabb bench_off \
                   bench_bounce bench_bounce_off
TB_BENCH ?= bench_blas bench bench_malformed bench_wide bench_motion bench_thin bench_thin_aabb bench_off \
            bench_bounce bench_bounce_off
# scenes for the model self-check alone
TB_MODEL_CASES ?= model_motion_mixed model_motion_turn model_motion_mirror model_motion_share model_motion_wide \
                  model_motion_bad_m1

VERILATOR ?= verilator
TB_VERILATOR_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TB_CC := gcc
TB_CFLAGS := -std=gnu11 -O2 -g -Wall -Wextra -ffp-contract=off $(if $(TB_RING_ONLY),-DXRT_RING_ONLY)
TB_REF_SRC := dv/ref/xrt_ref.c dv/ref/xrt_scene.c
TB_C_SRC := $(TB_REF_SRC) dv/tb/xrt_tb_dpi.c dv/tb/xrt_tb_regs.c
TB_SV := dv/tb/tb_sva.sv dv/tb/tb_latency.sv dv/tb/tb_waits.sv dv/tb/tb_reads.sv dv/tb/tb_top.sv
TB_SV += dv/tb/tb_cover.sv
TB_SV += dv/tb/tb_turns.sv
# The C++ files are compiled one by one, not grouped, so that the build spreads
# over the job limit. Code that runs once (constructors, initial values and
# the coverage point table, a single function of over 13,000 lines in the
# instrumented build) is compiled without optimisation, which takes minutes
# off its compile.
TB_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j $(or $(JOBS),8) --top-module tb_top \
             --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
             -O2 --output-split 20000 --output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
             -Mdir $(TB_BUILD)/obj --coverage-user

.PHONY: test-top test-top-four-state bench ref-test tb-build tb-force

$(TB_BUILD)/libxrtdpi.a: $(TB_C_SRC) dv/ref/xrt_ref.h dv/ref/xrt_scene.h sw/xrt_regs.h
	mkdir -p $(TB_BUILD)
	$(TB_CC) $(TB_CFLAGS) -c dv/ref/xrt_ref.c -o $(TB_BUILD)/xrt_ref.o
	$(TB_CC) $(TB_CFLAGS) -c dv/ref/xrt_scene.c -o $(TB_BUILD)/xrt_scene.o
	$(TB_CC) $(TB_CFLAGS) -Idv/ref -I$(TB_VERILATOR_ROOT)/include/vltstd \
	  -c dv/tb/xrt_tb_dpi.c -o $(TB_BUILD)/xrt_tb_dpi.o
	$(TB_CC) $(TB_CFLAGS) -Isw -c dv/tb/xrt_tb_regs.c -o $(TB_BUILD)/xrt_tb_regs.o
	ar rcs $@ $(TB_BUILD)/xrt_ref.o $(TB_BUILD)/xrt_scene.o $(TB_BUILD)/xrt_tb_dpi.o \
	  $(TB_BUILD)/xrt_tb_regs.o

# The binary is removed first because Verilator skips an identical run and
# its own makefile does not see the DPI library, so a model change would
# otherwise never be linked in.
$(TB_BUILD)/obj/Vtb_top: $(TB_BUILD)/libxrtdpi.a $(TB_SV) $(wildcard rtl/*.sv rtl/*.f rtl/macros/*.sv)
	rm -f $@
	$(VERILATOR) $(TB_VFLAGS) -f $(TB_RTL_F) -f $(TB_MACROS_F) $(TB_SV) \
	  -LDFLAGS "$(abspath $(TB_BUILD)/libxrtdpi.a) -lm"

tb-build: $(TB_BUILD)/obj/Vtb_top

$(TB_BUILD)/xrt_ref_test: $(TB_REF_SRC) dv/ref/xrt_ref_test.c dv/ref/xrt_ref.h dv/ref/xrt_scene.h
	mkdir -p $(TB_BUILD)
	$(TB_CC) $(TB_CFLAGS) $(TB_REF_SRC) dv/ref/xrt_ref_test.c -lm -o $@

$(TB_BUILD)/xrt_cache_sim: $(TB_REF_SRC) dv/ref/xrt_cache_sim.c dv/ref/xrt_ref.h dv/ref/xrt_scene.h
	mkdir -p $(TB_BUILD)
	$(TB_CC) $(TB_CFLAGS) $(TB_REF_SRC) dv/ref/xrt_cache_sim.c -lm -o $@

ref-test: $(TB_BUILD)/xrt_ref_test
	$(TB_BUILD)/xrt_ref_test $(addprefix $(TB_CASES_DIR)/,$(addsuffix .cfg,$(TB_CASES) $(TB_BENCH) $(TB_MODEL_CASES)))

# CASE RUNS
# The cases run side by side, longest first, and are reported in list order.
TB_LONG_CASES := deep_stack bench_thin_aabb wide_deep_stack bench_motion bench bench_off bench_malformed bench_thin \
                 bench_wide loop_push1_limit4096 loop_push3_limit4096 motion_latency wide_loop_push7_limit4096 \
                 bench_bounce wide_deep_tlas spill_write_late window_spill_tlas spill_write_error window_after_accept \
                 orient_rotations stack_fill_error bench_bounce_off bin_writes orient_resume_evicted resume_evicted \
                 motion_resume_evicted bin_backpressure blas_opaque wide_resume_evicted
TB_RUN_ORDER = $(filter $(TB_CASES) $(TB_TARGET_CASES),$(TB_LONG_CASES)) \
               $(filter-out $(TB_LONG_CASES),$(TB_CASES) $(TB_TARGET_CASES))
TB_STATUS = $(addprefix $(TB_BUILD)/,$(addsuffix .status,$(TB_RUN_ORDER)))

$(TB_BUILD)/%.status: $(TB_BUILD)/obj/Vtb_top tb-force
	@sh dv/tb/run_top.sh --run $(TB_BUILD) $*

tb-force:

# The model's self-test needs no simulator, so it runs beside the build
.PHONY: test-top-ref
test-top-ref: $(TB_BUILD)/xrt_ref_test
	$(TB_BUILD)/xrt_ref_test $(addprefix $(TB_CASES_DIR)/,$(addsuffix .cfg,$(TB_CASES) $(TB_MODEL_CASES)))

test-top: $(TB_BUILD)/obj/Vtb_top test-top-ref
	@rm -f $(TB_STATUS)
	@$(MAKE) --no-print-directory $(PARALLEL) $(TB_STATUS)
	TB_COVER_CHECK=1 sh dv/tb/run_top.sh --report $(TB_BUILD) $(TB_KNOWN) $(TB_CASES) $(TB_TARGET_CASES)

bench: $(TB_BUILD)/obj/Vtb_top $(TB_BUILD)/xrt_cache_sim
	$(TB_BUILD)/xrt_cache_sim --inst=none --inst-half --mshr=128 --loop=100 $(TB_CASES_DIR)/bench.cfg
	$(TB_BUILD)/xrt_cache_sim --inst=none --inst-half --mshr=128 --loop=100 $(TB_CASES_DIR)/bench_wide.cfg
	$(TB_BUILD)/xrt_cache_sim --inst=none --inst-half --strict-merge --mshr=128 --loop=100 $(TB_CASES_DIR)/bench_motion.cfg
	sh dv/tb/run_top.sh $(TB_BUILD) $(TB_KNOWN) $(TB_BENCH)
	grep '^READS' $(TB_BUILD)/bench.log
	grep '^READS' $(TB_BUILD)/bench_wide.log
	grep '^READS' $(TB_BUILD)/bench_motion.log

# BINNING STUDY
# Rows of the binning study in the cache model, under the read policy of bench
TB_BIN_POLICY := --inst=none --inst-half --mshr=128 --loop=100
TB_BIN_CELL_EXPS ?= -2 -1 0 1 2 3 4 5
TB_BIN_ROWS := "" $(foreach depth,256 512,"--bin=off --bin-depth=$(depth)" \
                 $(foreach mode,cell cell-octant,$(foreach exp,$(TB_BIN_CELL_EXPS),$(foreach skip,0 8 15, \
                 "--bin=$(mode) --bin-cell-exp=$(exp) --bin-skip=$(skip) --bin-depth=$(depth)"))))

.PHONY: bin-study
bin-study: $(TB_BUILD)/xrt_cache_sim
	@set -e; for case in bench bench_bounce; do for row in $(TB_BIN_ROWS); do \
	  $(TB_BUILD)/xrt_cache_sim $(TB_BIN_POLICY) $$row $(TB_CASES_DIR)/$$case.cfg > $(TB_BUILD)/bin_study.log; \
	  grep '^BIN' $(TB_BUILD)/bin_study.log; \
	done; done

# The four-state run takes the testbench sources of the two-state build.
test-top-four-state: $(TB_BUILD)/xrt_ref_test
	mkdir -p $(TB_BUILD)/four_state
	TB_SIM=four_state FOUR_STATE_SIM="$(FOUR_STATE_SIM)" TB_SV="$(TB_SV)" TB_C_SRC="$(TB_C_SRC)" \
	  sh dv/tb/run_top.sh $(TB_BUILD)/four_state $(TB_KNOWN) $(TB_CASES)

# BUILD CHECK
# The cases run in the plain testbench of make test and in the instrumented one
# of make coverage, and every line that they print must agree. Between them
# they reach each place where the testbench draws random numbers, longest
# first. With BC_INSTR_LOGS naming the logs of a finished make coverage
# (its tb folder), only the plain side is built and run. Without it, never run
# this beside make coverage, because both would build the instrumented
# testbench in the same folder.
BC_CASES ?= bench_malformed bin_writes spill_write_late resume_evicted motion_random orient_mixed \
            bin_reset_traffic malformed_mix motion_reset_traffic reset_traffic orient_reset_traffic \
            wide_reset_traffic axi_read_error wide_blas_random
BC_COV_BUILD ?= $(or $(BUILD),build)/cov
BC_INSTR_LOGS ?=
BC_DIR := $(or $(BUILD),build)/build_check
BC_SIDES := plain $(if $(BC_INSTR_LOGS),,instrumented)
BC_RUNS := $(foreach case,$(BC_CASES),$(foreach side,$(BC_SIDES),$(BC_DIR)/$(side)/$(case).status))

.PHONY: build-check

# Each side runs in a folder of its own, beside a link to its build, so that
# no log or coverage data file of make test or make coverage is touched.
build-check: $(TB_BUILD)/obj/Vtb_top
	$(if $(BC_INSTR_LOGS),,$(MAKE) --no-print-directory tb-build COVERAGE=1 BUILD=$(BC_COV_BUILD))
	@rm -rf $(BC_DIR); mkdir -p $(addprefix $(BC_DIR)/,$(BC_SIDES))
	@ln -s $(abspath $(TB_BUILD)/obj) $(BC_DIR)/plain/obj
	$(if $(BC_INSTR_LOGS),,@ln -s $(abspath $(BC_COV_BUILD)/tb/obj) $(BC_DIR)/instrumented/obj)
	@$(MAKE) --no-print-directory $(PARALLEL) $(BC_RUNS)
	@sh dv/tb/build_check.sh $(BC_DIR)/plain $(or $(BC_INSTR_LOGS),$(BC_DIR)/instrumented) $(BC_CASES)

$(BC_DIR)/%.status: tb-force
	@sh dv/tb/run_top.sh --run $(@D) $(*F)
