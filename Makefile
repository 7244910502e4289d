# Arcturus-BISR build and checks

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
export TMPDIR := /tmp

RTL_F      := rtl/abr.f
RTL_SRC    := $(shell cat $(RTL_F))
SIM_MODEL  := dv/tb/abr_array_model.sv
MACRO_MDL  := syn/fakeram7_models.v
MIN_PARAMS := -GNumLanes=1 -GHasSelftest=0 -GHasFuseProg=0 -GHasDump=0
# Builds with one option left out, besides the default and the minimal build
OPTION_OFF := HasSelftest HasFuseProg HasDump
SV_FILES    = $(shell git ls-files 'rtl/*.sv' 'dv/*.sv' 'dv/*.svh')

.PHONY: all lint lint-verilator lint-slang lint-format lint-regs elab test test-build \
        coverage mutants mutant-proofs mutant-draw sweep synth synth-unit formal clean ci

all: lint test elab

# LINT
# The synthesis view is linted with the defines the synthesis flow sets.
lint: lint-regs lint-format lint-verilator lint-slang

lint-regs:
	$(PYTHON) sw/gen_regs.py --check

lint-format:
	@bad=0; for f in $(SV_FILES); do \
	  verible-verilog-format --flagfile=.verible-format --verify $$f >/dev/null 2>&1 || \
	    { echo "not formatted: $$f"; bad=1; }; \
	done; [ $$bad -eq 0 ] && echo "format: every file formatted"

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module abr_top -f $(RTL_F) $(SIM_MODEL)
	$(VERILATOR) --lint-only -Wall --top-module abr_top -f $(RTL_F) $(SIM_MODEL) $(MIN_PARAMS)
	for option in $(OPTION_OFF); do \
	  $(VERILATOR) --lint-only -Wall --top-module abr_top -f $(RTL_F) $(SIM_MODEL) \
	    -G$$option=0 || exit 1; \
	done
	$(VERILATOR) --lint-only -Wall --top-module abr_top -DABR_SYNTH -DSYNTHESIS -f $(RTL_F) $(MACRO_MDL)

lint-slang:
	$(SLANG) -q --top abr_top $(RTL_SRC) $(SIM_MODEL)
	$(SLANG) -q --top abr_top $(RTL_SRC) $(SIM_MODEL) -G NumLanes=1 -G HasSelftest=0 \
	  -G HasFuseProg=0 -G HasDump=0
	for option in $(OPTION_OFF); do \
	  $(SLANG) -q --top abr_top $(RTL_SRC) $(SIM_MODEL) -G $$option=0 || exit 1; \
	done
	$(SLANG) -q --top abr_top -D ABR_SYNTH -D SYNTHESIS $(RTL_SRC) $(MACRO_MDL)

# ELABORATION
# The macros are black boxes; every other cell must be free of latches, loops,
# undriven and multiply driven nets. Each build is elaborated on its own.
ELAB_BUILDS := default minimal $(OPTION_OFF)
elab_params = $(if $(filter default,$(1)),,$(if $(filter minimal,$(1)),\
  -G NumLanes=1 -G HasSelftest=0 -G HasFuseProg=0 -G HasDump=0,-G $(1)=0))

elab:
	@mkdir -p $(BUILD)/elab
	@$(foreach build,$(ELAB_BUILDS),\
	  $(YOSYS) -q -l $(BUILD)/elab/$(build).log -p "read_verilog -lib $(MACRO_MDL); \
	    read_slang -DABR_SYNTH -DSYNTHESIS $(call elab_params,$(build)) $(RTL_SRC); \
	    hierarchy -check -top abr_top; proc; flatten; opt_clean; check -assert -nolatches" \
	  && echo "elab: abr_top $(build) clean" || exit 1;)

# TESTS
# Every test build counts lines, branches and cover points, and every run
# writes its own data file for the coverage target.
test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) --coverage

# COVERAGE
# Reads the data of the last make test. A missing data file, an empty merge, a
# stale or reached exclusion and an unhit cover point fail the target.
coverage:
	$(PYTHON) scripts/coverage.py --build $(BUILD)

