SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:

# Jobs run in parallel and their output is kept whole, so CI logs stay readable.
JOBS ?= $(shell nproc)
VERILATOR_JOBS ?=
VERILATOR_FLAGS ?=
MAKEFLAGS += -j$(JOBS) --output-sync=target --no-print-directory

BUILD := build
RTL_LIST := rtl/rsd_hbmc.f
TB_LIST := dv/tb/tb.f
TESTS_LIST := dv/tests/tests.list
TEST_LISTS := $(TESTS_LIST) dv/tests/ctrl_tests.list dv/tests/cases/cases.list dv/tests/sweep.list
BIND_FILES = $(sort $(wildcard dv/bind/*.sv))
CMODEL_FILES = $(sort $(wildcard dv/cmodel/*.c))
MACRO_MODELS := $(sort $(wildcard dv/models/fakeregfile_*.v))
UNIT_DIRS := $(patsubst %/Makefile,%,$(sort $(wildcard dv/unit/*/Makefile)))
FORMAL_JOBS := $(sort $(wildcard dv/formal/*.sby))
SOURCES = $(shell find rtl dv/tb dv/bind dv/cmodel dv/models dv/tests -type f 2>/dev/null)

TEST_TIMEOUT ?= 1200
MUTANT_PARALLEL ?= auto
MUTANT_CI_PARALLEL ?= auto
MUTANT_TIMEOUT ?= 900
MUTANT_SIM_TIMEOUT ?= 120
ASAP7_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeregfile_32x46.lib fakeregfile_64x64.lib fakeregfile_128x64.lib)

# SHIPPED BUILDS
# A build is NUM_BANKS_QUEUE_DEPTH. Units that take either parameter are also
# linted alone at the formal size of 4 banks and 4 entries.
BUILDS := 16_8 16_32 32_8 32_16 32_32 48_8 48_32
MACRO_BUILDS := 16_8 48_32
RTL_FILES = $(shell grep -E '\.v$$' $(RTL_LIST) 2>/dev/null)
SMALL_UNITS = $(filter-out rsd_hbmc,$(basename $(notdir $(shell grep -lE 'parameter integer (NUM_BANKS|QUEUE_DEPTH)' $(RTL_FILES) /dev/null))))
small_params = $(if $(shell grep -l 'parameter integer NUM_BANKS' rtl/$(1).v),-GNUM_BANKS=4) $(if $(shell grep -l 'parameter integer QUEUE_DEPTH' rtl/$(1).v),-GQUEUE_DEPTH=4)
banks = $(word 1,$(subst _, ,$(1)))
depth = $(word 2,$(subst _, ,$(1)))

# LINT WAIVERS
# UNUSEDPARAM is waived because the shared includes declare constants that not
# every module uses.
VERILATOR_LINT := verilator --lint-only -Wall --language 1364-2005 -Wno-UNUSEDPARAM
SLANG_LINT := slang --std 1364-2005 -Werror --quiet

.PHONY: all lint elab test coverage formal mutants mutants-ci model synth pnr gate clean FORCE
all: lint elab test

# FILE LISTS
# These rules run only when a list is missing, so a missing list stops the build.
$(RTL_LIST) $(TB_LIST) $(TEST_LISTS):
	@echo "ERROR: $@ is missing" >&2; exit 1

# LINT
LINT_TARGETS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b)) \
  $(foreach b,$(MACRO_BUILDS),lint-macros-$(b)) lint-small $(addprefix lint-small-,$(SMALL_UNITS)) lint-format

lint: $(LINT_TARGETS)
	@echo "lint passed: $(words $(LINT_TARGETS)) checks"

lint-verilator-%: $(RTL_LIST) FORCE
	@mkdir -p $(BUILD)/lint
	@echo "verilator lint rsd_hbmc $*"
	@$(VERILATOR_LINT) -f $(RTL_LIST) --top-module rsd_hbmc \
	  -GNUM_BANKS=$(call banks,$*) -GQUEUE_DEPTH=$(call depth,$*) \
	  > $(BUILD)/lint/verilator_$*.log 2>&1 || { cat $(BUILD)/lint/verilator_$*.log; exit 1; }

lint-slang-%: $(RTL_LIST) FORCE
	@mkdir -p $(BUILD)/lint
	@echo "slang lint rsd_hbmc $*"
	@$(SLANG_LINT) -f $(RTL_LIST) --top rsd_hbmc \
	  -G NUM_BANKS=$(call banks,$*) -G QUEUE_DEPTH=$(call depth,$*) \
	  > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }

# The synthesis build maps the RAM wrapper onto the ASAP7 macro models.
lint-macros-%: $(RTL_LIST) FORCE
	@mkdir -p $(BUILD)/lint
	@echo "verilator lint rsd_hbmc $* with ASAP7 macros"
	@$(VERILATOR_LINT) +define+RSD_ASAP7_RAM -f $(RTL_LIST) $(MACRO_MODELS) --top-module rsd_hbmc \
	  -GNUM_BANKS=$(call banks,$*) -GQUEUE_DEPTH=$(call depth,$*) \
	  > $(BUILD)/lint/macros_$*.log 2>&1 || { cat $(BUILD)/lint/macros_$*.log; exit 1; }

lint-small: $(RTL_LIST) FORCE
	@test -n "$(strip $(SMALL_UNITS))" || { echo "ERROR: no unit takes NUM_BANKS or QUEUE_DEPTH" >&2; exit 1; }

lint-small-%: $(RTL_LIST) FORCE
	@mkdir -p $(BUILD)/lint
	@echo "verilator and slang lint $* at 4 banks, depth 4"
	@$(VERILATOR_LINT) -f $(RTL_LIST) --top-module $* $(call small_params,$*) \
	  > $(BUILD)/lint/small_$*.log 2>&1 || { cat $(BUILD)/lint/small_$*.log; exit 1; }
	@$(SLANG_LINT) -f $(RTL_LIST) --top $* $(subst -G,-G ,$(call small_params,$*)) \
	  >> $(BUILD)/lint/small_$*.log 2>&1 || { cat $(BUILD)/lint/small_$*.log; exit 1; }

lint-format: $(RTL_LIST) FORCE
	@echo "verible format check of rtl/"
	@status=0; for file in $$(find rtl -name '*.v' -o -name '*.vh' | sort); do \
	  verible-verilog-format --verify "$$file" > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; [ $$status -eq 0 ] || echo "fix with: verible-verilog-format --inplace FILE"; exit $$status

# ELABORATION
# read_slang flattens everything below the top it is given. The sizes of ELAB_FLAT_BUILDS are read whole,
# so the check there also finds loops through module ports. The sizes of ELAB_UNIT_BUILDS are read one unit
# at a time, each unit flat, and rsd_pc and rsd_hbmc with their units as black boxes. Every module is then
# checked at that size, the two pseudo-channels cost one, and the runs spread over the job slots. A whole
# read of the full size took 18 minutes in one Yosys process. The macro mapping is elaborated at the small
# size only (make synth maps the full size).
ELAB_FLAT_BUILDS := 16_8
ELAB_UNIT_BUILDS := 48_32
PC_UNITS := rsd_rq rsd_rq_buf rsd_sched rsd_bank rsd_ref rsd_rmw
TOP_UNITS := rsd_csr rsd_axi rsd_init rsd_pc
ELAB_UNITS := $(PC_UNITS) $(filter-out rsd_pc,$(TOP_UNITS)) rsd_pc rsd_hbmc
ELAB_TARGETS := $(foreach b,$(ELAB_UNIT_BUILDS),$(foreach u,$(ELAB_UNITS),elab-$(b)-$(u))) \
  $(foreach b,$(ELAB_FLAT_BUILDS),elab-$(b)) elab-macros-16_8
elab_blackboxes = $(if $(filter rsd_pc,$(1)),$(PC_UNITS),$(if $(filter rsd_hbmc,$(1)),$(TOP_UNITS)))
elab_params = $(if $(shell grep -l 'parameter integer NUM_BANKS' rtl/$(1).v),-G NUM_BANKS=$(call banks,$(2))) \
  $(if $(shell grep -l 'parameter integer QUEUE_DEPTH' rtl/$(1).v),-G QUEUE_DEPTH=$(call depth,$(2)))

elab: $(RTL_LIST) $(ELAB_TARGETS)
	@echo "elab passed: $(words $(ELAB_TARGETS)) runs"

elab-%: $(RTL_LIST) FORCE
	@mkdir -p $(BUILD)/elab
	@echo "yosys elaboration rsd_hbmc $*"
	@ELAB_TOP=rsd_hbmc ELAB_PARAMS="$(call elab_params,rsd_hbmc,$*)" ELAB_BLACKBOXES= \
	  RTL_LIST=$(RTL_LIST) MACRO_LIBS= yosys -c syn/elab.tcl > $(BUILD)/elab/elab_$*.log 2>&1 \
	  || { tail -40 $(BUILD)/elab/elab_$*.log; exit 1; }

define elab_unit_rule
elab-$(1)-$(2): $(RTL_LIST) FORCE
	@mkdir -p $(BUILD)/elab
	@echo "yosys elaboration $(2) $(1)"
	@ELAB_TOP=$(2) ELAB_PARAMS="$(call elab_params,$(2),$(1))" ELAB_BLACKBOXES="$(call elab_blackboxes,$(2))" \
	  RTL_LIST=$(RTL_LIST) MACRO_LIBS= yosys -c syn/elab.tcl > $(BUILD)/elab/elab_$(1)_$(2).log 2>&1 \
	  || { tail -40 $(BUILD)/elab/elab_$(1)_$(2).log; exit 1; }
endef

$(foreach b,$(ELAB_UNIT_BUILDS),$(foreach u,$(ELAB_UNITS),$(eval $(call elab_unit_rule,$(b),$(u)))))

elab-macros-%: $(RTL_LIST) FORCE
	@mkdir -p $(BUILD)/elab
	@ls $(ASAP7_LIBS) > /dev/null || { echo "ERROR: ASAP7 macro libraries not found, is FLOW_HOME set?" >&2; exit 1; }
	@echo "yosys elaboration rsd_hbmc $* with ASAP7 macros"
	@ELAB_TOP=rsd_hbmc ELAB_PARAMS="$(call elab_params,rsd_hbmc,$*)" ELAB_BLACKBOXES= \
	  RTL_LIST=$(RTL_LIST) MACRO_LIBS="$(ASAP7_LIBS)" yosys -c syn/elab.tcl > $(BUILD)/elab/elab_macros_$*.log 2>&1 \
	  || { tail -40 $(BUILD)/elab/elab_macros_$*.log; exit 1; }

# TESTS
# Each line of the test list is <name> <NUM_BANKS> <QUEUE_DEPTH> <seed> <cycles>
# [known]. A line that does not parse becomes a failed test.
TEST_SPECS := $(shell cat $(TEST_LISTS) 2>/dev/null | awk '\
  { sub(/#.*/, "") } NF == 0 { next } \
  (NF == 5 || (NF == 6 && $$6 == "known")) && $$2 ~ /^[0-9]+$$/ && $$3 ~ /^[0-9]+$$/ && \
  $$4 ~ /^[0-9]+$$/ && $$5 ~ /^[0-9]+$$/ && $$1 ~ /^[A-Za-z0-9_]+$$/ \
  { print NR ":" $$1 ":" $$2 "_" $$3 ":" $$4 ":" $$5 ":" (NF == 6); next } \
  { print NR ":BAD" }')
