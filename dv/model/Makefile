ROOT    := $(abspath $(CURDIR)/../..)
BUILD   := $(ROOT)/build/model
RUMUR   ?= rumur
CC      ?= cc
TIMEOUT ?= 300

RUMUR_FLAGS := --deadlock-detection stuck --pack-state off --threads 2 --colour off
CFLAGS_MODEL := -O2 -mcx16

MODELS  := rsd_order rsd_order_r2 rsd_pipe
UNFIXED := $(basename $(notdir $(wildcard unfixed/*.sed)))

.SECONDARY:

.PHONY: all model unfixed clean $(MODELS:%=run-%) $(UNFIXED:%=broken-%)

all model: $(MODELS:%=run-%)

unfixed: $(UNFIXED:%=broken-%)

$(BUILD) $(BUILD)/unfixed:
	mkdir -p $@

# CORRECT MODELS

# rsd_order_r2 is rsd_order with three entries per queue and two reserved.
$(BUILD)/rsd_order_r2.m: rsd_order.m rsd_order_r2.sed | $(BUILD)
	sed -f rsd_order_r2.sed rsd_order.m > $@
	! cmp -s rsd_order.m $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS_MODEL) -o $@ $< -lpthread

# A time-out, a crash or a missing summary is a failure like any error.
$(MODELS:%=run-%): run-%: $(BUILD)/%
	@echo "checking $*"
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -A2 "State Space Explored" $(BUILD)/$*.log | tail -1 | sed 's/^[[:space:]]*/  /'; \
	echo "  wall $$((end - start)) s, exit $$rc"; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
	  echo "FAIL $*, see $(BUILD)/$*.log"; exit 1; \
	fi; \
	echo "PASS $*"

# UNFIXED RULES

# Each broken copy must differ from its model and must make rumur report an
# error or a deadlock. A copy that passes fails the target.
$(UNFIXED:%=broken-%): broken-%: $(BUILD)/rsd_order_r2.m | $(BUILD)/unfixed
	@model=$$(echo $* | sed 's/-.*//'); \
	source=$$model.m; [ -f $$source ] || source=$(BUILD)/$$model.m; \
	copy=$(BUILD)/unfixed/$*; \
	sed -f unfixed/$*.sed $$source > $$copy.m; \
	if cmp -s $$source $$copy.m; then echo "FAIL $*, rule not applied"; exit 1; fi; \
	$(RUMUR) $(RUMUR_FLAGS) --output $$copy.c $$copy.m || exit 1; \
	$(CC) $(CFLAGS_MODEL) -o $$copy $$copy.c -lpthread || exit 1; \
	timeout $(TIMEOUT) $$copy > $$copy.log 2>&1; rc=$$?; \
	first=$$(grep -m1 -E "^[[:space:]]*(Assertion failed|invariant|liveness property|deadlock)" $$copy.log | sed 's/^[[:space:]]*//; s/^Assertion failed: [^ ]* /assertion /'); \
	if [ $$rc -eq 1 ] && grep -q "error(s) found" $$copy.log; then \
	  echo "PASS $* fails as expected: $$first"; \
	else \
	  echo "FAIL $*, exit $$rc without the expected error, see $$copy.log"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
