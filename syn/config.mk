export HDP_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
NUM_CHANNELS ?= 1

export PLATFORM = asap7
export DESIGN_NAME = hdp_top
export DESIGN_NICKNAME = hdp_top_$(NUM_CHANNELS)ch

export VERILOG_FILES = $(addprefix $(HDP_ROOT)/,$(shell sed -e 's,//.*,,' $(HDP_ROOT)/rtl/hdp_top.f))
export VERILOG_TOP_PARAMS = NUM_CHANNELS $(NUM_CHANNELS)
export SDC_FILE = $(HDP_ROOT)/syn/hdp_top.sdc

# CORNERS
# WC stays first. The flow writes every driving cell of the constraints with the library of the first
# corner, and a cell of that library is mapped to the other corner, but a BC cell would be timed with
# its fast figures at WC as well.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Every macro that the RAM wrappers can pick is listed; a LEF that no instance uses costs nothing.
HDP_MACROS = fakeram7_2048x39 fakeram_256x64 fakeram7_256x32 fakeram7_128x64 fakeregfile_64x64 \
  fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(HDP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HDP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# Each macro has all its signal pins on one side edge in M4, two or three tracks apart. The wide
# halo left and right leaves room for those wires to turn onto M3 and M5 before the next macro.
export MACRO_PLACE_HALO = 10 4
# Rows stop 6 um short of a macro's sides, so that no cell pins or cell wiring crowd the pin columns.
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2
export GDS_ALLOW_EMPTY = fake.*
export POST_MACRO_PLACE_TCL = $(HDP_ROOT)/syn/macro_align.tcl
export PRE_IO_PLACEMENT_TCL = $(HDP_ROOT)/syn/port_pins.tcl
export POST_DETAIL_ROUTE_TCL = $(HDP_ROOT)/syn/route_again.tcl

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# TIMING
# Hold is repaired to 15 ps over the estimate of global routing, because the extracted wires of
# the final report can move a path that only just met by a few ps.
export HOLD_SLACK_MARGIN = 15
export PRE_CTS_TCL = $(HDP_ROOT)/syn/clock_tree.tcl
export POST_CTS_TCL = $(HDP_ROOT)/syn/corner_report.tcl
export POST_FINAL_REPORT_TCL = $(HDP_ROOT)/syn/corner_report.tcl