spec = $(word $(2),$(subst :, ,$(1)))
# A result is named after every field of its line, so a changed line, or a result left by other lists, is
# never taken for it. A case_X test also reads dv/tests/cases/X.case when it runs.
result = $(BUILD)/tests/line$(call spec,$(1),1)$(if $(filter BAD,$(call spec,$(1),2)),,_$(call spec,$(1),2)_$(call \
  spec,$(1),3)_seed$(call spec,$(1),4)_$(call spec,$(1),5)$(if $(filter 1,$(call spec,$(1),6)),_known)).result
case_file = $(if $(filter case_%,$(1)),dv/tests/cases/$(patsubst case_%,%,$(1)).case)
TEST_RESULTS := $(foreach s,$(TEST_SPECS),$(call result,$(s)))
UNIT_RESULTS := $(foreach d,$(UNIT_DIRS),$(BUILD)/tests/unit_$(notdir $(d)).result)
TB_FILES = $(BIND_FILES) -f $(TB_LIST) $(CMODEL_FILES)

# One model per configuration, each built in its own folder, serves both make test and make coverage. It
# carries the line, branch and cover-point counters, and every test run leaves its coverage data beside its
# log. Verilator only writes the C++, and its makefile runs as part of this make, so the compile jobs of
# every model share the job slots of JOBS. VERILATOR_JOBS, when set, gives each model its own count of jobs
# instead. The RTL is compiled at -O1, the code that runs once at -O0, and the test tasks at -O0 as well
# (dv/tb/tb_build.mk says why). A size with fewer than TB_OG_BELOW test lines has its RTL compiled at -Og
# instead. At 16 banks and depth 8, -Og took 45% less compile time than -O1 for that code and made the runs
# about 20% slower, so it only pays where a model runs few tests. The runs and their checks are the same.
TB_BUILD_FLAGS := OPT_SLOW=-O0 OPT_GLOBAL=-O1 -f $(CURDIR)/dv/tb/tb_build.mk
TB_OG_BELOW := 10
size_lines = $(foreach s,$(filter-out %:BAD,$(TEST_SPECS)),$(if $(filter $(1),$(call spec,$(s),3)),$(s)))
tb_opt_fast = $(if $(word $(TB_OG_BELOW),$(call size_lines,$(1))),-O1,-Og)
TB_COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt

