# PROTOCOL MODELS

MODEL_DIR    := dv/model
MODEL_BUILD  := build/model
MODELS       := xrt_fetch_msg xrt_fetch_msg_records xrt_fetch_msg_motion xrt_fetch_msg_shapes \
                xrt_fetch_pipe xrt_fetch_pipe_regs3 xrt_fetch_pipe_records xrt_fetch_pipe_records4 \
                xrt_fetch_pipe_shapes xrt_stack xrt_stack_wide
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

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@command -v $(RUMUR) > /dev/null || { echo "rumur not found (apt package rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --quiet $(RUMUR_FLAGS) --output $@ $<

# Further sizes of a model are made from its file by setting constants. The
# build fails if a constant is not found.
define derived_model
$(MODEL_BUILD)/$(1).m: $(MODEL_DIR)/$(2).m
	@mkdir -p $(MODEL_BUILD)
	cp $$< $$@.tmp
	@for setting in $(3); do \
	  name=$$$${setting%=*}; value=$$$${setting#*=}; \
	  sed -i "s/^  $$$$name: [0-9]*;/  $$$$name: $$$$value;/" $$@.tmp; \
	  grep -q "^  $$$$name: $$$$value;" $$@.tmp \
	    || { echo "$$@: constant $$$$name not set"; rm -f $$@.tmp; exit 1; }; \
	done
	mv $$@.tmp $$@
endef

$(eval $(call derived_model,xrt_fetch_msg_records,xrt_fetch_msg,LINES=2 LOOKUPS=1 RECORDS=1))
$(eval $(call derived_model,xrt_fetch_msg_motion,xrt_fetch_msg,MOTIONS=1))
$(eval $(call derived_model,xrt_fetch_msg_shapes,xrt_fetch_msg,LINES=1 REGS=3 LOOKUPS=1 RECORDS=1 MOTIONS=1))
$(eval $(call derived_model,xrt_fetch_pipe_regs3,xrt_fetch_pipe,REGS=3 LINES=3 LOOKUPS=1))
$(eval $(call derived_model,xrt_fetch_pipe_records,xrt_fetch_pipe,REGS=3 LOOKUPS=1 RECORDS=1))
$(eval $(call derived_model,xrt_fetch_pipe_records4,xrt_fetch_pipe,RAYS=4 REGS=3 LOOKUPS=1 COMPLETION=0 \
  RECORDS=1 WHOLES=0 MAX_WAYS=1))
$(eval $(call derived_model,xrt_fetch_pipe_shapes,xrt_fetch_pipe,REGS=3 LINES=1 LOOKUPS=1 RECORDS=1 \
  MOTIONS=1))
$(eval $(call derived_model,xrt_stack_wide,xrt_stack,HALF=3 MAX_DEPTH=9 PUSH_MAX=2 MARKS=1))

$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m
	@command -v $(RUMUR) > /dev/null || { echo "rumur not found (apt package rumur)"; exit 1; }
	$(RUMUR) --quiet $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BINS): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread
