# =============================================================================
# erc_sort.mk : OpenROAD flow settings of erc_sort alone, ASAP7
# =============================================================================

ERC_UNIT ?= erc_sort
ERC_N_DC ?= 200
include $(ERC_ROOT)/syn/unit.mk

export VERILOG_FILES      = $(shell grep -v '^//' $(ERC_ROOT)/rtl/erc_stream.f | sed 's|^|$(ERC_ROOT)/|')
export VERILOG_TOP_PARAMS = N_DC $(ERC_N_DC)

# FSM extraction takes the round-robin pointers over N_DC requests for state
# machines and does not finish, so it is turned off. The hierarchical flow
# runs its first pass without SYNTH_ARGS, so the unit is flattened.
export SYNTH_ARGS         = -noabc -nofsm
export SYNTH_HIERARCHICAL = 0

# RAM macros behind erc_ram_1r1w: lists, payload, free list and BCID table
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2
