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
STREAM_F     := rtl/erc_stream.f
VFLAGS       := --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique
RUNFLAGS     := +verilator+rand+reset+2
LINT_WAIVERS := syn/lint_waivers.vlt

UNITS        := $(sort $(notdir $(wildcard dv/unit/*)))
FORMALS      := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))
TOP_CASES    := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.yaml))))
TOP_PARAMS   := -GN_CCOL=2 -GN_CROW=2 -GTAG_BITS=6

.PHONY: all ci lint test elab unit top tb-lanes formal mutants mutant-equiv synth targets clean
.PHONY: slice-short coverage
.PHONY: $(addprefix unit-,$(UNITS)) $(addprefix formal-,$(FORMALS)) $(addprefix top-,$(TOP_CASES))

all: lint test elab

ci: lint test elab formal mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(TRIG_F) --top-module erc_top
	$(SLANG) -q --top erc_top -f $(TRIG_F)
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(STREAM_F) --top-module erc_stream_top
	$(SLANG) -q --top erc_stream_top -f $(STREAM_F)
	@echo "PASS lint"

# -----------------------------------------------------------------------------
# Unit tests: dv/unit/<name>/files.f names the sources, tb_<name> is the top,
# and dv/unit/<name>/seeds holds one line of plusargs per run.
# -----------------------------------------------------------------------------
.SECONDEXPANSION:
$(BUILD)/unit/%/sim: dv/unit/%/files.f $(wildcard rtl/*.sv) $$(wildcard dv/unit/$$*/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(VFLAGS) -j $(JOBS) -Mdir $(@D) -o sim \
	  -f dv/unit/$*/files.f --top-module tb_$* > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(addprefix unit-,$(UNITS)): unit-%: $(BUILD)/unit/%/sim
	@set -e; n=0; while IFS= read -r args || [ -n "$$args" ]; do \
	  case "$$args" in ""|"#"*) continue ;; esac; n=$$((n+1)); \
	  echo "[unit-$*] run $$n: $$args"; \
	  $(BUILD)/unit/$*/sim $(RUNFLAGS) $$args > $(BUILD)/unit/$*/run$$n.log 2>&1 \
	    || { tail -40 $(BUILD)/unit/$*/run$$n.log; echo "FAIL unit-$* run $$n"; exit 1; }; \
	  grep -q "^PASS" $(BUILD)/unit/$*/run$$n.log \
	    || { tail -40 $(BUILD)/unit/$*/run$$n.log; echo "FAIL unit-$* run $$n: no PASS line"; exit 1; }; \
	done < dv/unit/$*/seeds; \
	[ $$n -gt 0 ] || { echo "FAIL unit-$*: no runs"; exit 1; }; \
	echo "PASS unit-$* ($$n runs)"

unit: $(addprefix unit-,$(UNITS))

# -----------------------------------------------------------------------------
# Top-level tests: the reference model writes stimulus and expected files for
# each case in dv/tests/cases, and tb_top plays and compares them.
# -----------------------------------------------------------------------------

$(BUILD)/top/sim: dv/tb/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv)
	@mkdir -p $(BUILD)/top
	$(VERILATOR) --binary $(VFLAGS) -j $(JOBS) --build-jobs $(JOBS) $(TOP_PARAMS) \
	  -f dv/tb/tb_top.f --top-module tb_top -Mdir $(BUILD)/top/obj -o ../sim \
	  > $(BUILD)/top/build.log 2>&1 || { tail -40 $(BUILD)/top/build.log; exit 1; }

$(addprefix top-,$(TOP_CASES)): top-%: $(BUILD)/top/sim
	@mkdir -p $(BUILD)/top/$*
	$(PYTHON) dv/model/gen.py --case dv/tests/cases/$*.yaml --out $(BUILD)/top/$* > $(BUILD)/top/$*/gen.log
	@$(BUILD)/top/sim $(RUNFLAGS) +stim=$(BUILD)/top/$*/stim.txt \
	  +exp_events=$(BUILD)/top/$*/events.txt +exp_ctrl=$(BUILD)/top/$*/ctrl.txt \
	  +out=$(BUILD)/top/$* > $(BUILD)/top/$*/run.log 2>&1 \
	  || { tail -20 $(BUILD)/top/$*/run.log; echo "FAIL top-$*"; exit 1; }
	@grep "^PASS top" $(BUILD)/top/$*/run.log || { tail -20 $(BUILD)/top/$*/run.log; echo "FAIL top-$*: no PASS line"; exit 1; }

# Lane receiver self-test: loopback through the testbench's own transmitter,
# then the reference model's lane words for the nominal case.
LANES_SRCS := dv/tb/tb_link_pkg.sv dv/tb/tb_event_pkg.sv dv/tb/tb_check_pkg.sv \
              dv/tb/tb_tx_pkg.sv dv/tb/tb_lanes.sv

$(BUILD)/tb_lanes/sim: $(LANES_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(VFLAGS) -j $(JOBS) -GN_CCOL=2 -GN_CROW=2 -Mdir $(@D) -o sim \
	  $(LANES_SRCS) --top-module tb_lanes > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

tb-lanes: $(BUILD)/tb_lanes/sim
	@for s in 1 2 3; do \
	  $(BUILD)/tb_lanes/sim $(RUNFLAGS) +seed=$$s > $(BUILD)/tb_lanes/run$$s.log 2>&1 \
	    && grep "^PASS lanes" $(BUILD)/tb_lanes/run$$s.log \
	    || { tail -20 $(BUILD)/tb_lanes/run$$s.log; echo "FAIL tb-lanes seed $$s"; exit 1; }; \
	done
	@mkdir -p $(BUILD)/tb_lanes/nominal
	$(PYTHON) dv/model/gen.py --case dv/tests/cases/nominal.yaml --out $(BUILD)/tb_lanes/nominal > /dev/null
	@$(BUILD)/tb_lanes/sim $(RUNFLAGS) +lanes=$(BUILD)/tb_lanes/nominal/lanes.txt \
	  +exp_events=$(BUILD)/tb_lanes/nominal/events.txt +exp_ctrl=$(BUILD)/tb_lanes/nominal/ctrl.txt \
	  > $(BUILD)/tb_lanes/model.log 2>&1 && grep "^PASS" $(BUILD)/tb_lanes/model.log \
	  || { tail -20 $(BUILD)/tb_lanes/model.log; echo "FAIL tb-lanes model lanes"; exit 1; }

top: $(addprefix top-,$(TOP_CASES)) tb-lanes

# -----------------------------------------------------------------------------
# STREAM top-level tests: gen_stream.py writes the files of each case in
# dv/tests/cases/stream, and tb_stream_top plays and checks them. One
# simulator is built per case geometry, named <N_CCOL>x<N_CROW>.
# -----------------------------------------------------------------------------
STREAM_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/stream/*.yaml))))
STREAM_LANES := dv/tb/tb_link_pkg.sv dv/tb/tb_event_pkg.sv dv/tb/tb_check_pkg.sv \
                dv/tb/tb_frame_pkg.sv dv/tb/tb_stream_lanes.sv
STREAM_FAULT := cluster_regions reset_bx
stream_geometry = $(shell sed -n 's/^geometry: *{n_ccol: *\([0-9]*\), *n_crow: *\([0-9]*\).*/\1x\2/p' \
                    dv/tests/cases/stream/$(1).yaml)
stream_params = -GN_CCOL=$(word 1,$(subst x, ,$(1))) -GN_CROW=$(word 2,$(subst x, ,$(1)))

.PHONY: stream stream-lanes stream-load $(addprefix stream-,$(STREAM_CASES))

$(BUILD)/stream/sim_%: dv/tb/tb_stream.f $(wildcard rtl/*.sv) $(wildcard rtl/*.f) $(wildcard dv/tb/*.sv)
	@mkdir -p $(BUILD)/stream
	$(VERILATOR) --binary $(VFLAGS) -j $(JOBS) --build-jobs $(JOBS) $(call stream_params,$*) \
	  -f dv/tb/tb_stream.f --top-module tb_stream_top -Mdir $(BUILD)/stream/obj_$* -o ../sim_$* \
	  > $(BUILD)/stream/build_$*.log 2>&1 || { tail -40 $(BUILD)/stream/build_$*.log; exit 1; }

$(addprefix stream-,$(STREAM_CASES)): stream-%: $(BUILD)/stream/sim_$$(call stream_geometry,$$*)
	@mkdir -p $(BUILD)/stream/$*
	$(PYTHON) dv/model/gen_stream.py --case dv/tests/cases/stream/$*.yaml --out $(BUILD)/stream/$* \
	  > $(BUILD)/stream/$*/gen.log 2>&1 || { cat $(BUILD)/stream/$*/gen.log; echo "FAIL stream-$*: model"; exit 1; }
	@$< $(RUNFLAGS) +stim=$(BUILD)/stream/$*/stim.txt +exp_frames=$(BUILD)/stream/$*/frames.txt \
	  +exp_hits=$(BUILD)/stream/$*/hits.txt +exp_ctrl=$(BUILD)/stream/$*/ctrl.txt \
	  +exp_errors=$(BUILD)/stream/$*/errors.txt +out=$(BUILD)/stream/$* +case=$* \
	  > $(BUILD)/stream/$*/run.log 2>&1 || { tail -20 $(BUILD)/stream/$*/run.log; echo "FAIL stream-$*"; exit 1; }
	@grep "^PASS stream" $(BUILD)/stream/$*/run.log || { tail -20 $(BUILD)/stream/$*/run.log; echo "FAIL stream-$*: no PASS line"; exit 1; }
	@grep -E "^(LOAD|LAG)" $(BUILD)/stream/$*/run.log

# Frame decoder self-test: the model's own lanes for every case, then copies
# with planted faults that must fail
$(BUILD)/stream_lanes/sim_%: $(STREAM_LANES)
	@mkdir -p $(BUILD)/stream_lanes
	$(VERILATOR) --binary $(VFLAGS) -j $(JOBS) $(call stream_params,$*) -Mdir $(BUILD)/stream_lanes/obj_$* \
	  -o ../sim_$* $(STREAM_LANES) --top-module tb_stream_lanes \
	  > $(BUILD)/stream_lanes/build_$*.log 2>&1 || { tail -40 $(BUILD)/stream_lanes/build_$*.log; exit 1; }

stream-lanes: $(sort $(foreach c,$(STREAM_CASES),$(BUILD)/stream_lanes/sim_$(call stream_geometry,$(c))))
	@set -e; for c in $(STREAM_CASES); do \
	  dir=$(BUILD)/stream_lanes/$$c; mkdir -p $$dir; \
	  sim=$(BUILD)/stream_lanes/sim_$$(sed -n 's/^geometry: *{n_ccol: *\([0-9]*\), *n_crow: *\([0-9]*\).*/\1x\2/p' dv/tests/cases/stream/$$c.yaml); \
	  faults=; case " $(STREAM_FAULT) " in *" $$c "*) faults=--faults ;; esac; \
	  $(PYTHON) dv/model/gen_stream.py --lanes $$faults --case dv/tests/cases/stream/$$c.yaml --out $$dir > $$dir/gen.log 2>&1 \
	    || { cat $$dir/gen.log; echo "FAIL stream-lanes $$c: model"; exit 1; }; \
	  args="+exp_frames=$$dir/frames.txt +exp_hits=$$dir/hits.txt +exp_ctrl=$$dir/ctrl.txt"; \
	  $$sim $(RUNFLAGS) +lanes=$$dir/lanes.txt $$args > $$dir/run.log 2>&1 && grep "^PASS" $$dir/run.log \
	    || { tail -5 $$dir/run.log; echo "FAIL stream-lanes $$c"; exit 1; }; \
	  if [ -n "$$faults" ]; then \
	    for f in bcid split order missing; do \
	      if $$sim $(RUNFLAGS) +lanes=$$dir/lanes_$$f.txt $$args > $$dir/fault_$$f.log 2>&1; then \
	        echo "FAIL stream-lanes $$c: planted fault $$f not found"; exit 1; fi; \
	      grep -q "^FAIL stream-lanes" $$dir/fault_$$f.log \
	        || { tail -5 $$dir/fault_$$f.log; echo "FAIL stream-lanes $$c: fault $$f ended without a FAIL line"; exit 1; }; \
	      echo "[stream-lanes] $$c fault $$f found: $$(grep -m1 '^FAIL' $$dir/fault_$$f.log)"; \
	    done; \
	  fi; \
	done
	@echo "PASS stream-lanes"

# Link load of the full chip at 80 MHz/cm2 on the reference model
stream-load:
	@$(PYTHON) dv/model/gen_stream.py --chip-load

stream: stream-load stream-lanes $(addprefix stream-,$(STREAM_CASES))

test: unit top stream
	@$(PYTHON) -m unittest discover -s dv/model -q

# -----------------------------------------------------------------------------
# Elaboration: each build whole through Yosys with read_slang
# -----------------------------------------------------------------------------
ELAB_PARAMS      := -G N_CCOL=1 -G N_CROW=2
ELAB_TOP_trig    := erc_top
ELAB_F_trig      := $(TRIG_F)
ELAB_EXTRA_trig  := -G TAG_BITS=6
ELAB_TOP_stream  := erc_stream_top
ELAB_F_stream    := $(STREAM_F)
ELAB_EXTRA_stream :=

.PHONY: elab-trig elab-stream

elab-trig elab-stream: elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang --ignore-assertions --top $(ELAB_TOP_$*) \
	  $(ELAB_PARAMS) $(ELAB_EXTRA_$*) -f $(ELAB_F_$*); \
	  hierarchy -check -top $(ELAB_TOP_$*); proc; flatten; opt_clean; \
	  check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr t:\$$dlatchsr; \
	  stat" > /dev/null || { tail -30 $(BUILD)/elab/$*.log; echo "FAIL elab-$*"; exit 1; }
	@grep -q "Found and reported 0 problems" $(BUILD)/elab/$*.log \
	  || { grep -i -B2 -A6 "warning\|problem" $(BUILD)/elab/$*.log | head -60; echo "FAIL elab-$*"; exit 1; }
	@echo "PASS elab-$*"

elab: elab-trig elab-stream

# -----------------------------------------------------------------------------
# Formal: one .sby file per proof in dv/formal
# -----------------------------------------------------------------------------
$(addprefix formal-,$(FORMALS)): formal-%: dv/formal/%.sby
	@mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f -d ../../$(BUILD)/formal/$* $*.sby > ../../$(BUILD)/formal/$*.log 2>&1 \
	  || { tail -30 ../../$(BUILD)/formal/$*.log; echo "FAIL formal-$*"; exit 1; }
	@grep -q "DONE (PASS" $(BUILD)/formal/$*.log || { echo "FAIL formal-$*: no PASS"; exit 1; }
	@echo "PASS formal-$*"

formal: $(addprefix formal-,$(FORMALS))

# -----------------------------------------------------------------------------
# Targets on the RTL: 48-column slice, 3 GHz/cm2, 1 MHz triggers, window 1
# -----------------------------------------------------------------------------
# Modules are not inlined, because the flattened slice does not fit in memory.
SLICE_PARAMS    := -GN_CCOL=6 -GN_CROW=48 -GTAG_BITS=6
SLICE_THREADS   ?= 2
SLICE_CROSSINGS ?= 50000
SLICE_SHORT     ?= 2000
SLICE_SEED      ?= 1
# SLICE_RECORD=1 writes the events without the testbench's own comparison,
# so that the figures come out even where an event does not match
SLICE_RECORD    ?=

$(BUILD)/slice/sim: dv/tb/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv)
	@mkdir -p $(BUILD)/slice
	$(VERILATOR) --binary $(VFLAGS) -fno-inline --threads $(SLICE_THREADS) -j $(JOBS) \
	  --build-jobs $(JOBS) $(SLICE_PARAMS) -f dv/tb/tb_top.f --top-module tb_top \
	  -Mdir $(BUILD)/slice/obj -o ../sim > $(BUILD)/slice/build.log 2>&1 \
	  || { tail -40 $(BUILD)/slice/build.log; exit 1; }

# $(1) folder, $(2) crossings with hits
define slice_run
	@mkdir -p $(1)
	$(PYTHON) dv/model/targets.py generate --crossings $(2) --seed $(SLICE_SEED) --out $(1) \
	  > $(1)/gen.log 2>&1 || { cat $(1)/gen.log; exit 1; }
	@start=$$(date +%s); $(BUILD)/slice/sim $(RUNFLAGS) $(if $(SLICE_RECORD),+record_events) \
	  +stim=$(1)/stim.txt +exp_events=$(1)/events.txt +exp_ctrl=$(1)/ctrl.txt +out=$(1) \
	  +case=slice_$(2) > $(1)/run.log 2>&1; echo "simulation wall time $$(( $$(date +%s) - start )) s"
	$(PYTHON) dv/model/targets.py check --out $(1) --cmd-logs '$(BUILD)/unit/cmd/run*.log'
endef

slice-short: $(BUILD)/slice/sim unit-cmd
	$(call slice_run,$(BUILD)/slice/short,$(SLICE_SHORT))

targets: $(BUILD)/slice/sim unit-cmd
	$(PYTHON) dv/model/targets.py model
	$(call slice_run,$(BUILD)/slice/full,$(SLICE_CROSSINGS))

# -----------------------------------------------------------------------------
# Coverage: line, branch and cover points over the unit and top-level tests
# -----------------------------------------------------------------------------
COV_DIR   := $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-user

$(COV_DIR)/unit/%/sim: dv/unit/%/files.f $(wildcard rtl/*.sv) $$(wildcard dv/unit/$$*/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(VFLAGS) $(COV_FLAGS) -j $(JOBS) -Mdir $(@D) -o sim \
	  -f dv/unit/$*/files.f --top-module tb_$* > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(COV_DIR)/top/sim: dv/tb/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(VFLAGS) $(COV_FLAGS) -j $(JOBS) --build-jobs $(JOBS) $(TOP_PARAMS) \
	  -f dv/tb/tb_top.f --top-module tb_top -Mdir $(@D)/obj -o ../sim \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# A build or run that fails is listed, and the report fails with the list
coverage:
	@rm -rf $(COV_DIR)/data; mkdir -p $(COV_DIR)/data; : > $(COV_DIR)/failed.txt
	@for u in $(UNITS); do n=0; \
	  $(MAKE) --no-print-directory $(COV_DIR)/unit/$$u/sim > /dev/null \
	    || { echo "unit-$$u build" >> $(COV_DIR)/failed.txt; continue; }; \
	  while IFS= read -r args || [ -n "$$args" ]; do \
	    case "$$args" in ""|"#"*) continue ;; esac; n=$$((n+1)); \
	    $(COV_DIR)/unit/$$u/sim $(RUNFLAGS) $$args +verilator+coverage+file+$(COV_DIR)/data/unit_$${u}_$$n.dat \
	      > $(COV_DIR)/unit/$$u/run$$n.log 2>&1 && grep -q "^PASS" $(COV_DIR)/unit/$$u/run$$n.log \
	      || echo "unit-$$u run $$n" >> $(COV_DIR)/failed.txt; \
	  done < dv/unit/$$u/seeds; \
	done
	@$(MAKE) --no-print-directory $(COV_DIR)/top/sim > /dev/null || echo "top build" >> $(COV_DIR)/failed.txt
	@for c in $(TOP_CASES); do mkdir -p $(COV_DIR)/top/$$c; grep -q "^top build" $(COV_DIR)/failed.txt && break; \
	  $(PYTHON) dv/model/gen.py --case dv/tests/cases/$$c.yaml --out $(COV_DIR)/top/$$c > $(COV_DIR)/top/$$c/gen.log 2>&1 \
	    || { echo "top-$$c generation" >> $(COV_DIR)/failed.txt; continue; }; \
	  $(COV_DIR)/top/sim $(RUNFLAGS) +stim=$(COV_DIR)/top/$$c/stim.txt +exp_events=$(COV_DIR)/top/$$c/events.txt \
	    +exp_ctrl=$(COV_DIR)/top/$$c/ctrl.txt +out=$(COV_DIR)/top/$$c \
	    +verilator+coverage+file+$(COV_DIR)/data/top_$$c.dat > $(COV_DIR)/top/$$c/run.log 2>&1 \
	    && grep -q "^PASS top" $(COV_DIR)/top/$$c/run.log || echo "top-$$c" >> $(COV_DIR)/failed.txt; \
	done
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	$(PYTHON) scripts/coverage_report.py --data $(COV_DIR)/merged.dat --failed $(COV_DIR)/failed.txt \
	  --out $(COV_DIR)/report.txt

# -----------------------------------------------------------------------------
# Mutants: the table in dv/mutants is drawn once by scripts/mutants_draw.sh
# -----------------------------------------------------------------------------
# Survivors listed in dv/mutants/equivalent.tsv carry a proof run here
mutant-equiv:
	@mkdir -p $(BUILD)/mutants
	cd dv/mutants && sby -f --prefix ../../$(BUILD)/mutants/M23_equiv M23_equiv.sby \
	  > ../../$(BUILD)/mutants/M23_equiv.log 2>&1 \
	  || { tail -30 ../../$(BUILD)/mutants/M23_equiv.log; echo "FAIL mutant-equiv"; exit 1; }
	@grep -q "DONE (PASS" $(BUILD)/mutants/M23_equiv.log || { echo "FAIL mutant-equiv: no PASS"; exit 1; }
	@echo "PASS mutant-equiv M23"
	cd dv/mutants && sby -f --prefix ../../$(BUILD)/mutants/M40_M42_equiv M40_M42_equiv.sby \
	  > ../../$(BUILD)/mutants/M40_M42_equiv.log 2>&1 \
	  || { tail -30 ../../$(BUILD)/mutants/M40_M42_equiv.log; echo "FAIL mutant-equiv"; exit 1; }
	@grep -q "DONE (PASS" $(BUILD)/mutants/M40_M42_equiv.log || { echo "FAIL mutant-equiv: no PASS"; exit 1; }
	@echo "PASS mutant-equiv M40 M42"

mutants: mutant-equiv
	@mkdir -p $(BUILD)
	MUTANT_JOBS=$(JOBS) scripts/mutants_run.sh $(BUILD)/mutants > $(BUILD)/mutants.log 2>&1; \
	  rc=$$?; tail -40 $(BUILD)/mutants.log; \
	  [ $$rc -eq 0 ] && echo "PASS mutants" || { echo "FAIL mutants"; exit 1; }

# -----------------------------------------------------------------------------
# Synthesis on ASAP7 with the hierarchy kept
# -----------------------------------------------------------------------------
SYNTH_CCOL  ?= 1
SYNTH_CROW  ?= 48
SYNTH_UNITS := erc_core erc_core_bus erc_eoc
SYNTH_SIZE  := $(SYNTH_CCOL)x$(SYNTH_CROW)
SYNTH_DIR   := $(CURDIR)/$(BUILD)/synth_$(SYNTH_SIZE)
SYNTH_UNIT  := $(CURDIR)/$(BUILD)/synth_unit
SYNTH_TOP_NETLISTS := $(SYNTH_DIR)/results/asap7/erc_top_$(SYNTH_SIZE)/base/1_2_yosys.v \
  $(foreach unit,$(filter-out erc_core,$(SYNTH_UNITS)),$(SYNTH_UNIT)/$(unit)/results/asap7/$(unit)/base/1_2_yosys.v)
ORFS_TOP    := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk ERC_ROOT=$(CURDIR)
ORFS_UNIT   := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/unit.mk ERC_ROOT=$(CURDIR)

# $(1) folder, $(2) unit, $(3) its parameters, $(4) source list
synth_unit = mkdir -p $(1)/$(2) && TMPDIR=/tmp $(ORFS_UNIT) WORK_HOME=$(1)/$(2) ERC_UNIT=$(2) \
  ERC_UNIT_PARAMS="$(3)" ERC_FILE_LIST=$(4) $(1)/$(2)/results/asap7/$(2)/base/1_2_yosys.v \
  > $(1)/$(2)/synth.log 2>&1

# Both corners through syn/report.tcl: $(1) folder, $(2) top, $(3) netlists,
# $(4) constraints, $(5) clock crossings expected in the report
define synth_timing
	@for corner in WC BC; do \
	  out=$(1)/timing_$(2)_$$corner.txt; \
	  libs=$$($(ORFS_TOP) print-$${corner}_LIB_FILES | sed 's/^[^:]*: *//'); \
	  ERC_TOP=$(2) ERC_LIBS="$$libs" ERC_NETLIST="$(3)" ERC_SDC=$(4) ERC_CORNER=$$corner \
	    sta -exit -no_init syn/report.tcl > $$out 2>&1 \
	    || { tail -20 $$out; echo "FAIL timing of $(2) at $$corner"; exit 1; }; \
	  grep "^==" $$out; \
	  grep -q "^== done" $$out || { tail -20 $$out; echo "FAIL timing of $(2) at $$corner: report cut short"; exit 1; }; \
	  [ $$(grep -c "^== crossing" $$out) -eq $(5) ] \
	    || { echo "FAIL timing of $(2) at $$corner: not $(5) crossing reports"; exit 1; }; \
	done
endef

# The matrix units without position are synthesized once each, side by side
# with the top that holds them as black boxes. Only netlists are made, because
# the flow's database step cannot link the black boxes. Timing of the whole
# column needs more memory than this machine spares, so the core is timed
# alone and stays a black box in the timing of the top.
synth:
	@mkdir -p $(SYNTH_DIR)
	@pids=""; for unit in $(SYNTH_UNITS); do \
	  ($(call synth_unit,$(SYNTH_UNIT),$$unit,,$(TRIG_F))) & pids="$$pids $$!"; done; \
	TMPDIR=/tmp $(ORFS_TOP) WORK_HOME=$(SYNTH_DIR) ERC_UNITS="$(SYNTH_UNITS)" ERC_N_CCOL=$(SYNTH_CCOL) \
	  ERC_N_CROW=$(SYNTH_CROW) ERC_SIZE=$(SYNTH_SIZE) $(SYNTH_DIR)/results/asap7/erc_top_$(SYNTH_SIZE)/base/1_2_yosys.v \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -30 $(SYNTH_DIR)/synth.log; echo "FAIL synth: top"; exit 1; }; \
	for pid in $$pids; do wait $$pid || { echo "FAIL synth: a unit, see $(SYNTH_UNIT)"; exit 1; }; done
	@$(PYTHON) syn/cells.py --top erc_top $(SYNTH_DIR)/reports/asap7/erc_top_$(SYNTH_SIZE)/base/synth_stat.txt \
	  $(foreach unit,$(SYNTH_UNITS),$(SYNTH_UNIT)/$(unit)/reports/asap7/$(unit)/base/synth_stat.txt) \
	  > $(SYNTH_DIR)/cells.txt || { echo "FAIL synth: cell report"; exit 1; }; cat $(SYNTH_DIR)/cells.txt
	$(call synth_timing,$(SYNTH_DIR),erc_core,$(SYNTH_UNIT)/erc_core/results/asap7/erc_core/base/1_2_yosys.v,syn/erc_core.sdc,0)
	$(call synth_timing,$(SYNTH_DIR),erc_top,$(SYNTH_TOP_NETLISTS),syn/constraints.sdc,2)

