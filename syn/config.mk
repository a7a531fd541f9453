export DESIGN_NAME ?= slv_top
export PLATFORM = asap7
export DESIGN_NICKNAME = salavan_mimo

export VERILOG_FILES = $(sort $(wildcard $(DESIGN_DIR)/../rtl/common/*.v) \
                              $(wildcard $(DESIGN_DIR)/../rtl/front/*.v) \
                              $(wildcard $(DESIGN_DIR)/../rtl/lane/*.v) \
                              $(wildcard $(DESIGN_DIR)/../rtl/stats/*.v) \
                              $(wildcard $(DESIGN_DIR)/../rtl/back/*.v)) \
                       $(DESIGN_DIR)/../rtl/slv_top.v
export VERILOG_INCLUDE_DIRS = $(DESIGN_DIR)/../rtl/include
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export SYNTH_HIERARCHICAL = 1

# pins on every track: slv_dispatch and slv_ingest have more port bits than
# every second track of their die edge holds
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# room for the hold buffers of slv_dispatch: its 512-bit vector path from
# input to output and its 512-bit channel input into registers need more
# buffers than the unit has cells, which fill a core at 45 %
ifeq ($(DESIGN_NAME),slv_dispatch)
export CORE_UTILIZATION = 25
endif

# a hold margin for slv_chan_store and slv_stats: detailed routing takes up
# to 6 ps from register pairs after the last hold repair
ifneq ($(filter $(DESIGN_NAME),slv_chan_store slv_stats),)
export HOLD_SLACK_MARGIN = 10
endif

export POST_CTS_TCL = $(DESIGN_DIR)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/layout_report.tcl
