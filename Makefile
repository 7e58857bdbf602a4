# =============================================================================
# Makefile : Courante-HBMC lint, test, elaboration and sign-off entry points
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
RTL_F      := rtl/cou_hbmc.f
TOP        := cou_hbmc

# Yosys 0.69 runs opt_clean on a thread pool that crashes (double free or
# segmentation fault) on the flattened design in about half the runs on a
# loaded machine; one thread gives the same netlist and does not crash.
export YOSYS_MAX_THREADS := 1

VERILATOR  ?= verilator
COVERAGE   ?= 0
SIM_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-initial unique --x-assign unique -O2
COV_FLAGS  := --coverage-line --coverage-user

# Unit testbenches compile from small files, one translation unit each, so
# that a planted fault recompiles only the file its line lands in.
UNIT_SPLIT := --output-split 2000 --output-split-cfuncs 2000 --output-groups 0
LINT_FLAGS := --lint-only -Wall rtl/lint_waivers.vlt
TOP_LIST   ?= dv/tests/top_tests.txt
TEST_JOBS  ?= $(JOBS)
COV_DATA   := $(abspath $(BUILD))/cov-data

ifeq ($(COVERAGE),1)
SIM_FLAGS  += $(COV_FLAGS)
endif

# Cover-point modules join the top-level build once dv/cov exists
TB_COV_F   := $(if $(wildcard dv/cov),-f dv/cov/cou_cov.f)

# Compiler cache. Mutant copies and repeated builds recompile only the
# translation units whose generated C++ changed.
ifneq ($(shell command -v ccache),)
export OBJCACHE          ?= ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_NOHASHDIR  ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE    ?= 20G
endif

UNITS      ?= $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))

.PHONY: all ci lint test test-unit sim-top test-top test-times elab coverage model formal formal-faults mutants mutants-ci synth pnr clean

all: lint test elab

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# Every check starts at once and each one's wall time goes to ci_times.txt.
# With coverage among them the tests run instrumented, so coverage only
# merges their data. The tests hold the longest chain, and the mutants take
# the cores that are left.
CI_TARGETS   := lint test elab coverage formal mutants-ci
FORMAL_JOBS  ?= 3
FORMAL_LIMIT ?= 3600
MUTANT_JOBS  ?= 4
CI_NICE_test       := 5
CI_NICE_mutants-ci := 15

ci:
	@mkdir -p $(BUILD)/ci
	@rm -f $(BUILD)/ci_times.txt $(BUILD)/ci/*.log
	@start=$$(date +%s); rc=0; \
	 $(MAKE) --no-print-directory -k -j $(words $(CI_TARGETS)) $(addprefix ci-,$(CI_TARGETS)) || rc=$$?; \
	 for target in $(CI_TARGETS); do \
	   grep -q "^$$target " $(BUILD)/ci_times.txt || printf '%-12s %8s  %s\n' $$target - "not run" >> $(BUILD)/ci_times.txt; \
	 done; \
	 printf '%-12s %6d s  %s\n' ci $$(( $$(date +%s) - start )) $$( (( rc )) && echo FAIL || echo pass) >> $(BUILD)/ci_times.txt; \
	 echo; cat $(BUILD)/ci_times.txt; exit $$rc

ci-coverage: ci-test

ci-%:
	@start=$$(date +%s); rc=0; \
	 nice -n $(or $(CI_NICE_$*),0) $(MAKE) --no-print-directory $* $(if $(and $(filter test coverage,$*),$(filter coverage,$(CI_TARGETS))),COVERAGE=1) \
	   > $(BUILD)/ci/$*.log 2>&1 || rc=$$?; \
	 printf '%-12s %6d s  %s\n' $* $$(( $$(date +%s) - start )) $$( (( rc )) && echo FAIL || echo pass) >> $(BUILD)/ci_times.txt; \
	 echo "=== make $* ($$( (( rc )) && echo FAIL || echo pass))"; cat $(BUILD)/ci/$*.log; exit $$rc

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped build
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) $(LINT_FLAGS) -f $(RTL_F) --top-module $(TOP)
	slang --quiet -f $(RTL_F) --top $(TOP)

# -----------------------------------------------------------------------------
# Tests: unit testbenches and the top-level suite
# -----------------------------------------------------------------------------
# With COVERAGE=1 the binaries are instrumented and every run leaves its data
# under cov-data, which a complete run marks for make coverage.
test:
	@rm -f $(COV_DATA)/complete
	@$(MAKE) --no-print-directory -k -j 2 test-unit test-top
	@$(if $(filter 1,$(COVERAGE)),touch $(COV_DATA)/complete)

UNIT_JOBS  ?= 3
UNIT_BUILD_JOBS ?= 2
UNIT_RESULTS := $(patsubst %,$(BUILD)/unit/%.results,$(UNITS))

test-unit:
	@mkdir -p $(BUILD)/unit
	@$(MAKE) --no-print-directory -j $(UNIT_JOBS) $(UNIT_RESULTS)
	@cat $(UNIT_RESULTS) > $(BUILD)/unit/results.txt
	@dv/summarize.sh $(BUILD)/unit/results.txt

$(BUILD)/unit/%.results: FORCE
	@mkdir -p $(BUILD)/unit
	@rm -rf $(BUILD)/unit/$*/sim $(COV_DATA)/unit/$*
	@if $(VERILATOR) $(SIM_FLAGS) -j $(UNIT_BUILD_JOBS) $(UNIT_SPLIT) -f dv/unit/$*/files.f --top-module tb_$* \
	     --Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*.build.log 2>&1; then \
	   $(if $(filter 1,$(COVERAGE)),COV_DIR=$(COV_DATA)/unit/$*) \
	   $(if $(wildcard dv/unit/$*/known_fail.txt),KNOWN_FAIL=dv/unit/$*/known_fail.txt) \
	   dv/run_tests.sh $(BUILD)/unit/$*/sim dv/unit/$*/tests.txt $(BUILD)/unit/$* > $@; \
	 else \
	   echo "BUILD FAILED: $*"; echo "$* FAIL build" > $@; \
	 fi

