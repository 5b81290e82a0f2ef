SHELL := /bin/bash

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit_sched
JOBS ?= 2
RTL := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/rsd_sched.f $(ROOT)/rtl/rsd_bank.f))
BENCH := sched_timing_checker.sv tb_sched.sv
CHECKER := $(ROOT)/dv/bind/rsd_sched_checker.sv $(ROOT)/dv/bind/rsd_sched_formal_props.sv \
  $(ROOT)/dv/bind/rsd_sched_hold_checker.sv $(ROOT)/dv/bind/rsd_sched_order_props.sv
TESTS := closed_random closed_hot closed_refresh closed_writes open_random open_refresh \
	adaptive_random adaptive_hot adaptive_stream adaptive_mixed open_stream_refresh \
	closed_blocked policy3_random urgent_hits_write urgent_hits_read \
	reset_traffic short_ras0 short_ras1 short_ras2 forced_burst rcd_livelock rcd_sweep late_act \
	urgent_rmw_order
SEEDS := 1 2

# Flops start from random values, so nothing may rely on an initial value.
# Full size and the smallest tested size (16 banks, depth 8).
CONFIGS := full small
full_PARAMS := -GNUM_BANKS=48 -GQUEUE_DEPTH=32
small_PARAMS := -GNUM_BANKS=16 -GQUEUE_DEPTH=8

# The RTL is linted on its own with -Wall, so lint and style warnings are off for the bench.
# Light C++ optimization halves the build of the full size and costs little run time.
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og" \
	-I$(ROOT)/rtl/include --top-module tb_sched

.PHONY: run build clean

# Each Verilator build already uses two jobs.
.NOTPARALLEL:

build: $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vtb_sched)

$(BUILD)/%/Vtb_sched: $(RTL) $(BENCH) $(CHECKER)
	@mkdir -p $(@D)
	verilator $(VFLAGS) $($*_PARAMS) --Mdir $(BUILD)/$* -o Vtb_sched $(RTL) $(CHECKER) $(BENCH)

run: build
	@status=0; \
	for config in $(CONFIGS); do \
	  for test in $(TESTS); do \
	    for seed in $(SEEDS); do \
	      log=$(BUILD)/$$config/$$test.$$seed.log; \
	      $(BUILD)/$$config/Vtb_sched +test=$$test +seed=$$seed +verilator+rand+reset+2 \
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
