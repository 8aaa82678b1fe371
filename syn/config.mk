# OpenROAD flow configuration, one for every unit or lane-level module laid
# out by make pnr. DESIGN_NAME, FD_LANES, FD_FILES and FD_NICKNAME come from
# the layout script.
export PLATFORM = asap7
export DESIGN_NICKNAME = $(FD_NICKNAME)
export VERILOG_FILES = $(FD_FILES)
export VERILOG_DEFINES = -DFD_LANES=$(FD_LANES) -DSYNTHESIS
export SDC_FILE = $(FD_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =
export CORNER = WC
export CORNERS = WC BC

# RAM macros of the wrappers
FD_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(FD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# A configuration copy is a row of flops between its ports, and the hold
# budget of its outputs adds about four buffers per flop, so it starts with
# room for them
ifeq ($(DESIGN_NAME),fd_cfg_copy)
export CORE_UTILIZATION = 10
endif
# The equalizer's lane sums have 3,531 ports, more than the pin slots
# around a die at 40%
ifeq ($(DESIGN_NAME),fd_eq_lane_sum)
export CORE_UTILIZATION = 30
endif
# The queues' hold repair adds about 18,000 buffers to 35,000 cells, more
# than detailed placement could place at 40%
ifeq ($(DESIGN_NAME),fd_eq_queues)
export CORE_UTILIZATION = 30
endif
# The performance monitor's capture RAM is 24 macros, over two thirds of its
# area, so it has a floorplan of its own (its macro and pin files)
ifeq ($(DESIGN_NAME),fd_perfmon)
export DIE_AREA = 0 0 130 158
export CORE_AREA = 1.08 1.08 128.92 156.92
export MACRO_PLACEMENT_TCL = $(FD_ROOT)/syn/fd_perfmon_macros.tcl
export IO_CONSTRAINTS = $(FD_ROOT)/syn/fd_perfmon_pins.tcl
export PLACE_PINS_ARGS = -exclude top:* -exclude left:58-158 -exclude right:58-158
# Larger leaf clusters take a level out of the register tree. Each 10 to
# 20 ps of latency there costs a hold buffer on most of the 650 input bits.
export CTS_CLUSTER_SIZE = 50
export CTS_CLUSTER_DIAMETER = 80
export CTS_BUF_DISTANCE = 100
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.55
export SKIP_LAST_GASP = 1

# Hold is repaired on global-route parasitics, and the extraction after
# detailed routing gave up to about 20 ps less hold slack at BC, so the repair
# keeps 40 ps in hand
export HOLD_SLACK_MARGIN = 40
export PRE_CTS_TCL = $(FD_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(FD_ROOT)/syn/pnr_repair.tcl

# Setup, hold, recovery and removal slack per corner and unrouted nets for the
# layout table
export POST_FINAL_REPORT_TCL = $(FD_ROOT)/syn/pnr_corners.tcl