# Case files and test lists are read when a test runs, so they are inputs of the runs, not of the models.
MODEL_INPUTS = $(filter-out %.case %.list,$(SOURCES)) dv/coverage/coverage.vlt

$(BUILD)/tb_%/Vtb_top: $(RTL_LIST) $(TB_LIST) $(MODEL_INPUTS) dv/tb/tb_build.mk
	@mkdir -p $(@D)
	@echo "building testbench $*"
	@verilator --cc --exe --main --timing --assert -Wno-fatal --top-module tb_top $(TB_COVERAGE_FLAGS) \
	  $(VERILATOR_FLAGS) -Irtl/include --timescale 1ps/1ps -f $(RTL_LIST) $(TB_FILES) \
	  +define+RSD_NUM_BANKS=$(call banks,$*) +define+RSD_QUEUE_DEPTH=$(call depth,$*) \
	  --Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -60 $(@D)/build.log; echo "ERROR: testbench $* failed to build, see $(@D)/build.log" >&2; exit 1; }
	+@$(MAKE) -C $(@D) -f Vtb_top.mk $(if $(VERILATOR_JOBS),-j$(VERILATOR_JOBS)) $(TB_BUILD_FLAGS) \
	  OPT_FAST=$(call tb_opt_fast,$*) >> $(@D)/build.log 2>&1 \
	  || { tail -60 $(@D)/build.log; echo "ERROR: testbench $* failed to build, see $(@D)/build.log" >&2; exit 1; }