# FORMAL
# Every proof in dv/formal runs. A missing tool, a failed or undecided proof
# and an empty proof list all fail the target.
FORMAL_SBY := $(sort $(wildcard dv/formal/*.sby))

formal:
	@command -v sby >/dev/null || { echo "FAIL formal: sby not found"; exit 1; }
	@[ -n "$(FORMAL_SBY)" ] || { echo "FAIL formal: no .sby file in dv/formal"; exit 1; }
	@mkdir -p $(BUILD)/formal; fail=0; \
	for sby in $(FORMAL_SBY); do \
	  name=$$(basename $$sby .sby); \
	  if sby -f --prefix $(BUILD)/formal/$$name $$sby > $(BUILD)/formal/$$name.log 2>&1; then \
	    echo "PASS formal $$name"; \
	  else fail=1; echo "FAIL formal $$name (log: $(BUILD)/formal/$$name.log)"; fi; \
	done; [ $$fail -eq 0 ]

# MUTANTS
mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD) --jobs $(JOBS)

# Equivalence proofs of mutants that no input sequence can observe, the bounded
# check behind the surviving search mutant and the merge's slot-reject proof
mutant-proofs:
	$(PYTHON) scripts/mutants.py prove --build $(BUILD) --jobs 2
	@mkdir -p $(BUILD)/mutants
	sby -f --prefix $(BUILD)/mutants/abr_search_check dv/mutants/abr_search_check.sby
	sby -f --prefix $(BUILD)/mutants/abr_merge_slot_check dv/mutants/abr_merge_slot_check.sby

mutant-draw:
	$(PYTHON) scripts/mutants.py draw --count $(COUNT) --units "$(UNITS)"

# BITMAP SIZING SWEEP
sweep:
	@mkdir -p $(BUILD)/sweep
	cc -std=c11 -O2 -Wall -Idv/model -o $(BUILD)/sweep/abr_sweep dv/sweep/abr_sweep.c \
	  dv/model/abr_faultmap.c dv/model/abr_alloc.c -lm
	$(BUILD)/sweep/abr_sweep

# SYNTHESIS (outside CI)
synth:
	bash syn/run_synth.sh $(BUILD)/synth

# One unit on its own through the same flow, for example UNIT=abr_ucode_store
UNIT      ?= abr_march_engine
UNIT_WORK  = $(abspath $(BUILD))/synth-$(UNIT)
UNIT_FLOW  = make -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/unit.mk UNIT=$(UNIT) \
  WORK_HOME=$(UNIT_WORK) NUM_CORES=$${NUM_CORES:-2}

synth-unit:
	@mkdir -p $(UNIT_WORK)
	cd $(UNIT_WORK) && rm -rf results reports logs objects && $(UNIT_FLOW) synth && \
	  $(UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=abr_sta
	@grep "Chip area for" $(UNIT_WORK)/reports/asap7/$(UNIT)/base/synth_stat.txt | tail -n 1
	@grep -E "^(worst|unit) " $(UNIT_WORK)/reports/asap7/$(UNIT)/base/abr_sta.rpt

# Every stage runs; lint, elab and formal count as one check each, test, coverage
# and mutants by their own tallies. A stage whose tally is missing counts as failed.
ci:
	@mkdir -p $(BUILD); pass=0; fail=0; \
	for stage in lint elab formal; do \
	  if $(MAKE) --no-print-directory $$stage; then pass=$$((pass + 1)); echo "PASS $$stage"; \
	  else fail=$$((fail + 1)); echo "FAIL $$stage"; fi; \
	done; \
	for stage in test coverage mutants; do \
	  $(MAKE) --no-print-directory $$stage 2>&1 | tee $(BUILD)/$$stage.out; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$$stage.out | tail -n 1); \
	  if [ -z "$$line" ]; then fail=$$((fail + 1)); echo "FAIL $$stage: no tally"; continue; fi; \
	  pass=$$((pass + $${line%% passed*})); \
	  rest=$${line#*passed, }; fail=$$((fail + $${rest%% failed*})); \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

clean:
	rm -rf $(BUILD)
