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

.PHONY: all lint lint-verilator lint-slang lint-format test elab elab-units formal coverage coverage-report mutants mutants-equiv mutants-draw pnr synth gatesim target1 target2 target3 clean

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
ELAB_UNITS ?= ingress tr foe unwrap frame egress acq mon csr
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

# Line, branch and cover point figures over the CI set. The tests are built with coverage
# in the folder of make test, and CI runs make test COVERAGE=1 and then coverage-report, so
# that one build of each testbench serves both.
coverage:
	$(MAKE) --no-print-directory test COVERAGE=1; status=$$?; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

coverage-report:
	python3 dv/cover/report.py $(abspath $(BUILD))/tests

# LAYOUT
# pdsp_eq and pdsp_cdc are far past 40,000 cells at any size that keeps the specified
# throughput, so the flow takes them module by module at the shipped parameters (80 lanes,
# 15 taps, 1,024 points). A module past 40,000 cells is taken through its children.
FLOW_WORK ?= $(TMPDIR)/pdsp-flow
FLOW_CORES ?= 4
# Layouts of PNR_SMALL (under 15,000 cells, up to 5 GB) and syntheses run side by side,
# as many as the cores allow, and no more than one per 6 GB of memory for layouts and
# 3 GB for syntheses. PNR_LARGE runs one at a time, because 30,000 cells take about
# 10 GB in detailed routing.
MEMORY_GB := $(shell awk '/MemTotal/ {print int($$2 / 1048576)}' /proc/meminfo)
CORES := $(shell nproc)
min = $(shell echo $$(( $(1) < $(2) ? $(1) : $(2) )) | awk '{print ($$1 < 1) ? 1 : $$1}')
PNR_JOBS ?= $(call min,$(CORES) / $(FLOW_CORES),$(MEMORY_GB) / 6)
SYNTH_JOBS ?= $(call min,$(CORES) / 2,$(MEMORY_GB) / 3)
# Files that module $(1) elaborates with parameters $(2) (pairs of name and value), in
# the order that slang sorts them
UNIT_FILES = $(shell slang -q -f rtl/pdsp.f --top pdsp_$(1) \
  $(shell echo $(2) | xargs -r -n 2 printf -- '-G %s=%s ') --Mmodule /dev/stdout \
  --depfile-trim 2>/dev/null | awk '/^rtl\/.*\.sv$$/ && !seen[$$0]++')

# A run named after a module variant sets MODULE_<run> to the module it takes.
MODULE_cdc_cmul_coef := cdc_cmul
MODULE_cdc_sincos := sincos_reg
MODULE_cdc_cos_table := cos_table
MODULE_eq_slice_sum := adder_tree
MODULE_eq_err_sum := adder_tree
MODULE_eq_check_energy := adder_tree
MODULE_eq_check_dc := adder_tree
MODULE_unwrap_dev_sum := adder_tree
MODULE_foe_delta_sum := adder_tree
MODULE_foe_coarse_sum := adder_tree
MODULE_foe_step_sum := adder_tree
MODULE_mon_evm_sum := adder_tree
MODULE_mon_dev_sum := adder_tree
MODULE_mon_erase_sum := adder_tree
MODULE_cpe_lanes1 := cpe
MODULE_tr_ted_sum := adder_tree
MODULE_cdc_carrier_sum := adder_tree
MODULE_foe_cordic := cordic_vec
MODULE_tr_cordic := cordic_vec
MODULE_tr_ted_1 := tr_ted
MODULE_ingress_lane_1 := ingress_lane
MODULE_ingress_loops_2 := ingress_loops
MODULE_tr_select_8 := tr_select
MODULE_foe_lanes2 := foe
MODULE_unwrap_lanes2 := unwrap
MODULE_egress_lanes16 := egress
MODULE_cdc_spatial_lane_45 := cdc_spatial_lane
$(foreach s,fft0 fft1 ifft0 ifft1,$(eval MODULE_cdc_sdf_$(s) := cdc_sdf))
$(foreach s,fft0 fft1 ifft0 ifft1,$(eval MODULE_cdc_sdf_lane_$(s) := cdc_sdf_lane))
module_of = $(or $(MODULE_$(1)),$(1))

