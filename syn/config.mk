# one config for every unit, UNIT names the module and UNIT_PARAMS its size
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(shell sed 's|^|$(REPO)/|' $(REPO)/$(UNIT_F))
export VERILOG_INCLUDE_DIRS = $(REPO)/rtl
export VERILOG_DEFINES = -D SYNTHESIS -D GCT_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE = $(REPO)/syn/constraints.sdc
export INPUT_MAX_SHARE
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL ?= 0

# memories and corners
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan and repair
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Hold is repaired to 10 ps rather than 0 because routing and extraction take a
# few picoseconds off the repaired port paths at the BC corner.
export HOLD_SLACK_MARGIN ?= 10

export POST_SYNTH_TCL = $(REPO)/syn/unused_inputs.tcl
export PRE_CTS_TCL = $(REPO)/syn/hold_buffers.tcl
export POST_FINAL_REPORT_TCL = $(REPO)/syn/corners.tcl
