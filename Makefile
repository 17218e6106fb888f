# polska-dsp build and check targets

SHELL := bash
BUILD ?= build
LANES ?= 16
export TMPDIR ?= /tmp

BUILDS := default nocdc nomon
FILELIST_default := rtl/pdsp.f
FILELIST_nocdc := rtl/pdsp_nocdc.f
FILELIST_nomon := rtl/pdsp_nomon.f
PARAMS_default :=
PARAMS_nocdc := -GENABLE_CDC=0
PARAMS_nomon := -GENABLE_MON=0

RTL := $(wildcard rtl/*.sv)

.PHONY: all lint lint-verilator lint-slang lint-format test elab formal mutants mutants-draw clean

# Units whose mutants run in CI: those whose own tests pass
MUTANT_UNITS ?= acq mon

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "verilator lint $$b"; \
	  verilator --lint-only -Wall -Irtl rtl/lint.vlt -f $(FILELIST_$$b) --top-module pdsp_top \
	    $(PARAMS_$$b) -GLANES=$(LANES) || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "slang $$b"; \
	  slang -q -Irtl -f $(FILELIST_$$b) --top pdsp_top \
	    $$(echo "$(PARAMS_$$b)" | sed 's/-G/-G /g') -G LANES=$(LANES) || exit 1; \
	done

lint-format:
	@for f in $(RTL); do verible-verilog-format --verify $$f || { echo "format: $$f"; exit 1; }; done

test:
	JOBS=$${JOBS:-4} BUILD=$(abspath $(BUILD)) dv/run_tests.sh

elab:
	@mkdir -p $(BUILD)
	@for b in $(BUILDS); do \
	  echo "yosys elab $$b"; \
	  yosys -q -l $(BUILD)/elab_$$b.log -p "read_slang --ignore-assertions -Irtl -F $(FILELIST_$$b) --top pdsp_top \
	    $$(echo "$(PARAMS_$$b)" | sed 's/-G/-G /g') -G LANES=$(LANES); \
	    hierarchy -check -top pdsp_top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert" || exit 1; \
	done

formal:
	@for f in dv/formal/*.sby; do sby -f -d $(BUILD)/formal/$$(basename $$f .sby) $$f || exit 1; done

mutants:
	python3 dv/mutants/mutants.py run --units "$(MUTANT_UNITS)" --jobs $${JOBS:-4}

mutants-draw:
	python3 dv/mutants/mutants.py draw --units "$(MUTANT_UNITS)"

clean:
	rm -rf $(BUILD)
