SHELL := /bin/bash

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit_ref
JOBS ?= 2
RTL := $(ROOT)/rtl/rsd_ref.v
BENCH := tb_ref.sv
TESTS := ticks pull_in forced_hit fallback self_refresh debt_limit random priority busy_pref rate_step sr_race \
	srx_restart overrun temp_low long_rrefd
SEEDS := 1 2

# The smallest and the largest bank count, each with its own queue depth.
CONFIGS := b16 b48
b16_PARAMS := -GNUM_BANKS=16 -GQUEUE_DEPTH=8
b48_PARAMS := -GNUM_BANKS=48 -GQUEUE_DEPTH=32

# The RTL is linted on its own with -Wall, so lint and style warnings are off for the bench.
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og" \
	-I$(ROOT)/rtl/include --top-module tb_ref

.PHONY: run build clean

# Each Verilator build already uses two jobs.
.NOTPARALLEL:

build: $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vtb_ref)

$(BUILD)/%/Vtb_ref: $(RTL) $(BENCH) $(ROOT)/rtl/include/rsd_defs.vh $(ROOT)/rtl/include/rsd_timing.vh
	@mkdir -p $(@D)
	verilator $(VFLAGS) $($*_PARAMS) --Mdir $(BUILD)/$* -o Vtb_ref $(RTL) $(BENCH)

run: build
	@status=0; \
	for config in $(CONFIGS); do \
	  for test in $(TESTS); do \
	    for seed in $(SEEDS); do \
	      log=$(BUILD)/$$config/$$test.$$seed.log; \
	      $(BUILD)/$$config/Vtb_ref +test=$$test +seed=$$seed +verilator+rand+reset+2 \
	        +verilator+seed+$$seed > $$log 2>&1; rc=$$?; \
	      grep -E "^(PASS|FAIL) " $$log | sed "s/$$/ ($$config, seed $$seed)/"; \
	      if [ $$rc -ne 0 ] || ! grep -q "^PASS $$test" $$log; then \
	        grep -q "^FAIL " $$log || echo "FAIL $$test: simulation ended without a result ($$config, seed $$seed)"; \
	        tail -5 $$log; status=1; \
	      fi; \
	    done; \
	  done; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
