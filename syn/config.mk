# =============================================================================
# config.mk : OpenROAD flow settings of the TRIG top, ASAP7
# =============================================================================

include $(ERC_ROOT)/syn/common.mk

export DESIGN_NAME         = erc_top
export DESIGN_NICKNAME     = erc_top_$(ERC_SIZE)
export SDC_FILE            = $(ERC_ROOT)/syn/constraints.sdc
export VERILOG_TOP_PARAMS  = N_CCOL $(ERC_N_CCOL) N_CROW $(ERC_N_CROW) TAG_BITS 6

# The front end elaborates every instance as a module of its own. With
# ERC_UNITS set, those position-free units are synthesized once each from
# unit.mk and left as black boxes here, and every module of the top is kept,
# because the size rule that flattens small modules has no cost for a black
# box.
ifneq ($(ERC_UNITS),)
export SYNTH_BLACKBOXES        = $(ERC_UNITS)
export SYNTH_CANONICALIZE_TCL  = $(ERC_ROOT)/syn/blackbox.tcl
export SYNTH_MINIMUM_KEEP_SIZE =
endif

# RAM macros behind erc_ram_1r1w: the event queue and the BCID table
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2
