export PLATFORM = asap7

# data TCM banks and program TCM of the RAM wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY = fake.*

# slow corner for the steps, both corners for timing repair and reports
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.62
export MACRO_PLACE_HALO = 2 2

# hold is repaired with 15 ps to spare, because the last repair runs on the
# global routes and the detailed routes took up to 10 ps of hold slack at the
# fast corner from the RAM macros' data pins. The hold uncertainty covers only
# the variation of the clock tree, so it leaves this loss to the margin.
export HOLD_SLACK_MARGIN = 15

# reset timing switched on behind the placement
export PRE_CTS_TCL = $(PNR_HOME)/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/corner_report.tcl