# Parameters of each module as the shipped build instantiates it
PARAMS_eq_check := TAPS 15
PARAMS_eq_update_lane := TAPS 15
PARAMS_eq_block := UPDATE_LANES 8
PARAMS_eq_balance := TAPS 15
PARAMS_eq_rules := TAPS 15
PARAMS_eq_slice := TAPS 15
PARAMS_eq_slice_sum := N 60 IN_W 26 OUT_W 32 GROUP 4 STAGES 3
PARAMS_eq_check_energy := N 120 IN_W 32 OUT_W 40 GROUP 4 STAGES 4
PARAMS_eq_check_dc := N 15 IN_W 16 OUT_W 20 GROUP 4 STAGES 2
PARAMS_eq_err_sum := N 16 IN_W 27 OUT_W 31 GROUP 4 STAGES 2
PARAMS_unwrap_dev_sum := N 320 IN_W 18 OUT_W 27 GROUP 11 STAGES 3
PARAMS_foe_delta_sum := N 160 IN_W 16 OUT_W 24 GROUP 9 STAGES 3
PARAMS_foe_coarse_sum := N 160 IN_W 7 OUT_W 15 GROUP 26 STAGES 2
PARAMS_foe_step_sum := N 160 IN_W 6 OUT_W 14 GROUP 26 STAGES 2
PARAMS_mon_evm_sum := N 160 IN_W 25 OUT_W 33 GROUP 8 STAGES 3
PARAMS_mon_dev_sum := N 160 IN_W 18 OUT_W 26 GROUP 8 STAGES 3
PARAMS_tr_ted := DETECT 128 BLOCK 16 SUM_W 33 HISTORY 5
PARAMS_tr_det := SUM_W 33 ERR_W 12 NORM_W 34 AVERAGE 1
PARAMS_tr_det_angle := SUM_W 33 ERR_W 12 AVERAGE 1
PARAMS_tr_det_norm := M_W 34 NORM_W 34
PARAMS_tr_ted_1 := DETECT 1 BLOCK 16 SUM_W 33 HISTORY 5
PARAMS_ingress_lane_1 := LANES 1
PARAMS_ingress_loops_2 := LANES 2
PARAMS_tr_select_8 := LANES 8
PARAMS_tr_ted_sum := N 129 IN_W 22 OUT_W 33 GROUP 8 STAGES 3
PARAMS_foe_cordic := IN_W 12
PARAMS_tr_cordic := IN_W 34
PARAMS_tr_gearbox := LANES 16
PARAMS_tr_nco := LANES 48
PARAMS_ingress_orth := IN_W 12 RHO_W 16 GAIN_W 16 OUT_W 10
PARAMS_cdc_cmul_coef := B_W 12 SHIFT 11
PARAMS_cdc_sincos := ANGLE_W 16 OUT_W 14
PARAMS_cdc_cos_table := VALUE_W 13
PARAMS_cdc_coef := PAR 256 POINTS 1024
PARAMS_cdc_coef_control := PAR 256 POINTS 1024
PARAMS_cdc_carrier := LANES 80 POINTS 1024
# pdsp_cdc_carrier holds 32 lag products of about 3,500 cells each, so it goes through
# its children, one product, the sum of a component and the measurement.
PARAMS_cdc_carrier_sum := N 32 IN_W 21 OUT_W 26 GROUP 8 STAGES 2
PARAMS_cdc_carrier_bin := POINTS 1024 SUM_W 26 DELAY 4
PARAMS_cdc_recentre := POINTS 1024
PARAMS_cdc_bank_lane := PAR 256 SLOTS 4 WRITERS 8
PARAMS_cdc_bank := PAR 256 SLOTS 4 WRITERS 8
PARAMS_cdc_block := LANES 80 POINTS 1024 PAR 256
PARAMS_cdc_block_window := DEPTH 6
PARAMS_cdc_block_feed := SLOTS 4
PARAMS_cdc_outbuf := LANES 80 POINTS 1024 PAR 256
PARAMS_cdc_outbuf_lane := BEATS 4 BEAT_W 3
PARAMS_cdc_sdf_fft0 := PAR 256 DELAY 2 SLOT_BITS 2 DIT 0 INVERSE 0 SHIFT 0
PARAMS_cdc_sdf_fft1 := PAR 256 DELAY 1 SLOT_BITS 2 DIT 0 INVERSE 0 SHIFT 1
PARAMS_cdc_sdf_ifft0 := PAR 256 DELAY 1 SLOT_BITS 2 DIT 1 INVERSE 1 SHIFT 0
PARAMS_cdc_sdf_ifft1 := PAR 256 DELAY 2 SLOT_BITS 2 DIT 1 INVERSE 1 SHIFT 1
PARAMS_cdc_sdf_lane_fft0 := DELAY 2 DIT 0 INVERSE 0 SHIFT 0
PARAMS_cdc_sdf_lane_fft1 := DELAY 1 DIT 0 INVERSE 0 SHIFT 1
PARAMS_cdc_sdf_lane_ifft0 := DELAY 1 DIT 1 INVERSE 1 SHIFT 0
PARAMS_cdc_sdf_lane_ifft1 := DELAY 2 DIT 1 INVERSE 1 SHIFT 1
PARAMS_cdc_spatial_stage := PAR 256 STAGE 0 SHIFT 0 INVERSE 0
PARAMS_cdc_spatial_lane_45 := LOWER 1 SHIFT 0 W_RE 11585 W_IM -11585
PARAMS_cpe_lane := HALF 5 COEF_W 8
PARAMS_mon_evm := AMP_FRAC 4 TERM_W 24
PARAMS_mon_taps := TAPS 15 ACC_W 48 ACC_SHIFT 16
PARAMS_mon_erase_sum := N 160 IN_W 2 OUT_W 9 GROUP 8 STAGES 3
PARAMS_cpe_lanes1 := LANES 1
PARAMS_csr := LANES 80
PARAMS_unwrap_prefix := LANES 80
PARAMS_foe_lanes2 := LANES 2
PARAMS_unwrap_lanes2 := LANES 2
PARAMS_egress_lanes16 := LANES 16 DEPTH 80