# -----------------------------------------------------------------------------
# Periphery of one build at full width, the matrix a black box
# -----------------------------------------------------------------------------
# Nothing outside the matrix depends on the core rows, which only widen the
# pixel ports of the black box, so two rows stand in for the full 48 to keep
# the front end small.
BUILD_KIND        ?= trig
PERIPH_CCOL       := 50
PERIPH_CROW       := 2
PERIPH_TOP_trig   := erc_top
PERIPH_TOP_stream := erc_stream_top
PERIPH_F_trig     := $(TRIG_F)
PERIPH_F_stream   := $(STREAM_F)
PERIPH_ARGS_trig  := TAG_BITS 6
PERIPH_ARGS_stream :=
PERIPH_EOC_trig   := STREAM 0
PERIPH_EOC_stream := STREAM 1
PERIPH_KEEP_SIZE  := 20000
PERIPH_TOP        := $(PERIPH_TOP_$(BUILD_KIND))
PERIPH_DIR        := $(CURDIR)/$(BUILD)/synth_periph_$(BUILD_KIND)
PERIPH_NETLIST    := $(PERIPH_DIR)/results/asap7/$(PERIPH_TOP)_periph/base/1_2_yosys.v

.PHONY: synth-periph synth-chip

# The end-of-column buffer is synthesized once, as in make synth
synth-periph:
	@[ -n "$(PERIPH_TOP)" ] || { echo "FAIL synth-periph: BUILD_KIND is trig or stream"; exit 1; }
	@mkdir -p $(PERIPH_DIR)
	@($(call synth_unit,$(PERIPH_DIR),erc_eoc,$(PERIPH_EOC_$(BUILD_KIND)),$(PERIPH_F_$(BUILD_KIND)))) & pid=$$!; \
	TMPDIR=/tmp $(ORFS_TOP) WORK_HOME=$(PERIPH_DIR) ERC_TOP=$(PERIPH_TOP) ERC_TOP_PARAMS="$(PERIPH_ARGS_$(BUILD_KIND))" \
	  ERC_FILE_LIST=$(PERIPH_F_$(BUILD_KIND)) ERC_UNITS="erc_matrix erc_eoc" ERC_N_CCOL=$(PERIPH_CCOL) \
	  ERC_N_CROW=$(PERIPH_CROW) ERC_KEEP_SIZE=$(PERIPH_KEEP_SIZE) ERC_SIZE=periph $(PERIPH_NETLIST) \
	  > $(PERIPH_DIR)/synth.log 2>&1 || { tail -30 $(PERIPH_DIR)/synth.log; echo "FAIL synth-periph: top"; exit 1; }; \
	wait $$pid || { tail -30 $(PERIPH_DIR)/erc_eoc/synth.log; echo "FAIL synth-periph: erc_eoc"; exit 1; }
	@$(PYTHON) syn/cells.py --top $(PERIPH_TOP) --open erc_matrix \
	  $(PERIPH_DIR)/reports/asap7/$(PERIPH_TOP)_periph/base/synth_stat.txt \
	  $(PERIPH_DIR)/erc_eoc/reports/asap7/erc_eoc/base/synth_stat.txt \
	  > $(PERIPH_DIR)/cells.txt || { echo "FAIL synth-periph: cell report"; exit 1; }; cat $(PERIPH_DIR)/cells.txt
	$(call synth_timing,$(PERIPH_DIR),$(PERIPH_TOP),$(PERIPH_DIR)/erc_eoc/results/asap7/erc_eoc/base/1_2_yosys.v \
	  $(PERIPH_NETLIST),syn/constraints.sdc,2)

# Full TRIG chip from the hierarchy: the matrix of one core column times the
# columns, and the periphery at full width. The column is a TRIG column, so
# no STREAM chip is given.
synth-chip:
	$(PYTHON) syn/cells.py --chip $(PERIPH_CCOL) $(SYNTH_DIR)/cells.txt $(BUILD)/synth_periph_trig/cells.txt

clean:
	rm -rf $(BUILD)
