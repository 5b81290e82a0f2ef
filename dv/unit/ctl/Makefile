SHELL := /bin/bash

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit_ctl
JOBS ?= 2
RTL := $(ROOT)/rtl/rsd_csr_age.v $(ROOT)/rtl/rsd_csr.v $(ROOT)/rtl/rsd_init.v
INCLUDES := $(addprefix $(ROOT)/rtl/include/,rsd_defs.vh rsd_timing.vh rsd_regs.vh)
BENCH := tb_ctl.sv
TESTS := registers errors counters strobes table_access init_default init_table init_skew update interval \
	ctrl_forced random service ctrl_hold phy_in_ctrl update_forced
SEEDS := 1 2

# The shipped size and the smallest tested size, with a short ID and row.
CONFIGS := full small
full_PARAMS := -GNUM_BANKS=48 -GQUEUE_DEPTH=32 -GAXI_ID_W=8 -GROW_W=15
small_PARAMS := -GNUM_BANKS=16 -GQUEUE_DEPTH=8 -GAXI_ID_W=4 -GROW_W=14

# The RTL is linted on its own with -Wall, so lint and style warnings are off for the bench.
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og" \
	-I$(ROOT)/rtl/include --top-module tb_ctl

.PHONY: run build clean

# Each Verilator build already uses two jobs.
.NOTPARALLEL:

build: $(foreach config,$(CONFIGS),$(BUILD)/$(config)/Vtb_ctl)

$(BUILD)/%/Vtb_ctl: $(RTL) $(BENCH) $(INCLUDES)
	@mkdir -p $(@D)
	verilator $(VFLAGS) $($*_PARAMS) --Mdir $(BUILD)/$* -o Vtb_ctl $(RTL) $(BENCH)

run: build
	@status=0; \
	for config in $(CONFIGS); do \
	  for test in $(TESTS); do \
	    for seed in $(SEEDS); do \
	      log=$(BUILD)/$$config/$$test.$$seed.log; \
	      $(BUILD)/$$config/Vtb_ctl +test=$$test +seed=$$seed +verilator+rand+reset+2 \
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