# Layout runs, by unit. A unit past 40,000 cells at its shipped size is laid out through
# its children (pdsp_eq, pdsp_cdc, pdsp_tr, pdsp_ingress, pdsp_cpe, pdsp_mon, pdsp_frame)
# or whole at a reduced lane count (pdsp_foe, pdsp_unwrap, pdsp_egress), and a child that
# is still past about 30,000 cells runs at the largest size below that. Every module of a
# repeated set is one run: a lane-network lane takes its twiddle as a constant, and its
# run stands for every lane with a full multiply (twiddle at 45 degrees).
PNR_EQ := eq_tap eq_check_energy eq_ref_rom eq_err_sum eq_cma eq_slice_sum eq_slice_product \
  eq_check_square eq_check_dc eq_update_lane eq_block eq_balance eq_rules
PNR_CDC := cdc_cos_table cdc_sincos cdc_cmul_coef cdc_cmul cdc_bank_lane cdc_recentre \
  cdc_coef_writer cdc_coef_control cdc_carrier_product cdc_carrier_sum cdc_carrier_bin \
  cdc_sdf_lane_fft0 cdc_sdf_lane_fft1 cdc_sdf_lane_ifft0 cdc_sdf_lane_ifft1 cdc_spatial_lane_45 \
  cdc_block_window cdc_block_feed cdc_outbuf_round cdc_outbuf_lane
PNR_TR := tr_farrow tr_cordic tr_gearbox tr_nco tr_det_angle tr_det_norm tr_ted_element \
  tr_ted_sum tr_ted_1 tr_loop tr_select_8
PNR_INGRESS := ingress_frac ingress_orth ingress_lane_1 ingress_loops_2
PNR_CPE := cpe_lane cpe_lanes1
PNR_MON := mon_evm mon_taps
PNR_FRAME := frame_lock frame_corr_lanes4 frame_slip_lanes32 frame_align_lanes2 \
  frame_out_lanes16 frame_delay
PNR_FOE := foe_lanes2 foe_step_sum foe_coarse_sum foe_delta_sum
PNR_UNWRAP := unwrap_lanes2 unwrap_prefix unwrap_dev_sum
PNR_OTHER := egress_lanes16 acq csr
PNR_MODULES := $(PNR_EQ) $(PNR_CDC) $(PNR_TR) $(PNR_INGRESS) $(PNR_CPE) $(PNR_MON) \
  $(PNR_FRAME) $(PNR_FOE) $(PNR_UNWRAP) $(PNR_OTHER)