FORCE:

# The suite builds into one binary. TESTS=<group> builds one group of the
# dispatch only (core ext row train), which compiles faster for work on one
# area and for a planted fault that one test catches.
ALL_GROUPS  = core ext row train
TOP_GROUPS ?= $(ALL_GROUPS)
TESTS      ?= all
GROUP_JOBS ?= 2
group_defs  = $(if $(filter all,$(1)),,$(foreach g,$(filter-out $(1),$(ALL_GROUPS)),+define+COU_SKIP_$(shell echo $(g) | tr a-z A-Z)))
top_sim     = $(BUILD)/top-$(if $(filter all,$(TOP_GROUPS)),all,%g)/obj/sim

sim-top:
	@mkdir -p $(BUILD)/top-$(TESTS)
	$(VERILATOR) $(SIM_FLAGS) -j $(JOBS) $(call group_defs,$(TESTS)) -f dv/tb/tb.f $(TB_COV_F) --top-module tb_top \
	  --Mdir $(BUILD)/top-$(TESTS)/obj -o sim > $(BUILD)/top-$(TESTS)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/top-$(TESTS)/build.log; exit 1; }

sim-top-%:
	@$(MAKE) --no-print-directory sim-top TESTS=$* JOBS=$(GROUP_JOBS)

# Runs start longest first, by the CPU times in TOP_TIMES (make test-times
# writes them from the last run)
TOP_TIMES  := dv/top_times.txt

test-top:
	@$(MAKE) --no-print-directory -j 4 $(addprefix sim-top-,$(TOP_GROUPS))
	@mkdir -p $(BUILD)/top
	@rm -rf $(COV_DATA)/top
	@TEST_JOBS=$(TEST_JOBS) KNOWN_FAIL=dv/tests/known_fail.txt ORDER=$(TOP_TIMES) \
	  $(if $(filter 1,$(COVERAGE)),COV_DIR=$(COV_DATA)/top) \
	  dv/run_tests.sh '$(top_sim)' $(TOP_LIST) $(BUILD)/top > $(BUILD)/top/results.txt
	@dv/summarize.sh $(BUILD)/top/results.txt

test-times:
	@[[ -s $(BUILD)/top/results.txt ]] || { echo "no $(BUILD)/top/results.txt"; exit 1; }
	@{ printf '# %s\n' "$$(printf '=%.0s' {1..77})" "$(notdir $(TOP_TIMES)) : CPU seconds of each top-level run" \
	    "$$(printf '=%.0s' {1..77})" "Written by make test-times from $(BUILD)/top/results.txt."; \
	  awk '{ print $$1, $$4 }' $(BUILD)/top/results.txt | sort -k2,2nr; } > $(TOP_TIMES)

# -----------------------------------------------------------------------------
# Coverage: line, branch and cover points of the tests' runs
# -----------------------------------------------------------------------------
# Without data from a complete instrumented run, the tests run first.
coverage:
	@[[ -f $(COV_DATA)/complete ]] || $(MAKE) --no-print-directory test COVERAGE=1
	dv/coverage.sh $(COV_DATA) $(BUILD)/coverage

# -----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design and checks its structure
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# -----------------------------------------------------------------------------
# Proofs and planted faults
# -----------------------------------------------------------------------------
# FORMAL_LIMIT bounds the whole run, so a proof that does not decide fails CI
# instead of holding it past its time.
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) timeout -k 60 $(FORMAL_LIMIT) dv/formal/run.sh $(BUILD)/formal

# Mutants: every row of the table, or only the units that have joined CI
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(BUILD) $$(tail -n +2 dv/mutants/mutants.tsv | cut -f1)

mutants-ci:
	MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(BUILD)

# -----------------------------------------------------------------------------
# Outside CI
# -----------------------------------------------------------------------------
model:
	dv/murphi/run.sh $(BUILD)/murphi

formal-faults:
	dv/formal/faults.sh $(BUILD)/formal-faults

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Sign-off: synthesis, layout and netlist checks, outside CI
# -----------------------------------------------------------------------------
# make pnr lays out every unit of syn/config.mk, or only PNR_UNITS where it
# is given. NETLIST_UNIT names the laid-out unit whose netlist the two
# netlist checks take. SYNTH_JOBS and PNR_JOBS set how many tops or units
# run at once.
PNR_UNITS    ?=
NETLIST_UNIT ?= cou_refresh
ASAP7_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: netlist-top netlist-reset

synth:
	syn/synth.sh $(BUILD)/synth

pnr:
	syn/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

netlist-top:
	syn/netlist_top.sh $(BUILD)/pnr $(NETLIST_UNIT)

netlist-reset:
	@mkdir -p $(BUILD)/pnr/netlist-reset-$(NETLIST_UNIT)
	syn/netlist_reset.py $(BUILD)/pnr/orfs/results/asap7/courante/$(NETLIST_UNIT)/6_final.v \
	  $(NETLIST_UNIT) $(BUILD)/pnr/netlist-reset-$(NETLIST_UNIT) \
	  $(wildcard $(ASAP7_CELLS)/*RVT*.v) $(ASAP7_CELLS)/empty.v
