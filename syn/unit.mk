# =============================================================================
# unit.mk : OpenROAD flow settings of one unit synthesized alone, ASAP7
# =============================================================================

include $(ERC_ROOT)/syn/common.mk

export DESIGN_NAME         = $(ERC_UNIT)
export DESIGN_NICKNAME     = $(ERC_UNIT)
export SDC_FILE            = $(ERC_ROOT)/syn/$(ERC_UNIT).sdc

ifneq ($(ERC_UNIT_PARAMS),)
export VERILOG_TOP_PARAMS  = $(ERC_UNIT_PARAMS)
endif