# Runs of more than 15,000 cells
PNR_LARGE := eq_tap eq_check_energy eq_rules tr_gearbox tr_nco tr_det_angle tr_ted_1 \
  ingress_lane_1 ingress_loops_2 cpe_lanes1 mon_taps frame_corr_lanes4 frame_slip_lanes32 \
  frame_align_lanes2 frame_out_lanes16 foe_lanes2 unwrap_lanes2 unwrap_dev_sum egress_lanes16 \
  tr_select_8
PNR_SMALL := $(filter-out $(PNR_LARGE),$(PNR_MODULES))

# The flow's own make takes one step at a time and stops at its first failure, whatever
# jobs and -k the calling make was given, because its steps are not safe side by side.
define flow_run
	mkdir -p $(FLOW_WORK)/$(1)
	cd $(FLOW_WORK)/$(1) && $(MAKE) -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  DESIGN_NAME=pdsp_$(call module_of,$(2)) PDSP_ROOT=$(abspath .) \
	  PDSP_FILES="$(abspath $(call UNIT_FILES,$(call module_of,$(2)),$(3)))" \
	  PDSP_PARAMS="$(3)" WORK_HOME=$(FLOW_WORK)/$(1) NUM_CORES=$(FLOW_CORES) $(4)
endef

# Every run is tried, and make fails at the end if any of them failed.
pnr:
	$(MAKE) --no-print-directory -k $(PNR_LARGE:%=pnr-%); large=$$?; \
	  $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_SMALL:%=pnr-%) || exit 1; exit $$large

# pdsp_frame is past 40,000 cells at any lane count (76,885 at 2 lanes), so it goes through
# as its children. Its own logic sits in pdsp_frame_align and pdsp_frame_out, and what is
# left in pdsp_frame is wiring and the status word (45 cells at 2 lanes), which has no run.
# A child past about 30,000 cells at 80 lanes runs at the largest lane count below that,
# with the records that pdsp_frame gives it there.
MODULE_frame_corr_lanes4 := frame_corr
MODULE_frame_slip_lanes32 := frame_slip
MODULE_frame_align_lanes2 := frame_align
MODULE_frame_out_lanes16 := frame_out
MODULE_frame_delay := ram_1r1w
PARAMS_frame_lock := LANES 80
PARAMS_frame_corr_lanes4 := LANES 4
PARAMS_frame_slip_lanes32 := LANES 32 RECORDS 32
PARAMS_frame_align_lanes2 := LANES 2
PARAMS_frame_out_lanes16 := LANES 16
# The delay line of pdsp_frame at 80 lanes, 55 lines of 2,906 bits in 46 macros
PARAMS_frame_delay := WIDTH 2906 DEPTH 55

# The 3,881 pins of the tap energy sum do not fit the die perimeter at the default
# utilization of 40% (3,660 places), so its core is made larger.
FLOW_ARGS_eq_check_energy := CORE_UTILIZATION=34
# Likewise for the 2,585 pins of the delta sum of pdsp_foe and the 5,788 of the deviation
# sum of pdsp_unwrap, which would fill about 95% and 140% of the places at 40%.
FLOW_ARGS_foe_delta_sum := CORE_UTILIZATION=30
FLOW_ARGS_unwrap_dev_sum := CORE_UTILIZATION=15
# The 5,892 pins of the rules, most of them the taps in and their re-seed values out,
# need a die perimeter of 566 um, about twice that of its cells at 40%.
FLOW_ARGS_eq_rules := CORE_UTILIZATION=9

pnr-%:
	$(call flow_run,pnr_$*,$*,$(PARAMS_$*),$(FLOW_ARGS_$*))
	python3 syn/check_layout.py $(FLOW_WORK)/pnr_$*/reports/asap7/pdsp_$(call module_of,$*)/base \
	  $(FLOW_WORK)/pnr_$*/logs/asap7/pdsp_$(call module_of,$*)/base

