# One configuration for every unit run through the flow. The Makefile sets
# DESIGN_NAME, PDSP_FILES and PDSP_PARAMS.
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(PDSP_FILES)
export VERILOG_TOP_PARAMS = $(PDSP_PARAMS)
export SDC_FILE = $(PDSP_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Hold is repaired to 20 ps above zero at CTS and global routing, because detailed
# routing can take a few ps of what the global route estimate left (pdsp_eq_cma ended
# at -0.86 ps at BC with no margin).
export HOLD_SLACK_MARGIN = 20

# RAM macros behind the wrappers
export VERILOG_DEFINES = -D PDSP_RAM_MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib

# Reports for the checks
export POST_SYNTH_TCL = $(PDSP_ROOT)/syn/synth_timing.tcl
export POST_FINAL_REPORT_TCL = $(PDSP_ROOT)/syn/corner_slack.tcl

# Hold buffer cap of the repairs
export PRE_CTS_TCL = $(PDSP_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PDSP_ROOT)/syn/hold_repair.tcl
