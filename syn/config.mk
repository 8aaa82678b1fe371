# OpenROAD flow configuration, one for every unit laid out by make pnr.
# DESIGN_NAME, FD_LANES and FD_FILES come from the Makefile.
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)_l$(FD_LANES)
export VERILOG_FILES = $(FD_FILES)
export VERILOG_DEFINES = -DFD_LANES=$(FD_LANES) -DSYNTHESIS
export SDC_FILE = $(FD_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export SKIP_LAST_GASP = 1
