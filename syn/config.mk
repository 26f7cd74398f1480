# =============================================================================
# config.mk : OpenROAD flow settings, ASAP7
# =============================================================================

export PLATFORM            = asap7
export DESIGN_NAME         = erc_top
export DESIGN_NICKNAME     = erc_top_$(ERC_SIZE)

export VERILOG_FILES       = $(shell grep -v '^//' $(ERC_ROOT)/rtl/erc_trig.f | sed 's|^|$(ERC_ROOT)/|')
export SDC_FILE            = $(ERC_ROOT)/syn/constraints.sdc
export VERILOG_TOP_PARAMS  = N_CCOL $(ERC_N_CCOL) N_CROW $(ERC_N_CROW) TAG_BITS 6

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_HIERARCHICAL  = 1
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES)

export CORE_UTILIZATION    = 50
export PLACE_DENSITY       = 0.60

# The event queue (128 x 65 bits) and the decision history are built from
# flops, because ASAP7 has no RAM macro of their shape in the flow.
export SYNTH_MEMORY_MAX_BITS = 16384
