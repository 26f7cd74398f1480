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

# Register file macros behind erc_ram_1r1w
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2