# A test passes only when it exits 0 and prints its pass line. A wall-clock time-out is a failure. A run
# is repeated only when its model, its line or its case file changed, because a run on a fixed seed gives
# the same result, so make coverage after make test reads the runs of make test.
define test_rule
$(call result,$(1)): $(BUILD)/tb_$(call spec,$(1),3)/Vtb_top $(call case_file,$(call spec,$(1),2))
	@mkdir -p $$(@D)
	@log=$$(@:.result=.log); data=$$(@:.result=.dat); rm -f $$$$data; \
	label="$(call spec,$(1),2) $(call spec,$(1),3) seed $(call spec,$(1),4)"; \
	rc=0; /usr/bin/time -f 'cpu %U %S' -o $$(@:.result=.time) timeout $(TEST_TIMEOUT) $$< \
	  +TEST=$(call spec,$(1),2) +SEED=$(call spec,$(1),4) +WATCHDOG=$(call spec,$(1),5) \
	  +verilator+coverage+file+$$$$data > $$$$log 2>&1 || rc=$$$$?; \
	if [ $$$$rc -eq 0 ] && grep -qE 'TEST PASSED $(call spec,$(1),2)([[:space:]]|$$$$)' $$$$log; then \
	  status=$(if $(filter 1,$(call spec,$(1),6)),pass-known,pass); \
	else \
	  status=$(if $(filter 1,$(call spec,$(1),6)),known,fail); \
	  [ $$$$rc -ne 124 ] || label="$$$$label (wall-clock time-out)"; \
	fi; \
	echo "$$$$status $$$$label" > $$@
endef

define bad_line_rule
$(call result,$(1)): FORCE
	@mkdir -p $$(@D)
	@echo "fail line $(call spec,$(1),1) of the test lists does not parse" > $$@
endef

$(foreach s,$(filter-out %:BAD,$(TEST_SPECS)),$(eval $(call test_rule,$(s))))
$(foreach s,$(filter %:BAD,$(TEST_SPECS)),$(eval $(call bad_line_rule,$(s))))

$(BUILD)/tests/unit_%.result: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) -C dv/unit/$* run > $(@:.result=.log) 2>&1; then \
	  echo "pass unit $*" > $@; else echo "fail unit $*" > $@; \
	  echo "unit $* failed, last lines of $(@:.result=.log):"; tail -20 $(@:.result=.log); fi

# The models are named first, the full size leading, so the longest builds start first. The unit benches
# come next, because each runs its tests one after another (the rsd_bank bench for about two minutes), so
# none of them should be the last job of the target. The tests take the free job slots.
TEST_MODELS := $(sort $(foreach s,$(filter-out %:BAD,$(TEST_SPECS)),$(BUILD)/tb_$(call spec,$(s),3)/Vtb_top))
TEST_MODELS := $(filter %/tb_48_32/Vtb_top,$(TEST_MODELS)) $(filter-out %/tb_48_32/Vtb_top,$(TEST_MODELS))

# The summary ends with the plain "N passed, N failed" line. Failures of lines marked known are counted
# on the line before it and do not fail the target.
test: $(TEST_LISTS) $(TEST_MODELS) $(UNIT_RESULTS) $(TEST_RESULTS)
	@awk '{ print toupper($$1) "  " substr($$0, index($$0, " ") + 1) } \
	  $$1 == "pass" || $$1 == "pass-known" { passed++ } $$1 == "fail" { failed++ } $$1 == "known" { known++ } \
	  END { printf "%d known %s, listed in the README\n", known, known == 1 ? "failure" : "failures"; \
	    printf "%d passed, %d failed\n", passed, failed; exit (failed > 0 || NR == 0) }' \
	  $(UNIT_RESULTS) $(TEST_RESULTS) /dev/null

# MUTANTS
# mutants runs every row of the table and rewrites the results page. mutants-ci runs the rows of the
# units listed in dv/mutants/ci_units and fails unless each of them is killed or waived.
mutants:
	@python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --work $(BUILD)/mutants \
	  --parallel $(MUTANT_PARALLEL) --jobs $(or $(VERILATOR_JOBS),auto) --results dv/mutants/results.rst

