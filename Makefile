# =============================================================================
# Makefile : Etna-BDT build, lint, test and synthesis
# =============================================================================

SEED     ?= 11
export PYTHON ?= python3
BUILD    ?= build
JOBS     ?= $(shell nproc)
export TMPDIR ?= /tmp

RTL_F    := rtl/etn_top.f
SVA_F    := rtl/etn_sva.f
MACRO_F  := dv/macros/macros.f
VLT      := rtl/lint/waivers.vlt

# Shipped and tested builds, named F<features>_E<engines>_D<depth>_C<classes>
DEFAULT_BUILD := F64_E16_D6_C4
LINT_BUILDS   := F64_E16_D6_C4 F16_E4_D4_C1 F64_E16_D8_C4 F32_E5_D5_C2

params_of = $$(echo $(1) | sed -E 's/F([0-9]+)_E([0-9]+)_D([0-9]+)_C([0-9]+)/-GFEATURES=\1 -GENGINES=\2 -GDEPTH=\3 -GCLASSES=\4/')

ASAP7_LIB    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_NAMES  := $(notdir $(basename $(shell cat $(MACRO_F))))
MACRO_LIBS   := $(foreach m,$(MACRO_NAMES),$(ASAP7_LIB)/$(m).lib)
CELL_LIBS    := $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
                $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz
ELAB_BUILDS  := F64_E16_D6_C4 F16_E4_D4_C1

.PHONY: all lint lint-verilator lint-slang elab test cases unit sim ort synth mutants formal coverage clean

all: lint elab test

# =============================================================================
# Lint
# =============================================================================
lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for b in $(LINT_BUILDS); do \
	  echo "verilator lint $$b"; \
	  verilator --lint-only -Wall --top-module etn_top $(VLT) \
	    $(call params_of,$$b) \
	    -f $(RTL_F) -f $(SVA_F) -f $(MACRO_F); \
	done

lint-slang:
	@set -e; for b in $(LINT_BUILDS); do \
	  echo "slang $$b"; \
	  slang --top etn_top -q \
	    $(call params_of,$$b) \
	    -f $(RTL_F) -f $(SVA_F) -f $(MACRO_F); \
	done

# =============================================================================
# Elaboration checks in Yosys
# =============================================================================
# Latches, loops, undriven and multiply driven nets stop the run. The clock
# gate and the AND-OR wrapper are library cells under SYNTHESIS, so no latch
# is intended anywhere.
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; test -n "$(FLOW_HOME)" || { echo "FLOW_HOME not set"; exit 1; }; \
	for b in $(ELAB_BUILDS); do \
	  echo "yosys elab $$b"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p " \
	    read_liberty -lib $(MACRO_LIBS) $(CELL_LIBS); \
	    read_slang -DSYNTHESIS --top etn_top $(call params_of,$$b) -f $(RTL_F); \
	    hierarchy -check -top etn_top; \
	    proc; \
	    opt_clean; \
	    check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	done

# =============================================================================
# Tests
# =============================================================================
cases:
	@mkdir -p $(BUILD)/cases
	bash tools/gen_cases.sh $(BUILD)/cases

unit:
	bash dv/unit/run_units.sh $(BUILD)/unit $(SEED)

sim:
	bash dv/tests/build_sim.sh $(BUILD) $(DEFAULT_BUILD)

