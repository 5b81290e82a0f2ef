ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit_rq
JOBS ?= 2
VERILATOR ?= verilator
SEEDS ?= 1 2 3

RTL := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/rsd_rq.f)) $(ROOT)/rtl/rsd_ram_1r1w.v
SOURCES := $(ROOT)/dv/unit/rq/tb_rq.sv $(ROOT)/dv/bind/rsd_rq_checker.sv $(ROOT)/dv/bind/rsd_rq_buf_checker.sv $(RTL)
FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -I$(ROOT)/rtl/include --top-module tb_rq \
  -MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og"

DIRECTED_8 := o1 o3 age_hold age_count reserve_depth reserve_max rmw_first partial_stream read_stream
DIRECTED_32 := o1 o2 o3 age_hold age_count reserve_depth reserve_max rmw_first partial_stream read_stream
RANDOM := random random_partial random_spread random_reserve

.PHONY: run build clean

run: build
	@fail=0; \
	for test in $(DIRECTED_8); do \
	  $(BUILD)/depth8/Vtb_rq +TEST=$$test +SEED=1 > $(BUILD)/$$test.d8.log 2>&1 || fail=1; \
	  grep -E "^(PASS|FAIL)" $(BUILD)/$$test.d8.log || { echo "FAIL $$test: no verdict at depth 8"; fail=1; }; \
	done; \
	for test in $(DIRECTED_32); do \
	  $(BUILD)/depth32/Vtb_rq +TEST=$$test +SEED=1 > $(BUILD)/$$test.d32.log 2>&1 || fail=1; \
	  grep -E "^(PASS|FAIL)" $(BUILD)/$$test.d32.log || { echo "FAIL $$test: no verdict at depth 32"; fail=1; }; \
	done; \
	for depth in 8 32; do for test in $(RANDOM); do for seed in $(SEEDS); do \
	  $(BUILD)/depth$$depth/Vtb_rq +TEST=$$test +SEED=$$seed > $(BUILD)/$$test.d$$depth.s$$seed.log 2>&1 || fail=1; \
	  grep -E "^(PASS|FAIL)" $(BUILD)/$$test.d$$depth.s$$seed.log | sed "s/$$/ (depth $$depth, seed $$seed)/" || \
	    { echo "FAIL $$test: no verdict at depth $$depth seed $$seed"; fail=1; }; \
	done; done; done; \
	exit $$fail

build: $(BUILD)/depth8/Vtb_rq $(BUILD)/depth32/Vtb_rq

$(BUILD)/depth%/Vtb_rq: $(SOURCES)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(FLAGS) -GQUEUE_DEPTH=$* -Mdir $(BUILD)/depth$* $(SOURCES) > $(BUILD)/build_depth$*.log 2>&1 || \
	  { tail -20 $(BUILD)/build_depth$*.log; exit 1; }

clean:
	rm -rf $(BUILD)