mutants-ci:
	@python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --work $(BUILD)/mutants-ci \
	  --units-file dv/mutants/ci_units --parallel $(MUTANT_CI_PARALLEL) --jobs $(or $(VERILATOR_JOBS),auto) \
	  --timeout $(MUTANT_TIMEOUT) --sim-timeout $(MUTANT_SIM_TIMEOUT) \
	  --results $(BUILD)/mutants-ci/results.rst

# MODEL CHECKING
# The Murphi models run outside CI, each within five minutes, and every broken copy must fail.
model:
	@$(MAKE) -C dv/model model
	@$(MAKE) -C dv/model unfixed

# FORMAL
# Every job must end in PASS. A bounded proof states its depth in its .sby file. The jobs run side by
# side, and each leaves a result line, so a failing job does not stop the others. A job named in
# dv/formal/known.list still runs, and its failure is reported as KNOWN and listed in the README.
FORMAL_RESULTS := $(patsubst dv/formal/%.sby,$(BUILD)/formal/%.result,$(FORMAL_JOBS))
FORMAL_KNOWN := $(shell sed 's/\#.*//' dv/formal/known.list 2>/dev/null)

formal: $(FORMAL_RESULTS)
	@test -n "$(FORMAL_JOBS)" || { echo "ERROR: formal flow not ready, no job in dv/formal" >&2; exit 1; }
	@cat $(FORMAL_RESULTS); ! grep -q '^FAIL' $(FORMAL_RESULTS)

$(BUILD)/formal/%.result: dv/formal/%.sby FORCE
	@mkdir -p $(@D)
	@if sby -f -d $(BUILD)/formal/$* $< > $(BUILD)/formal/$*.log 2>&1 \
	  && grep -q '^PASS' $(BUILD)/formal/$*/status; then echo "PASS formal $*" > $@; \
	else echo "$(if $(filter $*,$(FORMAL_KNOWN)),KNOWN,FAIL) formal $*, see $(BUILD)/formal/$*.log" > $@; fi

# COVERAGE
# The coverage data of every passing run of make test is merged, annotated and checked by
# dv/coverage/report.py, and make test runs first where its runs are missing or out of date. A failed run,
# a passing run without a data file or a figure below its target fails the target. A run of a line marked
# known that fails is left out.
COV := $(BUILD)/coverage

coverage: $(TEST_RESULTS)
	@test -n "$(strip $(TEST_RESULTS))" || { echo "ERROR: no test to run for coverage" >&2; exit 1; }
	@mkdir -p $(COV)
	@cat $(TEST_RESULTS) > $(COV)/runs.txt
	@rm -f $(COV)/merged.list; status=0; \
	for result in $(TEST_RESULTS); do \
	  case "$$(cut -d' ' -f1 $$result)" in \
	    pass|pass-known) \
	      if [ -s $${result%.result}.dat ]; then echo $${result%.result}.dat >> $(COV)/merged.list; \
	      else echo "ERROR: $$result passed without coverage data" >&2; status=1; fi;; \
	  esac; \
	done; exit $$status
	@test -s $(COV)/merged.list || { echo "ERROR: no run passed, nothing to merge" >&2; exit 1; }
	@rm -rf $(COV)/annotated $(COV)/merged.dat
	@verilator_coverage --write $(COV)/merged.dat $$(cat $(COV)/merged.list)
	@verilator_coverage --annotate $(COV)/annotated --annotate-all --annotate-min 1 $(COV)/merged.dat \
	  > $(COV)/annotate.log
	@status=0; python3 dv/coverage/report.py --data $(COV)/merged.dat --rtl-list $(RTL_LIST) \
	  --exclusions dv/coverage/exclusions.txt --plan doc/test_plan.rst \
	  --details $(COV)/uncovered.txt | tee $(COV)/report.txt || status=1; \
	awk '$$1 == "pass" || $$1 == "pass-known" { passed++ } $$1 == "fail" { failed++ } $$1 == "known" { known++ } \
	  END { line = sprintf("coverage runs: %d passed, %d failed", passed, failed); \
	    if (known) line = line sprintf(", %d known failures left out", known); print line; exit (failed > 0) }' \
	  $(COV)/runs.txt || status=1; \
	exit $$status

