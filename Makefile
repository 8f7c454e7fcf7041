# Exuma-RTU build, lint and test targets. Run from the repository root.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := xrt_top
RTL_F := rtl/xrt_top.f
SIM_F := rtl/xrt_macros_sim.f
VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_FLAGS := -Wall --assert --timing -j $(JOBS) -O2 --x-assign unique --x-initial unique
CFLAGS_DPI := -O2 -ffp-contract=off -fno-fast-math

UNIT_TESTS :=
TOP_TESTS :=

include tools/tools.mk
-include dv/unit/unit.mk
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/tb.mk
-include dv/model/model.mk

.PHONY: ci lint test elab coverage formal mutants model synth pnr clean

# CI
ci: lint test elab mutants

# LINT
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(SIM_F) -f $(RTL_F)
	$(SLANG) --quiet --top $(TOP) -f $(SIM_F) -f $(RTL_F)

# TESTS
# Every test runs even after a failure, and the last line counts them.
test:
	@pass=0; fail=0; failed=""; \
	for t in $(UNIT_TESTS) $(TOP_TESTS); do \
	  if $(MAKE) --no-print-directory $$t; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); failed="$$failed $$t"; fi; \
	done; \
	[ -z "$$failed" ] || echo "failed targets:$$failed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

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

coverage formal pnr:
	@echo "$@: not set up in this release, see the known issues in README.md"; exit 1

clean:
	rm -rf $(BUILD)
