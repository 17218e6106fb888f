# polska-dsp build and check targets

SHELL := bash
BUILD ?= build
LANES ?= 16
# Yosys runs out of memory on the full-size transforms, so elab reads a reduced size
ELAB_LANES ?= 4
ELAB_POINTS ?= 64
export TMPDIR ?= /tmp

BUILDS := default nocdc nomon
FILELIST_default := rtl/pdsp.f
FILELIST_nocdc := rtl/pdsp_nocdc.f
FILELIST_nomon := rtl/pdsp_nomon.f
PARAMS_default :=
PARAMS_nocdc := -GENABLE_CDC=0
PARAMS_nomon := -GENABLE_MON=0

RTL := $(wildcard rtl/*.sv)

.PHONY: all lint lint-verilator lint-slang lint-format test elab elab-units formal coverage coverage-report mutants mutants-equiv mutants-draw pnr synth target1 target2 target3 clean

# Units whose mutants run in CI: those whose rows were last run on RTL this tree still holds.
MUTANT_UNITS ?= acq mon egress ingress tr eq cdc foe cpe unwrap frame csr

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator: $(BUILDS:%=lint-verilator-%)

lint-verilator-%:
	verilator --lint-only -Wall rtl/lint.vlt -f $(FILELIST_$*) --top-module pdsp_top \
	  $(PARAMS_$*) -GLANES=$(LANES)

lint-slang: $(BUILDS:%=lint-slang-%)

lint-slang-%:
	slang -q -f $(FILELIST_$*) --top pdsp_top $(subst -G,-G ,$(PARAMS_$*)) -G LANES=$(LANES)

lint-format:
	@for f in $(RTL); do verible-verilog-format --verify $$f || { echo "format: $$f"; exit 1; }; done

test:
	JOBS=$${JOBS:-4} MARK=ci BUILD=$(abspath $(BUILD)) dv/run_tests.sh

# Every line of the list, with the results written into the test plan
.PHONY: regress
regress:
	JOBS=$${JOBS:-4} BUILD=$(abspath $(BUILD)) dv/run_tests.sh; status=$$?; \
	  python3 dv/plan_results.py $(abspath $(BUILD))/tests doc/verification.rst; exit $$status

# Every unit is also read alone at its shipped size, kept hierarchical, in at most 9 GB.
# The units that need more are left out of ELAB_UNITS and listed in the README. They
# are read one at a time, so that make -j never holds two of them in memory.
ELAB_UNITS ?= egress acq csr
ELAB_MEMORY_KB ?= 9437184

elab: $(BUILDS:%=elab-%) elab-units

elab-units:
	@for unit in $(ELAB_UNITS); do $(MAKE) --no-print-directory elab-unit-$$unit || exit 1; done

elab-unit-%:
	@mkdir -p $(BUILD)
	ulimit -v $(ELAB_MEMORY_KB); yosys -q -l $(BUILD)/elab_unit_$*.log -p "read_slang \
	  --ignore-assertions $(call UNIT_FILES,$*) --top pdsp_$*; hierarchy -check -top pdsp_$*; \
	  proc; opt_clean; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert"

elab-%:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab_$*.log -p "read_slang --ignore-assertions -f $(FILELIST_$*) \
	  --top pdsp_top $(subst -G,-G ,$(PARAMS_$*)) -G LANES=$(ELAB_LANES) -G CDC_POINTS=$(ELAB_POINTS); \
	  hierarchy -check -top pdsp_top; proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert"

# Targets of the requirements, long runs outside CI. TARGET_ARGS passes options to the
# script, for example --snr to give target 2 its operating point.
target1 target2 target3:
	python3 dv/chan/targets.py $(subst target,,$@) --build $(abspath $(BUILD))/targets $(TARGET_ARGS)

# One recipe per proof, so that make -j runs them side by side. sby fails on a proof
# that is not decided.
PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

formal: $(PROOFS:%=formal-%)

formal-%:
	@mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/$* dv/formal/$*.sby >$(BUILD)/formal/$*.log 2>&1 \
	  || { tail -n 20 $(BUILD)/formal/$*.log; exit 1; }
	@grep -h "DONE" $(BUILD)/formal/$*.log

# Line, branch and cover point figures over the CI set, built with coverage. After
# make test COVERAGE=1, coverage-report reads the runs of make test, so that one build
# of each testbench serves both.
coverage:
	JOBS=$${JOBS:-4} MARK=ci COVERAGE=1 BUILD=$(abspath $(BUILD))/coverage dv/run_tests.sh; \
	  status=$$?; python3 dv/cover/report.py $(abspath $(BUILD))/coverage/tests || status=1; \
	  exit $$status

coverage-report:
	python3 dv/cover/report.py $(abspath $(BUILD))/tests

# LAYOUT
# pdsp_cdc and pdsp_eq go through the flow unit by unit at reduced sizes, and
# synth takes every unit at full size through synthesis and timing only.
FLOW_WORK ?= $(TMPDIR)/pdsp-flow
FLOW_CORES ?= 4
PNR_UNITS := eq cdc
UNIT_FILES = rtl/pdsp_pkg.sv rtl/pdsp_ram_1r1w.sv rtl/pdsp_ram_1p.sv $(SHARED_$(1)) \
  $(filter-out rtl/pdsp_pkg.sv,$(wildcard rtl/pdsp_$(1).sv rtl/pdsp_$(1)_*.sv))
# Shared blocks that a unit instantiates
SHARED_eq := rtl/pdsp_adder_tree.sv
SHARED_cdc := rtl/pdsp_sincos.sv rtl/pdsp_cos_table.sv
SHARED_foe := rtl/pdsp_adder_tree.sv rtl/pdsp_cordic_vec.sv
SHARED_cpe := rtl/pdsp_cordic_vec.sv rtl/pdsp_sincos.sv rtl/pdsp_cos_table.sv
SHARED_unwrap := rtl/pdsp_adder_tree.sv rtl/pdsp_sincos.sv rtl/pdsp_cos_table.sv
SHARED_mon := rtl/pdsp_adder_tree.sv rtl/pdsp_sincos.sv rtl/pdsp_cos_table.sv
SHARED_tr := rtl/pdsp_cordic_vec.sv
# Repeated modules of the units that cannot finish at full size, taken alone at full width
SHARED_eq_slice := rtl/pdsp_adder_tree.sv
SHARED_cdc_spatial_stage := rtl/pdsp_cdc_pkg.sv
PNR_PARAMS_eq := LANES 2 TAPS 3
PNR_PARAMS_cdc := LANES 2 POINTS 64
SYNTH_UNITS := ingress cdc tr eq foe cpe unwrap frame egress acq mon csr

define flow_run
	mkdir -p $(FLOW_WORK)/$(1)
	cd $(FLOW_WORK)/$(1) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  DESIGN_NAME=pdsp_$(2) PDSP_ROOT=$(abspath .) PDSP_FILES="$(abspath $(call UNIT_FILES,$(2)))" \
	  PDSP_PARAMS="$(3)" WORK_HOME=$(FLOW_WORK)/$(1) NUM_CORES=$(FLOW_CORES) $(4)
endef

pnr: $(PNR_UNITS:%=pnr-%)

pnr-%:
	$(call flow_run,pnr_$*,$*,$(PNR_PARAMS_$*),)
	python3 syn/check_layout.py $(FLOW_WORK)/pnr_$*/reports/asap7/pdsp_$*/base \
	  $(FLOW_WORK)/pnr_$*/logs/asap7/pdsp_$*/base

# A unit that does not finish at full size on a 23 GB machine is taken at the largest
# size that finished, and its repeated module alone at full width.
SYNTH_PARTS := eq_slice cdc_spatial_stage
SYNTH_SIZE_eq := LANES 2 TAPS 3
SYNTH_SIZE_cdc := LANES 2 POINTS 64
SYNTH_SIZE_eq_slice := TAPS 15
SYNTH_SIZE_cdc_spatial_stage := PAR 256 STAGE 0

synth: $(SYNTH_UNITS:%=synth-%) $(SYNTH_PARTS:%=synth-%)

# SYNTH_PARAMS (for example LANES 8) overrides a unit's size.
synth-%:
	$(call flow_run,synth_$*,$*,$(or $(SYNTH_PARAMS),$(SYNTH_SIZE_$*)),synth)
	head -4 $(FLOW_WORK)/synth_$*/reports/asap7/pdsp_$*/base/1_synth_timing.rpt

mutants:
	python3 dv/mutants/mutants.py run --units "$(MUTANT_UNITS)" --jobs $${JOBS:-4}

mutants-equiv:
	python3 dv/mutants/mutants.py equiv

mutants-draw:
	python3 dv/mutants/mutants.py draw --units "$(MUTANT_UNITS)"

clean:
	rm -rf $(BUILD)