# SYNTHESIS AND LAYOUT
# make synth times the whole block at full size in one run, so that paths crossing units are timed as
# they are in the block. The slang read peaks at about 7.5 GB. SYNTH_TOPS can name single modules instead,
# whose runs bound only the paths inside them. Each run prints cells and area per top-level instance, and
# its worst paths.
# make pnr lays out each of PNR_TOPS at 16 banks and depth 8 from the same config and SDC, because the whole
# block is past 40,000 cells at that size (262,889). A pseudo-channel (86,000 cells) is laid out as its five
# units, the data buffers of rsd_rq (rsd_rq_buf) and the hold gates between them (rsd_pc_hold), because a
# run of 60,000 cells already takes 18 GB. rsd_axi (75,654 cells) is past that too and is laid out as its
# nine submodules, each with the parameters that rsd_axi gives it at this size. The two command FIFOs are
# one module at two depths, so each gets a run of its own. The reset synchronizer of rsd_hbmc is laid out
# alone. What is left above these tops is wiring. The flow runs its steps one at a time and spreads each
# over NUM_CORES.
SYNTH_TOPS ?= rsd_hbmc
PC_UNITS := rsd_rmw rsd_ref rsd_bank rsd_sched rsd_rq rsd_rq_buf rsd_pc_hold
AXI_PARTS := rsd_axi_rsplit rsd_axi_wsplit rsd_axi_rob rsd_axi_rdrain rsd_axi_ar_fifo rsd_axi_aw_fifo \
  rsd_axi_bresp rsd_axi_decerr rsd_axi_limit
PNR_TOPS ?= $(PC_UNITS) rsd_init rsd_csr $(AXI_PARTS) rsd_rst_sync
PNR_SIZE := 16_8

# PARAMETERS OF THE RSD_AXI PARTS
# They follow the instances in rtl/rsd_axi.v. The constants are read from the include file and the
# defaults of rsd_hbmc, and the command width is the CMD_W sum of rsd_axi.
defs_value = $(shell sed -n 's/^localparam integer $(1) = \([0-9]*\);.*/\1/p' rtl/include/rsd_defs.vh)
hbmc_param = $(shell sed -n 's/^ *parameter integer $(1) = \([0-9]*\).*/\1/p' rtl/rsd_hbmc.v)
AXI_ID_W := $(call hbmc_param,AXI_ID_W)
AXI_ROW_W := $(call hbmc_param,ROW_W)
AXI_CMD_W := $(shell expr $(AXI_ID_W) + $(call defs_value,RSD_AXI_ADDR_W) + $(call defs_value,RSD_AXI_LEN_W) \
  + $(call defs_value,RSD_AXI_SIZE_W) + $(call defs_value,RSD_AXI_BURST_W))
PNR_MODULE_rsd_axi_ar_fifo := rsd_axi_fifo
PNR_MODULE_rsd_axi_aw_fifo := rsd_axi_fifo
PNR_PARAMS_rsd_axi_rsplit = NUM_BANKS $(call banks,$(PNR_SIZE)) AXI_ID_W $(AXI_ID_W) ROW_W $(AXI_ROW_W)
PNR_PARAMS_rsd_axi_wsplit = $(PNR_PARAMS_rsd_axi_rsplit)
PNR_PARAMS_rsd_axi_rob = QUEUE_DEPTH $(call depth,$(PNR_SIZE)) AXI_ID_W $(AXI_ID_W)
PNR_PARAMS_rsd_axi_rdrain = $(PNR_PARAMS_rsd_axi_rob)
PNR_PARAMS_rsd_axi_ar_fifo = DEPTH $(call defs_value,RSD_MAX_READS) WIDTH $(AXI_CMD_W)
PNR_PARAMS_rsd_axi_aw_fifo = DEPTH $(call defs_value,RSD_MAX_WRITES) WIDTH $(AXI_CMD_W)
PNR_PARAMS_rsd_axi_bresp = AXI_ID_W $(AXI_ID_W) DEPTH $(call defs_value,RSD_MAX_WRITES)
PNR_PARAMS_rsd_axi_decerr :=
PNR_PARAMS_rsd_axi_limit :=
pnr_module = $(or $(PNR_MODULE_$(1)),$(1))
pnr_params = $(if $(filter $(1),$(AXI_PARTS)),$(PNR_PARAMS_$(1)),NUM_BANKS $(call banks,$(PNR_SIZE)) \
  QUEUE_DEPTH $(call depth,$(PNR_SIZE)))
# Tops that hold the data buffers or the AXI queues, whose RAMs must map onto the macros
MACRO_TOPS := rsd_hbmc rsd_pc rsd_axi rsd_rq_buf
ORFS = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/syn/$(1) FLOW_VARIANT=$(1) NUM_CORES=$(JOBS) RSD_TOP=$(3) \
  RSD_NUM_BANKS=$(call banks,$(2)) RSD_QUEUE_DEPTH=$(call depth,$(2))

.PHONY: gate-smoke gate-reset
synth: $(RTL_LIST)
	@$(MAKE) -j1 $(addprefix synth-,$(SYNTH_TOPS))

