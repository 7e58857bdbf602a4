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
SIM_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-initial unique --x-assign unique -O2 -j $(JOBS)
LINT_FLAGS := --lint-only -Wall rtl/lint_waivers.vlt
TOP_LIST   ?= dv/tests/top_tests.txt
TEST_JOBS  ?= $(JOBS)

UNITS      ?= $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))

.PHONY: all ci lint test test-unit sim-top test-top elab model formal mutants mutants-ci synth pnr clean

all: lint test elab

# Continuous integration: the checks of every landing
ci: lint test elab mutants-ci

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped build
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) $(LINT_FLAGS) -f $(RTL_F) --top-module $(TOP)
	slang --quiet -f $(RTL_F) --top $(TOP)

# -----------------------------------------------------------------------------
# Tests: unit testbenches, then the top-level suite
# -----------------------------------------------------------------------------
test: test-unit test-top

UNIT_JOBS  ?= 3
UNIT_RESULTS := $(patsubst %,$(BUILD)/unit/%.results,$(UNITS))

test-unit:
	@mkdir -p $(BUILD)/unit
	@$(MAKE) --no-print-directory -j $(UNIT_JOBS) $(UNIT_RESULTS)
	@cat $(UNIT_RESULTS) > $(BUILD)/unit/results.txt
	@dv/summarize.sh $(BUILD)/unit/results.txt

$(BUILD)/unit/%.results: FORCE
	@mkdir -p $(BUILD)/unit
	@rm -f $(BUILD)/unit/$*/sim
	@if $(VERILATOR) $(SIM_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	     --Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*.build.log 2>&1; then \
	   dv/run_tests.sh $(BUILD)/unit/$*/sim dv/unit/$*/tests.txt $(BUILD)/unit/$* > $@; \
	 else \
	   echo "BUILD FAILED: $*"; echo "$* FAIL build" > $@; \
	 fi

FORCE:

# The top-level dispatch is split into four groups of tests, each built into
# a binary of its own, because one binary with every test compiles for about
# 20 minutes on one core. TESTS=<group> builds one of them.
ALL_GROUPS  = core ext row train
TOP_GROUPS ?= $(ALL_GROUPS)
TESTS      ?= core
GROUP_JOBS ?= 2
group_defs  = $(foreach g,$(filter-out $(1),$(ALL_GROUPS)),+define+COU_SKIP_$(shell echo $(g) | tr a-z A-Z))

sim-top:
	@mkdir -p $(BUILD)/top-$(TESTS)
	$(VERILATOR) $(SIM_FLAGS) $(call group_defs,$(TESTS)) -f dv/tb/tb.f --top-module tb_top \
	  --Mdir $(BUILD)/top-$(TESTS)/obj -o sim > $(BUILD)/top-$(TESTS)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/top-$(TESTS)/build.log; exit 1; }

sim-top-%:
	@$(MAKE) --no-print-directory sim-top TESTS=$* JOBS=$(GROUP_JOBS)

test-top:
	@$(MAKE) --no-print-directory -j 4 $(addprefix sim-top-,$(TOP_GROUPS))
	@mkdir -p $(BUILD)/top
	@TEST_JOBS=$(TEST_JOBS) KNOWN_FAIL=dv/tests/known_fail.txt dv/run_tests.sh '$(BUILD)/top-%g/obj/sim' $(TOP_LIST) $(BUILD)/top > $(BUILD)/top/results.txt
	@dv/summarize.sh $(BUILD)/top/results.txt

# -----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design and checks its structure
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# -----------------------------------------------------------------------------
# Outside CI
# -----------------------------------------------------------------------------
model:
	dv/murphi/run.sh $(BUILD)/murphi

formal:
	dv/formal/run.sh $(BUILD)/formal

# Mutants: every row of the table, or only the units that have joined CI
mutants:
	dv/mutants/run.sh $(BUILD) $$(tail -n +2 dv/mutants/mutants.tsv | cut -f1)

mutants-ci:
	dv/mutants/run.sh $(BUILD)

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Sign-off: synthesis, layout and netlist checks, outside CI
# -----------------------------------------------------------------------------
# PNR_UNITS lists the units laid out by make pnr, and NETLIST_UNIT the laid-out
# unit whose netlist the two netlist checks take.
PNR_UNITS    ?= cou_cmd_arb cou_refresh cou_apb_cdc cou_addr_map cou_regs cou_rdpath cou_timing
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