# The tool self-test and the unit testbenches run beside the top-level list,
# each into its own log. The logs are printed in this order once all have
# ended, and any failure fails the target.
#
# The list and the unit testbenches run from the coverage builds (assertions
# on, cover modules bound), and their counts are kept in $(COV_BUILD) for make
# coverage. The record of the runs is written only when the sources did not
# change while they ran.
test: cases
	@mkdir -p $(BUILD)/logs $(BUILD)/unit
	@rm -rf $(COV_BUILD)/runs $(COV_BUILD)/data; mkdir -p $(COV_BUILD)/data; \
	rm -f $(BUILD)/unit/*.dat; \
	sources=$$(bash dv/coverage/run_coverage.sh --digest); \
	export COVERAGE=1 ETN_COVERAGE_DIR=$(COV_BUILD)/data; \
	$(PYTHON) tools/test_tools.py > $(BUILD)/logs/tools.log 2>&1 & tools=$$!; \
	bash dv/unit/run_units.sh $(BUILD)/unit $(SEED) > $(BUILD)/logs/unit.log 2>&1 & unit=$$!; \
	JOBS=$(JOBS) bash dv/tests/run_tests.sh $(BUILD) $(SEED) > $(BUILD)/logs/tests.log 2>&1; tests=$$?; \
	status=0; \
	wait $$tools || status=1; \
	wait $$unit; units=$$?; \
	test $$units -eq 0 || status=1; \
	test $$tests -eq 0 || status=1; \
	if [ "$$(bash dv/coverage/run_coverage.sh --digest)" = "$$sources" ]; then \
	  printf '%s %s\n' seed $(SEED) sources $$sources tests $$tests unit $$units \
	    unit_dir $(BUILD)/unit unit_log $(BUILD)/logs/unit.log tests_log $(BUILD)/logs/tests.log \
	    > $(COV_BUILD)/runs; \
	fi; \
	for part in tools unit tests; do echo "== $$part"; cat $(BUILD)/logs/$$part.log; done; \
	echo "== ort_check"; \
	$(PYTHON) tools/ort_check.py $(BUILD)/cases/m160d6.json $(BUILD)/cases/bkg.evt $(BUILD)/scores.out || status=1; \
	exit $$status

ort:
	$(PYTHON) tools/ort_check.py $(BUILD)/cases/m160d6.json $(BUILD)/cases/bkg.evt $(BUILD)/scores.out

# Seed sweep of chosen lines of the test list, outside CI, for example
# make sweep SEEDS=1-50 SWEEP_RUNS='^long_random$' SWEEP_BUILDS='own F16_E4_D4_C1'
.PHONY: sweep
SEEDS        ?= 1-50
SWEEP_BUILD  ?= $(BUILD)/sweep
SWEEP_BUILDS ?= own
SWEEP_JOBS   ?= 3

sweep: $(SWEEP_BUILD)/cases/cases.list
	@test -n "$(value SWEEP_RUNS)" || { echo "SWEEP_RUNS not set, for example SWEEP_RUNS='^long_random$$'"; exit 2; }
	JOBS=$(SWEEP_JOBS) bash dv/tests/sweep.sh $(SWEEP_BUILD) '$(SEEDS)' '$(value SWEEP_RUNS)' '$(SWEEP_BUILDS)'

$(SWEEP_BUILD)/cases/cases.list:
	@mkdir -p $(@D)
	bash tools/gen_cases.sh $(@D)

# =============================================================================
# Coverage
# =============================================================================
# The counts of make test are read when its record matches the seed and the
# sources. Otherwise the test list and the unit testbenches run again from
# instrumented builds in $(COV_BUILD), with case files of their own.
COV_BUILD ?= $(BUILD)/coverage

coverage:
	JOBS=$(JOBS) bash dv/coverage/run_coverage.sh $(COV_BUILD) $(SEED) $(COV_BUILD)/cases

# =============================================================================
# Synthesis (OpenROAD flow, ASAP7)
# =============================================================================
SYN_WORK ?= $(abspath $(BUILD)/syn)

SYN_ARGS  = DESIGN_CONFIG=$(abspath syn/config.mk) ETN_ROOT=$(CURDIR) \
            ETN_FEATURES=64 ETN_ENGINES=16 ETN_DEPTH=6 ETN_CLASSES=4 \
            WORK_HOME=$(SYN_WORK)

# The flow only tracks the RTL files, so its earlier synthesis results are
# removed first and a change in syn/ or an include is never missed. The cell
# table and the timing both print before either can fail the target.
synth:
	@mkdir -p $(SYN_WORK)
	cd $(SYN_WORK) && $(MAKE) -f $(FLOW_HOME)/Makefile $(SYN_ARGS) clean_synth
	cd $(SYN_WORK) && $(MAKE) -f $(FLOW_HOME)/Makefile $(SYN_ARGS) NUM_CORES=$(JOBS) synth
	@status=0; \
	$(PYTHON) syn/report.py --work $(SYN_WORK) --root . || status=1; \
	libs="$$(cd $(SYN_WORK) && $(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile \
	  $(SYN_ARGS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	ETN_LIBS="$$libs" ETN_SDC=$(abspath syn/constraint.sdc) \
	ETN_NETLIST=$(SYN_WORK)/results/asap7/etn_top/base/1_2_yosys.v \
	sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_WORK)/sta.log 2>&1 || status=1; \
	grep -v '^Warning' $(SYN_WORK)/sta.log; \
	exit $$status

# =============================================================================
# Layout and gate level (OpenROAD flow, ASAP7)
# =============================================================================
# The shipped build is past 40,000 cells, so make pnr lays it out unit by
# unit, each at the shipped size from the one config and SDC. UNIT=name lays
# out one unit, and make -j N pnr runs N units side by side.
.PHONY: pnr gate

# Binning is laid out here as one of its eight identical lanes, and whole by
# pnr-binning_hier below, with the lanes as hard blocks. Flat, its detailed
# routing needs more memory than the machine has.
PNR_UNITS   := event_in bin_lane bin_bank engine score_reduce decision latency_seq \
               model_loader spy playback axi_port regs
PNR_OTHERS  := binning
UNIT        ?=
PNR_WORK    ?= $(abspath $(BUILD)/pnr)
PNR_CORES   ?= $(JOBS)

# With the 2 um halo of the config the macro placer leaves slivers of rows
# that the power grid cannot reach, and the PDN step stops (PDN-0179).
PNR_HALO    ?= 5 5

pnr_args     = DESIGN_CONFIG=$(abspath syn/config.mk) ETN_ROOT=$(CURDIR) ETN_UNIT=$(1) \
               WORK_HOME=$(PNR_WORK)/$(1) MACRO_PLACE_HALO="$(PNR_HALO)"

pnr: $(addprefix pnr-,$(if $(UNIT),$(UNIT),$(PNR_UNITS)))

# The flow tracks only the RTL files, so earlier results are removed first.
# PNR_RESUME=1 keeps them, to finish a run that stopped. The flow's own make
# runs with -j1, because under a parallel parent it asks for the floorplan
# SDC before the floorplan step has written it.
FLOW_MAKE    = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile
pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME not set"; exit 1; }
	@test -n "$(filter $*,$(PNR_UNITS) $(PNR_OTHERS))" || { echo "unknown unit $*, units: $(PNR_UNITS) $(PNR_OTHERS)"; exit 1; }
	@mkdir -p $(PNR_WORK)/$*
	$(if $(filter 1,$(PNR_RESUME)),,cd $(PNR_WORK)/$* && $(FLOW_MAKE) $(call pnr_args,$*) clean_all)
	cd $(PNR_WORK)/$* && $(FLOW_MAKE) $(call pnr_args,$*) NUM_CORES=$(PNR_CORES)
	cd $(PNR_WORK)/$* && $(FLOW_MAKE) $(call pnr_args,$*) \
	  run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=pnr_sta > /dev/null
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK)/$* --design etn_$*

# Binning with its lanes as hard blocks: the lane is laid out once as a block
# with its abstract views, and etn_binning is laid out with eight instances
# of it. PNR_RESUME=1 keeps the results of both, to finish a run that stopped.
HIER_WORK   = $(PNR_WORK)/binning_hier
HIER_LANE   = $(HIER_WORK)/lane/results/asap7/etn_bin_lane/base
hier_args   = DESIGN_CONFIG=$(abspath syn/config.mk) ETN_ROOT=$(CURDIR) ETN_HIER=1 \
              MACRO_PLACE_HALO="$(PNR_HALO)"
hier_lane   = $(hier_args) ETN_UNIT=bin_lane WORK_HOME=$(HIER_WORK)/lane
hier_top    = $(hier_args) ETN_UNIT=binning WORK_HOME=$(HIER_WORK)/top ETN_LANE_ABSTRACT=$(HIER_LANE)

.PHONY: pnr-binning_hier
pnr-binning_hier:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME not set"; exit 1; }
	@mkdir -p $(HIER_WORK)/lane $(HIER_WORK)/top
	$(if $(filter 1,$(PNR_RESUME)),,cd $(HIER_WORK)/lane && $(MAKE) -f $(FLOW_HOME)/Makefile $(hier_lane) clean_all)
	cd $(HIER_WORK)/lane && $(MAKE) -f $(FLOW_HOME)/Makefile $(hier_lane) NUM_CORES=$(PNR_CORES)
	cd $(HIER_WORK)/lane && $(MAKE) -f $(FLOW_HOME)/Makefile $(hier_lane) generate_abstract
	cd $(HIER_WORK)/lane && $(MAKE) -f $(FLOW_HOME)/Makefile $(hier_lane) \
	  run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=pnr_sta > /dev/null
	$(PYTHON) syn/pnr_report.py --work $(HIER_WORK)/lane --design etn_bin_lane
	$(if $(filter 1,$(PNR_RESUME)),,cd $(HIER_WORK)/top && $(MAKE) -f $(FLOW_HOME)/Makefile $(hier_top) clean_all)
	cd $(HIER_WORK)/top && $(MAKE) -f $(FLOW_HOME)/Makefile $(hier_top) NUM_CORES=$(PNR_CORES)
	cd $(HIER_WORK)/top && $(MAKE) -f $(FLOW_HOME)/Makefile $(hier_top) \
	  run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=pnr_sta > /dev/null
	$(PYTHON) syn/pnr_report.py --work $(HIER_WORK)/top --design etn_binning

# The gate-level checks run on the synthesized netlist of the reduced build,
# which the flow's synthesis step makes in its own folder.
GATE_BUILD   ?= F16_E4_D4_C1
GATE_WORK    ?= $(abspath $(BUILD)/gate_syn)
gate_size     = $(shell echo $(GATE_BUILD) | sed -E 's/F([0-9]+)_E([0-9]+)_D([0-9]+)_C([0-9]+)/ETN_FEATURES=\1 ETN_ENGINES=\2 ETN_DEPTH=\3 ETN_CLASSES=\4/')
GATE_ARGS     = DESIGN_CONFIG=$(abspath syn/config.mk) ETN_ROOT=$(CURDIR) $(gate_size) WORK_HOME=$(GATE_WORK)
GATE_NETLIST ?= $(GATE_WORK)/results/asap7/etn_top/base/1_2_yosys.v

# The flow repeats its synthesis only when an RTL file is newer than its
# netlist.
gate:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME not set"; exit 1; }
	@mkdir -p $(GATE_WORK)
	cd $(GATE_WORK) && $(MAKE) -f $(FLOW_HOME)/Makefile $(GATE_ARGS) NUM_CORES=$(JOBS) synth
	bash dv/gate/run_gate.sh $(GATE_NETLIST) $(abspath $(BUILD)/gate) $(GATE_BUILD) $(SEED)

# Reset from X on the netlist of every unit laid out. A unit with no netlist
# of the stage under PNR_WORK fails. GATE_STAGE=synth takes the synthesized
# netlists instead of the routed ones, and UNIT=name runs one unit.
.PHONY: gate-units
GATE_STAGE  ?= routed

gate-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME not set"; exit 1; }
	$(PYTHON) dv/gate/run_gate_units.py --pnr $(PNR_WORK) --stage $(GATE_STAGE) \
	  --out $(abspath $(BUILD)/gate_units) $(if $(UNIT),$(UNIT),$(PNR_UNITS))

# =============================================================================
# Mutants
# =============================================================================
mutants:
	bash dv/mutants/run_mutants.sh $(BUILD)/mutants

# =============================================================================
# Formal
# =============================================================================
# Every proof, four at a time. The equivalence proof of planted fault m01 is
# run by make mutants as the check of its row, and here only when named.
formal:
	FORMAL_JOBS=4 bash dv/formal/run_formal.sh $(BUILD)/formal

clean:
	rm -rf $(BUILD)