synth-%: $(RTL_LIST) FORCE
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set" >&2; exit 1; }
	@$(call ORFS,full_$*,48_32,$*) synth
	@NETLIST=$(BUILD)/syn/full_$*/results/asap7/$*/full_$*/1_2_yosys.v SDC=syn/rsd_hbmc.sdc TOP=$* \
	  sta -no_init -exit syn/sta.tcl > $(BUILD)/syn/full_$*/sta.log 2>&1 \
	  || { tail -20 $(BUILD)/syn/full_$*/sta.log; exit 1; }
	@echo "synthesis of $* at 48 banks, depth 32"
	@python3 syn/report.py synth $(BUILD)/syn/full_$*/sta.log $(if $(filter $*,$(MACRO_TOPS)),,--no-macros)

# Every top is laid out even when an earlier one fails, and the target fails if any did.
pnr: $(RTL_LIST)
	@status=0; for top in $(PNR_TOPS); do $(MAKE) -j1 pnr-$$top || status=1; done; exit $$status

pnr-rsd_pc: $(RTL_LIST)
	@status=0; for top in $(PC_UNITS); do $(MAKE) -j1 pnr-$$top || status=1; done; exit $$status

pnr-rsd_axi: $(RTL_LIST)
	@status=0; for top in $(AXI_PARTS); do $(MAKE) -j1 pnr-$$top || status=1; done; exit $$status

pnr-%: $(RTL_LIST) FORCE
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set" >&2; exit 1; }
	@params='$(call pnr_params,$*)'; [[ "$$params" =~ ^([A-Z_]+\ [0-9]+(\ |$$))*$$ ]] \
	  || { echo "ERROR: parameters of $* do not parse: '$$params'" >&2; exit 1; }
	@$(call ORFS,pnr_$*,$(PNR_SIZE),$(call pnr_module,$*)) RSD_TOP_PARAMS='$(call pnr_params,$*)' finish
	@rm -f $(BUILD)/syn/pnr_$*/pnr_report.log
	@$(call ORFS,pnr_$*,$(PNR_SIZE),$(call pnr_module,$*)) RSD_TOP_PARAMS='$(call pnr_params,$*)' run \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report > $(BUILD)/syn/pnr_$*/pnr_report.log 2>&1
	@echo "layout of $* at $(call banks,$(PNR_SIZE)) banks, depth $(call depth,$(PNR_SIZE))" \
	  "(module $(call pnr_module,$*), parameters: $(or $(call pnr_params,$*),none))"
	@python3 syn/report.py pnr $(BUILD)/syn/pnr_$* $(call pnr_module,$*)

# GATE-LEVEL CHECKS
# The whole block is synthesized at the layout size. Its netlist runs the smoke test of the top-level
# testbench in Verilator, and comes out of reset from X in Icarus with every control output known. Both
# use the platform's standard-cell models and the macro models of dv/models, and run outside CI.
GATE := $(BUILD)/gate
GATE_SYNTH := $(BUILD)/syn/gate/results/asap7/rsd_hbmc/gate/1_2_yosys.v
GATE_DEFINES := +define+RSD_GATE_NUM_BANKS=$(call banks,$(PNR_SIZE)) +define+RSD_GATE_QUEUE_DEPTH=$(call depth,$(PNR_SIZE))
CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_SMOKE_CYCLES := 20000

gate: gate-reset gate-smoke

$(GATE_SYNTH): $(RTL_LIST) $(RTL_FILES) syn/config.mk
	@test -n "$(FLOW_HOME)" || { echo "ERROR: FLOW_HOME is not set" >&2; exit 1; }
	@$(call ORFS,gate,$(PNR_SIZE),rsd_hbmc) synth

# The netlist top is renamed so that dv/gate/rsd_hbmc_gate.v can stand in for rsd_hbmc with its parameters.
$(GATE)/rsd_hbmc_netlist.v: $(GATE_SYNTH)
	@mkdir -p $(@D)
	@sed -e 's/^module rsd_hbmc(/module rsd_hbmc_netlist(/' $< > $@
	@grep -q '^module rsd_hbmc_netlist(' $@ || { echo "ERROR: no rsd_hbmc module in $<" >&2; exit 1; }

$(GATE)/cell_models.f:
	@mkdir -p $(@D)
	@test $(words $(CELL_MODELS)) -eq 5 \
	  || { echo "ERROR: expected the five ASAP7 RVT cell models, found: $(CELL_MODELS)" >&2; exit 1; }
	@printf '%s\n' $(CELL_MODELS) > $@

# Verilator reads the flops from dv/gate/asap7_seq_cells.v instead of the platform's sequential cell file,
# whose UDP flops Verilator 5.052 evaluates with blocking writes, so that a flop can load the value its
# source flop loads in the same edge.
GATE_SEQ_MODELS := dv/gate/asap7_seq_cells.v

$(GATE)/cell_models_verilator.f: $(GATE)/cell_models.f
	@grep -v '_SEQ_' $< > $@
	@test $$(wc -l < $@) -eq 4 || { echo "ERROR: expected four combinational cell models in $@" >&2; exit 1; }