# SYNTHESIS AND TIMING
# Every unit whole at the largest lane count that Yosys maps in about 20 minutes, and every
# structure whose depth grows with the lane count alone at 80 lanes. pdsp_eq, pdsp_cdc,
# pdsp_tr and pdsp_ingress take hours at any whole size (pdsp_cdc at one lane and 64 points
# is 695,716 cells in 111 minutes), so they are synthesized and timed through the modules
# of their layout runs.
SYNTH_UNITS := foe cpe unwrap frame egress acq mon csr
SYNTH_SIZE_foe := LANES 8
SYNTH_SIZE_unwrap := LANES 8
SYNTH_SIZE_cpe := LANES 2
SYNTH_SIZE_mon := LANES 2
SYNTH_SIZE_frame := LANES 2
SYNTH_PARTS := tr_gearbox tr_nco tr_select tr_loop ingress_loops foe_delta_sum foe_coarse_sum \
  foe_step_sum mon_evm_sum mon_dev_sum mon_erase_sum unwrap_prefix unwrap_dev_sum frame_slip \
  frame_lock
SYNTH_SIZE_tr_gearbox := LANES 80
SYNTH_SIZE_tr_nco := LANES 80
SYNTH_SIZE_tr_select := LANES 80
SYNTH_SIZE_ingress_loops := LANES 80
SYNTH_SIZE_frame_slip := LANES 80 RECORDS 128
SYNTH_SIZE_frame_lock := LANES 80

synth:
	$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(SYNTH_UNITS:%=synth-%) $(SYNTH_PARTS:%=synth-%) \
	  $(foreach run,$(PNR_EQ) $(PNR_CDC) $(PNR_TR) $(PNR_INGRESS),synth-$(run))

# SYNTH_PARAMS (for example LANES 8) overrides a unit's size.
synth-%:
	$(call flow_run,synth_$*,$*,$(or $(SYNTH_PARAMS),$(SYNTH_SIZE_$*),$(PARAMS_$*)),synth $(FLOW_ARGS_$*))
	head -4 $(FLOW_WORK)/synth_$*/reports/asap7/pdsp_$(call module_of,$*)/base/1_synth_timing.rpt
	awk '$$1 == "WC" && $$2 == "setup_data" { seen = 1; if ($$3 !~ /^-?[0-9.]+$$/ || $$3 < 0) bad = 1 } \
	  END { if (!seen || bad) print "FAIL: setup slack on data paths at WC"; exit !seen || bad }' \
	  $(FLOW_WORK)/synth_$*/reports/asap7/pdsp_$(call module_of,$*)/base/1_synth_timing.rpt

# GATE LEVEL
# The top does not synthesize here at its smallest size, so the reset check from unknown
# state runs on the netlists of pdsp_csr and pdsp_egress, which drive every control output.
# The egress depth is the top's default at GATE_LANES (72 + 96 / 4).
GATE_LANES ?= 4
GATE_DEPTH ?= 96
GATE_WORK = $(abspath $(BUILD))/gate
GATE_NETLIST = $(GATE_WORK)/synth_$(1)/results/asap7/pdsp_$(1)/base/1_2_yosys.v
STDCELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gatesim:
	$(MAKE) synth-csr FLOW_WORK=$(GATE_WORK) SYNTH_PARAMS="LANES $(GATE_LANES)"
	$(MAKE) synth-egress FLOW_WORK=$(GATE_WORK) SYNTH_PARAMS="LANES $(GATE_LANES) DEPTH $(GATE_DEPTH)"
	iverilog -g2012 -o $(GATE_WORK)/reset -P tb_gate_reset.LANES=$(GATE_LANES) \
	  rtl/pdsp_pkg.sv dv/unit/ram/pdk_macros.sv dv/gate/tb_gate_reset.sv \
	  $(call GATE_NETLIST,csr) $(call GATE_NETLIST,egress) $(STDCELL_MODELS)
	vvp -n $(GATE_WORK)/reset | tee $(GATE_WORK)/reset.log
	grep -q "gate reset check passed" $(GATE_WORK)/reset.log

mutants:
	python3 dv/mutants/mutants.py run --units "$(MUTANT_UNITS)" --jobs $${JOBS:-4}

mutants-equiv:
	python3 dv/mutants/mutants.py equiv

mutants-draw:
	python3 dv/mutants/mutants.py draw --units "$(MUTANT_UNITS)"

clean:
	rm -rf $(BUILD)
