# =============================================================================
# pnr.mk : OpenROAD layout settings of one block, ASAP7
# =============================================================================

include $(ERC_ROOT)/syn/common.mk

export DESIGN_NAME        = $(PNR_BLOCK)
export DESIGN_NICKNAME    = $(PNR_BLOCK)
export SDC_FILE           = $(ERC_ROOT)/syn/pnr.sdc

# The block is laid out flat, so that the placer and the resizer see every
# path across its submodules.
export SYNTH_HIERARCHICAL = 0

# Hold repair works from estimated parasitics and aims 20 ps above zero,
# because the routed erc_trig lost 10.4 ps of hold slack to extraction at
# its macro data inputs, which the repair had left at +0.9 ps.
export HOLD_SLACK_MARGIN  = 20

# -----------------------------------------------------------------------------
# Blocks
# -----------------------------------------------------------------------------
# The trigger table sits in the periphery of the full chip, with the done
# sequence of all 200 double columns. PNR_SIZE picks the full size or the
# reduced one of 32 tags on 40 DCs, both with the three register files.
# ERC_PARAMS sets other sizes for the gate-level runs.
PNR_SIZE                 ?= reduced

ifeq ($(PNR_BLOCK),erc_trig)
ifeq ($(PNR_SIZE),reduced)
ERC_PARAMS               ?= N_DC 40 TAG_BITS 5
else ifeq ($(PNR_SIZE),full)
ERC_PARAMS               ?= N_DC 200 TAG_BITS 6
else
$(error PNR_SIZE must be reduced or full)
endif
export VERILOG_TOP_PARAMS = $(ERC_PARAMS)
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2
else ifeq ($(PNR_BLOCK),erc_core)
ERC_PARAMS               ?= STREAM 0
export VERILOG_TOP_PARAMS = $(ERC_PARAMS)
# At 50 % the pin access of the region banks left 19,101 router violations
# after the first iteration, most of them M2 end-of-line spacing, so the
# core is spread out. Its area stays far below the 400 x 400 um above it.
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.50

# The top is only synthesized here, at the size of its top-level test and
# with erc_core left as a black box (ERC_UNITS), for the gate-level runs.
else ifeq ($(PNR_BLOCK),erc_top)
ERC_PARAMS               ?= N_CCOL 2 N_CROW 2 TAG_BITS 6
export VERILOG_TOP_PARAMS = $(ERC_PARAMS)
export SDC_FILE           = $(ERC_ROOT)/syn/constraints.sdc
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
# The STREAM top is synthesized in the same way for its own gate-level run,
# at the size of the STREAM case it plays.
else ifeq ($(PNR_BLOCK),erc_stream_top)
ERC_FILE_LIST             = rtl/erc_stream.f
ERC_PARAMS               ?= N_CCOL 2 N_CROW 4
export VERILOG_TOP_PARAMS = $(ERC_PARAMS)
export SDC_FILE           = $(ERC_ROOT)/syn/constraints.sdc
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
else
$(error PNR_BLOCK must be erc_trig, erc_core, erc_top or erc_stream_top)
endif