# A flat Verilation of the whole netlist did not finish in 36 minutes, because Verilator inlines every cell
# into one module. Each kept module is therefore its own Verilator block (hierarchical Verilation), read
# from a folder of one file per module so that a block reads only its own netlist. Modules with identical
# text are merged first, so each is converted and compiled once. The netlist and the test code are
# compiled at -O0, because the smoke test is short and compile time dominates.
GATE_SPLIT := $(GATE)/split
GATE_BUILD_FLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 -f $(CURDIR)/dv/tb/tb_build.mk

$(GATE_SPLIT)/hier.vlt: $(GATE_SYNTH) dv/gate/split_netlist.py
	@mkdir -p $(@D)
	@python3 dv/gate/split_netlist.py $< rsd_hbmc $(@D)

# The bound checkers are left out, because the modules they bind to do not exist in the netlist. The slot
# monitor file is read for the package that the tests call, and its bind finds no rsd_pc to attach to.
$(GATE)/tb/Vtb_top: $(GATE_SPLIT)/hier.vlt $(GATE)/cell_models_verilator.f $(GATE_SEQ_MODELS) dv/gate/rsd_hbmc_gate.v \
  $(TB_LIST) $(SOURCES)
	@mkdir -p $(@D)
	@echo "building gate-level testbench $(PNR_SIZE)"
	@verilator --cc --exe --main --timing --assert -Wno-fatal --top-module tb_top $(VERILATOR_FLAGS) \
	  --hierarchical $(if $(VERILATOR_JOBS),-j $(VERILATOR_JOBS)) $(GATE_SPLIT)/hier.vlt -y $(GATE_SPLIT) \
	  -Irtl/include --timescale 1ps/1ps -f $(GATE)/cell_models_verilator.f $(GATE_SEQ_MODELS) \
	  $(MACRO_MODELS) $(GATE_SPLIT)/rsd_hbmc_netlist.v dv/gate/rsd_hbmc_gate.v dv/bind/rsd_slot_monitor.sv -f $(TB_LIST) \
	  $(CMODEL_FILES) +define+RSD_NUM_BANKS=$(call banks,$(PNR_SIZE)) \
	  +define+RSD_QUEUE_DEPTH=$(call depth,$(PNR_SIZE)) $(GATE_DEFINES) --Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -60 $(@D)/build.log; echo "ERROR: gate-level testbench failed to build" >&2; exit 1; }
	+@$(MAKE) -C $(@D) -f Vtb_top.mk $(if $(VERILATOR_JOBS),-j$(VERILATOR_JOBS)) $(GATE_BUILD_FLAGS) \
	  >> $(@D)/build.log 2>&1 \
	  || { tail -60 $(@D)/build.log; echo "ERROR: gate-level testbench failed to build" >&2; exit 1; }

gate-smoke: $(GATE)/tb/Vtb_top
	@rc=0; timeout $(TEST_TIMEOUT) $< +TEST=smoke +SEED=1 +WATCHDOG=$(GATE_SMOKE_CYCLES) \
	  > $(GATE)/smoke.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] && grep -qE 'TEST PASSED smoke([[:space:]]|$$)' $(GATE)/smoke.log; then \
	  echo "PASS gate-level smoke $(PNR_SIZE)"; \
	else tail -20 $(GATE)/smoke.log; echo "FAIL gate-level smoke $(PNR_SIZE), see $(GATE)/smoke.log"; exit 1; fi

$(GATE)/reset_x.vvp: $(GATE)/rsd_hbmc_netlist.v $(GATE)/cell_models.f dv/gate/rsd_hbmc_gate.v dv/gate/tb_reset_x.v
	@echo "building reset-from-X bench $(PNR_SIZE)"
	@iverilog -g2012 -o $@ -s tb_reset_x -I rtl/include $(subst +define+,-D,$(GATE_DEFINES)) \
	  -f $(GATE)/cell_models.f $(MACRO_MODELS) $(GATE)/rsd_hbmc_netlist.v dv/gate/rsd_hbmc_gate.v \
	  dv/gate/tb_reset_x.v > $(GATE)/reset_x_build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GATE)/reset_x_build.log | tail -40; exit 1; }

gate-reset: $(GATE)/reset_x.vvp
	@rc=0; timeout $(TEST_TIMEOUT) vvp -n $< > $(GATE)/reset_x.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^RESET X PASSED' $(GATE)/reset_x.log && ! grep -q '^FAIL' $(GATE)/reset_x.log; then \
	  echo "PASS gate-level reset from X $(PNR_SIZE)"; \
	else tail -25 $(GATE)/reset_x.log; echo "FAIL gate-level reset from X $(PNR_SIZE), see $(GATE)/reset_x.log"; exit 1; fi

clean:
	rm -rf $(BUILD)

FORCE:
