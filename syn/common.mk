# =============================================================================
# common.mk : flow settings shared by the top and the core
# =============================================================================

ERC_FILE_LIST               ?= rtl/erc_trig.f

export PLATFORM              = asap7
export VERILOG_FILES         = $(shell grep -v '^//' $(ERC_ROOT)/$(ERC_FILE_LIST) | sed 's|^|$(ERC_ROOT)/|')
export VERILOG_DEFINES       = -D ERC_ASAP7_CG

export SYNTH_HDL_FRONTEND    = slang
export SYNTH_HIERARCHICAL    = 1
export SYNTH_ARGS            = -noabc
export ADDER_MAP_FILE        =
export SYNTH_MEMORY_MAX_BITS = 4096

export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION      = 50
export PLACE_DENSITY         = 0.60
