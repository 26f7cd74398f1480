# =============================================================================
# config.mk : OpenROAD flow settings of either top, ASAP7
# =============================================================================

include $(ERC_ROOT)/syn/common.mk

ERC_TOP                   ?= erc_top
ERC_TOP_PARAMS            ?= TAG_BITS 6

export DESIGN_NAME         = $(ERC_TOP)
export DESIGN_NICKNAME     = $(ERC_TOP)_$(ERC_SIZE)
export SDC_FILE            = $(ERC_ROOT)/syn/constraints.sdc
export VERILOG_TOP_PARAMS  = N_CCOL $(ERC_N_CCOL) N_CROW $(ERC_N_CROW) $(ERC_TOP_PARAMS)

# The front end elaborates every instance as a module of its own. With
# ERC_UNITS set, those position-free units are synthesized once each from
# unit.mk and left as black boxes here, and every module of the top is kept.
# ERC_KEEP_SIZE flattens modules below that many gate equivalents instead,
# for a periphery whose merge tree would otherwise map a thousand small
# modules one by one.
ifneq ($(ERC_UNITS),)
export SYNTH_BLACKBOXES        = $(ERC_UNITS)
export SYNTH_CANONICALIZE_TCL  = $(ERC_ROOT)/syn/blackbox.tcl
export SYNTH_MINIMUM_KEEP_SIZE = $(ERC_KEEP_SIZE)
endif

# Register file macros behind erc_ram_1r1w
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2
