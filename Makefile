# Exuma-RTU build, lint and test targets. Run from the repository root.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := xrt_top
RTL_F := rtl/xrt_top.f
SIM_F := rtl/xrt_macros_sim.f
VERILATOR ?= verilator
SLANG ?= slang
# The unit models compile at -O1, and their run-once code at -O0. On the box
# pipe this halves the compile and runs no slower than -O2. Every model file
# is compiled on its own, so a mutant's copy recompiles only the files that
# its line changes. CFLAGS_DPI carries no -O level because it would override
# these for the model files.
VERILATOR_FLAGS := -Wall --assert --timing -j $(JOBS) -O2 --x-assign unique --x-initial unique --output-groups 0 \
                   -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
CFLAGS_DPI := -ffp-contract=off -fno-fast-math

UNIT_TESTS :=
TOP_TESTS :=

# Instrumented builds for make coverage
# Every instrumented run names its own data file in COV_DIR, because the runs
# share one working folder and run side by side.
COVERAGE ?= 0
COV_DIR ?= $(abspath $(BUILD))/dat
ifeq ($(COVERAGE),1)
COV_FLAGS := --coverage-line --coverage-user
VERILATOR_FLAGS += $(COV_FLAGS)
$(shell mkdir -p $(COV_DIR))
endif
cov_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DIR)/$(1).dat)

# Sub-makes take the job limit of the make that runs them, or JOBS.
PARALLEL = $(if $(findstring jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

# COMPILER CACHE
# Every simulator build compiles the same runtime library, so ccache, where it
# is installed, keeps one copy for all builds, the mutant copies included.
# Paths inside the tree are hashed relative to its root, so a copy of the tree
# finds the objects of every model file that its mutant leaves unchanged.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif

include tools/tools.mk
-include dv/unit/unit.mk
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/tb.mk
-include dv/model/model.mk
include dv/formal/formal.mk
include tools/pnr.mk

# The unit makefiles expand VERILATOR_FLAGS as they are read, the other two later.
ifeq ($(COVERAGE),1)
UNIT_VERILATOR_FLAGS += $(COV_FLAGS)
TB_VFLAGS += $(COV_FLAGS)
endif

.PHONY: ci lint test elab coverage formal mutants build-check model synth clean

# CI
# The checks run side by side under one job limit, each into its own log, and
# the logs are shown whole once all have finished. The top-level build and
# cases of the coverage check are the longest chain, so coverage starts first,
# and the proofs and mutants run at a lower priority on the cores that it
# leaves idle.
CI_CHECKS := lint elab coverage formal mutants build-check
CI_LOW_PRIORITY := formal mutants
CI_LOGS := $(BUILD)/ci
ci:
	@rm -rf $(CI_LOGS); mkdir -p $(CI_LOGS)
	@$(MAKE) --no-print-directory $(PARALLEL) $(addprefix $(CI_LOGS)/,$(addsuffix .rc,$(filter coverage,$(CI_CHECKS)) $(filter-out coverage,$(CI_CHECKS))))
	@pass=0; fail=0; \
	for check in $(CI_CHECKS); do \
	  echo "==== $$check ($$(cut -d' ' -f2 $(CI_LOGS)/$$check.rc 2>/dev/null) s)"; \
	  cat $(CI_LOGS)/$$check.log; \
	  if [ "$$(cut -d' ' -f1 $(CI_LOGS)/$$check.rc 2>/dev/null)" = 0 ]; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "==== $$check FAILED"; fi; \
	done; \
	echo "ci: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# One target into its own log, with its exit code and run time in NAME.rc
define logged_run
@start=$$(date +%s); $(PRIORITY) $(MAKE) --no-print-directory $* > $(@D)/$*.log 2>&1; \
echo "$$? $$(($$(date +%s) - start))" > $@
endef

$(CI_LOGS)/%.rc: PRIORITY = $(if $(filter $*,$(CI_LOW_PRIORITY)),nice -n 10)

# The build check compares the plain build with the case logs that the
# coverage check leaves, so it waits for them.
$(CI_LOGS)/build-check.rc: $(CI_LOGS)/coverage.rc
$(CI_LOGS)/build-check.rc: export BC_INSTR_LOGS = $(abspath $(COV_BUILD)/tb)
$(CI_LOGS)/%.rc:
	$(logged_run)

# LINT
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(SIM_F) -f $(RTL_F)
	$(SLANG) --quiet --top $(TOP) -f $(SIM_F) -f $(RTL_F)

# TESTS
# The tests run side by side, each into its own log, and every test runs even
# after a failure. The logs are printed in the order of the lists, and the last
# line counts the tests. The top-level tests start first because their build
# takes longest, and the longest unit tests follow, so that every unit test
# has ended and left its job slot to the cases soon after that build.
TEST_LOGS := $(BUILD)/tests
TEST_FIRST := test-stack test-sched test-box test-bin test-fp test-intake test-trav
TEST_ORDER = $(TOP_TESTS) $(filter $(UNIT_TESTS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(UNIT_TESTS))
test:
	@rm -rf $(TEST_LOGS); mkdir -p $(TEST_LOGS)
	@$(MAKE) --no-print-directory $(PARALLEL) $(addprefix $(TEST_LOGS)/,$(addsuffix .rc,$(TEST_ORDER)))
	@pass=0; fail=0; failed=""; \
	for t in $(UNIT_TESTS) $(TOP_TESTS); do \
	  echo "---- $$t ($$(cut -d' ' -f2 $(TEST_LOGS)/$$t.rc 2>/dev/null) s)"; \
	  cat $(TEST_LOGS)/$$t.log; \
	  if [ "$$(cut -d' ' -f1 $(TEST_LOGS)/$$t.rc 2>/dev/null)" = 0 ]; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); failed="$$failed $$t"; fi; \
	done; \
	[ -z "$$failed" ] || echo "failed targets:$$failed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

$(TEST_LOGS)/%.rc:
	$(logged_run)

# STRUCTURAL CHECKS
elab:
	$(ELAB_CMD)

# MUTANTS
mutants:
	dv/mutants/run_mutants.sh

# PROTOCOL MODELS (outside CI)
model: model-run

# SYNTHESIS (outside CI)
SYNTH_TOP ?= xrt_top
synth:
	mkdir -p $(BUILD)/synth
	set -o pipefail; $(SYNTH_CMD) 2>&1 | tee $(BUILD)/synth/$(SYNTH_TOP).log
	syn/report.sh $(BUILD)/synth/$(SYNTH_TOP).log

# COVERAGE
# Every test of make test runs instrumented, and the merged result is checked
# against the goals, the exclusion list and the test plan's cover points.
COV_BUILD := $(BUILD)/cov
coverage:
	rm -rf $(COV_BUILD)/dat $(COV_BUILD)/tb/*.dat
	mkdir -p $(COV_BUILD)/dat
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 BUILD=$(COV_BUILD) COV_DIR=$(abspath $(COV_BUILD)/dat) || status=1; \
	python3 dv/coverage/coverage.py --dir $(COV_BUILD)/dat --dir $(COV_BUILD)/tb --exclude dv/coverage/exclusions.txt \
	  --plan doc/test_plan.rst --known dv/tests/known_issues.txt --missed $(COV_BUILD)/missed.txt || status=1; \
	exit $$status

# PROOFS
formal: formal-proofs

# LAYOUT (outside CI): pnr, gate-test and gate-reset come from the tools include.

clean:
	rm -rf $(BUILD)
