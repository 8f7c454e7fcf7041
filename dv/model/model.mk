# PROTOCOL MODELS

MODEL_DIR    := dv/model
MODEL_BUILD  := build/model
MODELS       := xrt_fetch_msg xrt_fetch_pipe xrt_fetch_pipe_regs3 xrt_stack
MODEL_LIMIT  := 300

RUMUR        ?= rumur
MODEL_THREADS ?= 2
RUMUR_FLAGS  := --deadlock-detection stuck --threads $(MODEL_THREADS)
MODEL_CC     ?= cc
MODEL_CFLAGS := -O2 -mcx16

MODEL_BINS   := $(addprefix $(MODEL_BUILD)/,$(MODELS))

.PHONY: model model-run
model: model-run

model-run: $(MODEL_BINS)
	@status=0; \
	for m in $(MODELS); do \
	  start=$$(date +%s); \
	  timeout $(MODEL_LIMIT) ./$(MODEL_BUILD)/$$m > $(MODEL_BUILD)/$$m.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q "No error found" $(MODEL_BUILD)/$$m.log; then \
	    echo "$$m: pass in $$secs s, $$(grep -o '[0-9]* states' $(MODEL_BUILD)/$$m.log | tail -1)"; \
	  else \
	    tail -60 $(MODEL_BUILD)/$$m.log; \
	    if [ $$rc -eq 124 ]; then echo "$$m: FAIL, ran past $(MODEL_LIMIT) s"; \
	    else echo "$$m: FAIL (exit $$rc), see $(MODEL_BUILD)/$$m.log"; fi; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# The pipeline model again with three miss registers and one lookup per ray,
# the smallest size at which a walk, a pending walk and a third complete
# register meet on the two line buffers.
PIPE_REGS3 := -e 's/^  REGS: 2;/  REGS: 3;/' -e 's/^  LINES: 2;/  LINES: 3;/' \
              -e 's/^  LOOKUPS: 2;/  LOOKUPS: 1;/'

$(MODEL_BUILD)/xrt_fetch_pipe_regs3.m: $(MODEL_DIR)/xrt_fetch_pipe.m
	@mkdir -p $(MODEL_BUILD)
	sed $(PIPE_REGS3) $< > $@
	@test $$(grep -c -E '^  (REGS|LINES): 3;|^  LOOKUPS: 1;' $@) -eq 3 || { echo "$@: constants not found"; rm -f $@; exit 1; }

$(MODEL_BUILD)/xrt_fetch_pipe_regs3.c: $(MODEL_BUILD)/xrt_fetch_pipe_regs3.m
	@command -v $(RUMUR) > /dev/null || { echo "rumur not found (apt package rumur)"; exit 1; }
	$(RUMUR) --quiet $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@command -v $(RUMUR) > /dev/null || { echo "rumur not found (apt package rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --quiet $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BINS): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread
