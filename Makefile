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
SIM_MODEL  := dv/tb/abr_pin_watch_pkg.sv dv/tb/abr_array_model.sv dv/tb/abr_rom_model.sv dv/tb/abr_cam_model.sv
MACRO_MDL  := syn/fakeram7_models.v syn/abr_cam_macro.v
MIN_PARAMS := -GNumLanes=1 -GHasSelftest=0 -GHasFuseProg=0 -GHasDump=0
# Builds with one option left out, besides the default and the minimal build
OPTION_OFF := HasSelftest HasFuseProg HasDump HasEccLog HasVmin HasRomCam
SV_FILES    = $(shell git ls-files 'rtl/*.sv' 'dv/*.sv' 'dv/*.svh')

.PHONY: all lint lint-verilator lint-slang lint-format lint-regs elab test test-build \
        coverage mutants mutant-proofs mutant-draw sweep rom-signature synth synth-unit pnr \
        pnr-unit pnr-report gate formal clean ci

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
	$(VERILATOR) --lint-only -Wall -Irtl --top-module abr_top -f $(RTL_F) $(SIM_MODEL)
	$(VERILATOR) --lint-only -Wall -Irtl --top-module abr_top -f $(RTL_F) $(SIM_MODEL) $(MIN_PARAMS)
	for option in $(OPTION_OFF); do \
	  $(VERILATOR) --lint-only -Wall -Irtl --top-module abr_top -f $(RTL_F) $(SIM_MODEL) \
	    -G$$option=0 || exit 1; \
	done
	$(VERILATOR) --lint-only -Wall -Irtl --top-module abr_top -DABR_SYNTH -DSYNTHESIS -f $(RTL_F) $(MACRO_MDL)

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

# Proofs of the mutants that no input sequence can observe (an eqy miter or a
# SymbiYosys proof per row, dv/mutants/mutant_<id>.*, and the bench survivors of
# dv/mutants/bench_mutants.tsv), and the merge's slot-reject check that kills
# mutant 10
mutant-proofs:
	$(PYTHON) scripts/mutants.py prove --build $(BUILD) --jobs 2
	@mkdir -p $(BUILD)/mutants
	sby -f --prefix $(BUILD)/mutants/abr_merge_slot_check dv/mutants/abr_merge_slot_check.sby

mutant-draw:
	$(PYTHON) scripts/mutants.py draw --count $(COUNT) --units "$(UNITS)"

# BITMAP SIZING SWEEP
sweep:
	@mkdir -p $(BUILD)/sweep
	cc -std=c11 -O2 -Wall -Idv/model -o $(BUILD)/sweep/abr_sweep dv/sweep/abr_sweep.c \
	  dv/model/abr_faultmap.c dv/model/abr_alloc.c -lm
	$(BUILD)/sweep/abr_sweep

# EXPECTED ROM SIGNATURES
# The testbench include is generated from the C model's ROM images and
# committed; the model check fails when it is out of date.
rom-signature:
	@mkdir -p $(BUILD)/model
	cc -std=c11 -O2 -Wall -Idv/model -o $(BUILD)/model/abr_rom_signature \
	  dv/model/gen/abr_rom_signature.c dv/model/abr_romcam_model.c
	$(BUILD)/model/abr_rom_signature > dv/tb/abr_rom_signature.svh

# SYNTHESIS (outside CI)
synth:
	bash syn/run_synth.sh $(BUILD)/synth

# One unit on its own through the same flow, for example UNIT=abr_ucode_store
UNIT      ?= abr_march_engine
UNIT_WORK  = $(abspath $(BUILD))/synth-$(UNIT)
UNIT_FLOW  = make -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) \
  WORK_HOME=$(UNIT_WORK) NUM_CORES=$${NUM_CORES:-2}

synth-unit:
	@mkdir -p $(UNIT_WORK)
	cd $(UNIT_WORK) && rm -rf results reports logs objects && $(UNIT_FLOW) synth && \
	  $(UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=abr_sta
	@grep "Chip area for" $(UNIT_WORK)/reports/asap7/$(UNIT)/base/synth_stat.txt | tail -n 1
	@grep -E "^(worst|unit) " $(UNIT_WORK)/reports/asap7/$(UNIT)/base/abr_sta.rpt

# LAYOUT (outside CI)
# The flow takes the design unit by unit (the units are listed in
# syn/config.mk), each from synthesis to the final report, and
# syn/pnr_sta.tcl then times the routed unit at both corners. make pnr runs
# every unit in turn, make pnr-unit UNIT=tag_collar one of them, and
# make pnr-report prints the table of what has run.
PNR_UNITS := $(shell sed -n 's/^PNR_UNITS := //p' syn/config.mk)
PNR_WORK   = $(abspath $(BUILD))/pnr
PNR_FLOW   = make -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) \
  WORK_HOME=$(PNR_WORK) NUM_CORES=$${NUM_CORES:-4}

pnr:
	@fail=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || fail=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report && [ $$fail -eq 0 ]

pnr-unit:
	@[ -n "$$FLOW_HOME" ] || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(filter $(UNIT),$(PNR_UNITS))" ] || { echo "FAIL pnr: UNIT must be one of $(PNR_UNITS)"; exit 1; }
	@mkdir -p $(PNR_WORK)
	cd $(PNR_WORK) && $(PNR_FLOW) clean_all && $(PNR_FLOW) finish && \
	  $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=abr_pnr

pnr-report:
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) --units "$(PNR_UNITS)"

# GATE-LEVEL TEST (outside CI)
# The synthesized netlist with the ASAP7 cell models and the macro models in
# Icarus, from unknown state. It uses GATE_NETLIST, and runs make synth first
# when that file is missing. The fuse image comes from the C model's encoder,
# and the expected repair, chain image, programmed store, run-time repair and
# Vmin sweep from the C model. The ROM images and the expected group 12
# results come from the ROM and CAM model. Icarus has no DPI, so the CAM
# macro is the plain-Verilog model in dv/gate instead of the synthesis stub.
# The cell models' ifnone paths draw a warning per cell, which is filtered.
GATE_DIR      = $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/synth/results/asap7/abr_top/base/1_2_yosys.v
GATE_CYCLES  ?= 200000
GATE_SECONDS ?= 7200
ASAP7_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SIM      = $(GATE_DIR)/abr_gate.vvp
GATE_VLTSTD   = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
GATE_MACROS   = syn/fakeram7_models.v dv/gate/abr_cam_macro_model.v

gate:
	@command -v iverilog >/dev/null || { echo "FAIL gate: iverilog not found"; exit 1; }
	@[ -n "$$FLOW_HOME" ] && ls $(ASAP7_CELLS)/*RVT*.v >/dev/null 2>&1 || \
	  { echo "FAIL gate: no ASAP7 cell models, FLOW_HOME is not set"; exit 1; }
	@[ -f "$(GATE_NETLIST)" ] || $(MAKE) --no-print-directory synth
	@[ -f "$(GATE_NETLIST)" ] || { echo "FAIL gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	cc -std=c11 -O2 -Wall -Idv/model -I$(GATE_VLTSTD) -o $(GATE_DIR)/abr_gate_fuse \
	  dv/gate/abr_gate_fuse.c dv/model/abr_fuse.c dv/model/abr_alloc.c dv/model/abr_faultmap.c \
	  dv/model/abr_ecc_repair.c dv/model/abr_ecclog.c dv/model/abr_vmin_model.c \
	  dv/model/abr_march_model.c dv/model/abr_mem_model.c dv/model/abr_romcam_model.c
	$(GATE_DIR)/abr_gate_fuse $(GATE_DIR)/fuse.hex $(GATE_DIR)/expect.hex $(GATE_DIR)/repair.hex \
	  $(GATE_DIR)/ecc.hex $(GATE_DIR)/vmin.hex $(GATE_DIR)/rom.hex $(GATE_DIR)/romcam.hex
	sed -n -e "s/^#define \(ABR_[A-Z0-9_]*\) 0x\([0-9A-F]*\)u$$/\`define \1 32'h\2/p" \
	  -e "s/^#define \(ABR_[A-Z0-9_]*\) \([0-9]*\)u$$/\`define \1 \2/p" sw/abr_regs.h \
	  > $(GATE_DIR)/abr_gate_regs.svh
	$(PYTHON) dv/gate/gate_rams.py $(GATE_NETLIST) > $(GATE_DIR)/abr_gate_rams.svh
	rm -f $(GATE_SIM)
	iverilog -g2012 -o $(GATE_SIM) -s abr_gate_tb -I $(GATE_DIR) \
	  -Pabr_gate_tb.FuseHex=\"$(GATE_DIR)/fuse.hex\" \
	  -Pabr_gate_tb.ExpectHex=\"$(GATE_DIR)/expect.hex\" \
	  -Pabr_gate_tb.RepairHex=\"$(GATE_DIR)/repair.hex\" \
	  -Pabr_gate_tb.EccHex=\"$(GATE_DIR)/ecc.hex\" \
	  -Pabr_gate_tb.VminHex=\"$(GATE_DIR)/vmin.hex\" \
	  -Pabr_gate_tb.RomHex=\"$(GATE_DIR)/rom.hex\" \
	  -Pabr_gate_tb.RomcamHex=\"$(GATE_DIR)/romcam.hex\" \
	  -Pabr_gate_tb.MaxCycles=$(GATE_CYCLES) \
	  dv/gate/abr_gate_tb.sv $(GATE_NETLIST) $(GATE_MACROS) $(ASAP7_CELLS)/*RVT*.v \
	  $(ASAP7_CELLS)/empty.v > $(GATE_DIR)/compile.log 2>&1; rc=$$?; \
	  grep -v "sorry: ifnone with an edge-sensitive path" $(GATE_DIR)/compile.log; exit $$rc
	@set -o pipefail; timeout $(GATE_SECONDS) vvp -n $(GATE_SIM) | tee $(GATE_DIR)/gate.log; \
	  rc=$$?; line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(GATE_DIR)/gate.log | tail -n 1); \
	  if [ $$rc -eq 124 ]; then echo "FAIL gate: time-out after $(GATE_SECONDS) s"; \
	    echo "0 passed, 1 failed"; exit 1; fi; \
	  if [ -z "$$line" ]; then echo "FAIL gate: no tally (exit $$rc)"; echo "0 passed, 1 failed"; \
	    exit 1; fi; \
	  [ $$rc -eq 0 ] && [ "$${line#*passed, }" = "0 failed" ]

# Every stage runs; lint, elab and formal count as one check each, test, coverage
# and mutants by their own tallies. A stage whose tally is missing counts as failed.
# Lint, elab and formal run one tool at a time, so each runs in a process of
# its own beside the test stage. They keep the normal priority: at a lower one
# they were starved until the mutants left cores idle and ended last. Their
# output is printed when they end, and every stage's wall time after it.
CI_CHECKS := lint elab formal
CI_STAGES := test coverage mutants

ci:
	@mkdir -p $(BUILD); rm -f $(BUILD)/checks.out $(BUILD)/times.out; pass=0; fail=0; \
	for stage in $(CI_CHECKS); do \
	  rm -f $(BUILD)/$$stage.verdict $(BUILD)/$$stage.time; \
	  ( start=$$(date +%s); \
	    if $(MAKE) --no-print-directory $$stage > $(BUILD)/$$stage.out 2>&1; \
	    then echo "PASS $$stage"; else echo "FAIL $$stage"; fi > $(BUILD)/$$stage.verdict; \
	    echo "TIME $$stage $$(( $$(date +%s) - start )) s" > $(BUILD)/$$stage.time ) & \
	done; \
	for stage in $(CI_STAGES); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$stage 2>&1 | tee $(BUILD)/$$stage.out; \
	  echo "TIME $$stage $$(( $$(date +%s) - start )) s" >> $(BUILD)/times.out; \
	done; \
	wait; \
	for stage in $(CI_CHECKS); do \
	  cat $(BUILD)/$$stage.out; cat $(BUILD)/$$stage.verdict 2>/dev/null >> $(BUILD)/checks.out; \
	  cat $(BUILD)/$$stage.time 2>/dev/null >> $(BUILD)/times.out; \
	done; \
	touch $(BUILD)/checks.out; cat $(BUILD)/checks.out $(BUILD)/times.out; \
	for stage in $(CI_CHECKS); do \
	  if grep -qx "PASS $$stage" $(BUILD)/checks.out; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); grep -qx "FAIL $$stage" $(BUILD)/checks.out || echo "FAIL $$stage: no result"; fi; \
	done; \
	for stage in $(CI_STAGES); do \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/$$stage.out | tail -n 1); \
	  if [ -z "$$line" ]; then fail=$$((fail + 1)); echo "FAIL $$stage: no tally"; continue; fi; \
	  pass=$$((pass + $${line%% passed*})); \
	  rest=$${line#*passed, }; fail=$$((fail + $${rest%% failed*})); \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

clean:
	rm -rf $(BUILD)
