# =============================================================================
# Makefile : lint, test, elab and sign-off targets
# =============================================================================

SHELL        := /bin/bash
BUILD        ?= build
VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys
PYTHON       ?= python3
JOBS         ?= $(shell nproc)

TRIG_F       := rtl/erc_trig.f
VFLAGS       := --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique
RUNFLAGS     := +verilator+rand+reset+2
LINT_WAIVERS := syn/lint_waivers.vlt

UNITS        := $(sort $(notdir $(wildcard dv/unit/*)))
FORMALS      := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))

.PHONY: all lint test elab unit top model formal coverage mutants synth pnr targets clean
.PHONY: $(addprefix unit-,$(UNITS)) $(addprefix formal-,$(FORMALS))

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(TRIG_F) --top-module erc_top
	$(SLANG) -q --top erc_top -f $(TRIG_F)

# -----------------------------------------------------------------------------
# Unit tests: dv/unit/<name>/files.f names the sources, tb_<name> is the top,
# and dv/unit/<name>/seeds holds one line of plusargs per run.
# -----------------------------------------------------------------------------
$(BUILD)/unit/%/sim: dv/unit/%/files.f $(wildcard rtl/*.sv) $(wildcard dv/unit/%/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(VFLAGS) -j $(JOBS) -Mdir $(@D) -o sim \
	  -f dv/unit/$*/files.f --top-module tb_$* > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

unit-%: $(BUILD)/unit/%/sim
	@set -e; n=0; while IFS= read -r args || [ -n "$$args" ]; do \
	  [ -z "$$args" ] && continue; n=$$((n+1)); \
	  echo "[unit-$*] run $$n: $$args"; \
	  $(BUILD)/unit/$*/sim $(RUNFLAGS) $$args > $(BUILD)/unit/$*/run$$n.log 2>&1 \
	    || { tail -40 $(BUILD)/unit/$*/run$$n.log; echo "FAIL unit-$* run $$n"; exit 1; }; \
	  grep -q "^PASS" $(BUILD)/unit/$*/run$$n.log \
	    || { tail -40 $(BUILD)/unit/$*/run$$n.log; echo "FAIL unit-$* run $$n: no PASS line"; exit 1; }; \
	done < dv/unit/$*/seeds; \
	[ $$n -gt 0 ] || { echo "FAIL unit-$*: no runs"; exit 1; }; \
	echo "PASS unit-$* ($$n runs)"

unit: $(addprefix unit-,$(UNITS))

test: unit

# -----------------------------------------------------------------------------
# Formal: one .sby file per proof in dv/formal
# -----------------------------------------------------------------------------
formal-%: dv/formal/%.sby
	@mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f -d ../../$(BUILD)/formal/$* $*.sby > ../../$(BUILD)/formal/$*.log 2>&1 \
	  || { tail -30 ../../$(BUILD)/formal/$*.log; echo "FAIL formal-$*"; exit 1; }
	@grep -q "DONE (PASS" $(BUILD)/formal/$*.log || { echo "FAIL formal-$*: no PASS"; exit 1; }
	@echo "PASS formal-$*"

formal: $(addprefix formal-,$(FORMALS))

clean:
	rm -rf $(BUILD)
