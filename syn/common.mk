# =============================================================================
# common.mk : flow settings shared by the top and the core
# =============================================================================

ERC_FILE_LIST               ?= rtl/erc_trig.f

export PLATFORM              = asap7
ERC_SOURCES                  = $(shell grep -v '^//' $(ERC_ROOT)/$(ERC_FILE_LIST) | sed 's|^|$(ERC_ROOT)/|')

# The front end elaborates the body of every instance, black boxes included,
# and 2,400 core bodies need some 50 GB. A block with ERC_STUB_DIR reads the
# port-only copies found there in place of those units' sources.
ifneq ($(ERC_STUB_DIR),)
export VERILOG_FILES         = $(foreach file,$(ERC_SOURCES),$(firstword \
                                 $(wildcard $(ERC_STUB_DIR)/$(notdir $(file))) $(file)))
else
export VERILOG_FILES         = $(ERC_SOURCES)
endif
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

# The front end elaborates every instance as a module of its own. With
# ERC_UNITS set, those position-free units are synthesized once each from
# unit.mk and left as black boxes in the block that holds them, and every
# module of that block is kept.
# ERC_KEEP_SIZE flattens modules below that many gate equivalents instead,
# for a periphery whose merge tree would otherwise map a thousand small
# modules one by one.
ifneq ($(ERC_UNITS),)
export SYNTH_BLACKBOXES        = $(ERC_UNITS)
export SYNTH_CANONICALIZE_TCL  = $(ERC_ROOT)/syn/blackbox.tcl
export SYNTH_MINIMUM_KEEP_SIZE = $(ERC_KEEP_SIZE)
endif
