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

.PHONY: all lint lint-verilator lint-slang elab test cases unit sim ort synth mutants formal clean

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
test: cases
	@mkdir -p $(BUILD)/logs
	@$(PYTHON) tools/test_tools.py > $(BUILD)/logs/tools.log 2>&1 & tools=$$!; \
	bash dv/unit/run_units.sh $(BUILD)/unit $(SEED) > $(BUILD)/logs/unit.log 2>&1 & unit=$$!; \
	JOBS=$(JOBS) bash dv/tests/run_tests.sh $(BUILD) $(SEED) > $(BUILD)/logs/tests.log 2>&1; tests=$$?; \
	status=0; \
	wait $$tools || status=1; \
	wait $$unit || status=1; \
	test $$tests -eq 0 || status=1; \
	for part in tools unit tests; do echo "== $$part"; cat $(BUILD)/logs/$$part.log; done; \
	echo "== ort_check"; \
	$(PYTHON) tools/ort_check.py $(BUILD)/cases/m160d6.json $(BUILD)/cases/bkg.evt $(BUILD)/scores.out || status=1; \
	exit $$status

ort:
	$(PYTHON) tools/ort_check.py $(BUILD)/cases/m160d6.json $(BUILD)/cases/bkg.evt $(BUILD)/scores.out

# =============================================================================
# Synthesis (OpenROAD flow, ASAP7)
# =============================================================================
SYN_WORK ?= $(abspath $(BUILD)/syn)

SYN_ARGS  = DESIGN_CONFIG=$(abspath syn/config.mk) ETN_ROOT=$(CURDIR) \
            ETN_FEATURES=64 ETN_ENGINES=16 ETN_DEPTH=6 ETN_CLASSES=4 \
            WORK_HOME=$(SYN_WORK)

synth:
	@mkdir -p $(SYN_WORK)
	cd $(SYN_WORK) && $(MAKE) -f $(FLOW_HOME)/Makefile $(SYN_ARGS) NUM_CORES=$(JOBS) synth
	$(PYTHON) syn/report.py --work $(SYN_WORK) --root .
	@libs="$$(cd $(SYN_WORK) && $(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile \
	  $(SYN_ARGS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	ETN_LIBS="$$libs" ETN_SDC=$(abspath syn/constraint.sdc) \
	ETN_NETLIST=$(SYN_WORK)/results/asap7/etn_top/base/1_2_yosys.v \
	sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_WORK)/sta.log 2>&1; \
	status=$$?; grep -v '^Warning' $(SYN_WORK)/sta.log; exit $$status

# =============================================================================
# Mutants
# =============================================================================
mutants:
	bash dv/mutants/run_mutants.sh $(BUILD)/mutants

# =============================================================================
# Formal
# =============================================================================
# The equivalence proof of planted fault m01. make mutants runs it too, as the
# check of that row.
formal:
	bash dv/formal/run_m01.sh $(BUILD)/formal_m01

clean:
	rm -rf $(BUILD)
