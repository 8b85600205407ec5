export PLATFORM = asap7

# make pnr gives the block (DESIGN_NAME) and its synthesized netlist (SYNTH_NETLIST_FILES)
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(DESIGN_DIR)/layout.sdc

# slow corner for optimization, both corners for signoff
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# memory macros that the RAM wrapper can pick
MACRO_NAMES = fakeram7_64x256 fakeram7_128x64 fakeram_256x64 fakeram7_256x32 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The units stay modules through the layout, so that the routed netlist can be proved equal to the
# source one unit at a time.
export OPENROAD_HIERARCHICAL = 1

# floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export IO_CONSTRAINTS = $(DESIGN_DIR)/pins.tcl

# timing repair
export TNS_END_PERCENT = 100
# Hold is repaired with 5 ps to spare, because the repair times the wires of global routing and
# detailed routing left two paths into memory write-data pins just under zero at BC.
export HOLD_SLACK_MARGIN = 5
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timing.tcl

# figures for the layout table, after the flow's own final report
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/layout_report.tcl
