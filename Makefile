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

# Cases that fail on the design and stay in the suite as known issues. Each
# prints XFAIL and does not fail the target, and one that passes prints XPASS.
# The log tail of a failed case is indented, because the CI script counts
# every line that starts with FAIL.
KNOWN_FAIL   :=

known_fail = case " $(KNOWN_FAIL) " in *" $(1) "*) echo "XFAIL $(1) (known issue)" ;; \
               *) echo "FAIL $(1)"; exit 1 ;; esac
known_pass = case " $(KNOWN_FAIL) " in *" $(1) "*) echo "XPASS $(1) (listed as a known issue)" ;; esac
top_args   = +stim=$(1)/stim.txt +exp_events=$(1)/events.txt +exp_ctrl=$(1)/ctrl.txt +out=$(1)
stream_args = +stim=$(1)/stim.txt +exp_frames=$(1)/frames.txt +exp_hits=$(1)/hits.txt \
              +exp_ctrl=$(1)/ctrl.txt +exp_errors=$(1)/errors.txt +out=$(1) +case=$(2)

.PHONY: all ci lint test elab unit unit-rst_stretch-x start-states top tb-lanes formal mutants mutant-equiv mutant-rows synth targets clean
.PHONY: slice-short targets-figures slice-rate-model stream-slice-figures coverage
.PHONY: $(addprefix unit-,$(UNITS)) $(addprefix formal-,$(FORMALS)) $(addprefix top-,$(TOP_CASES))

all: lint test elab

ci: lint test elab formal mutants coverage

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# slang reads both tops again with end-of-column groups of 3, because a
# group count that leaves a partial group out of the reset tree indexes past
# the end of a vector, which Verilator accepts and slang rejects. Both tools
# read the builds without fine time as well.
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(TRIG_F) --top-module erc_top
	$(SLANG) -q --top erc_top -f $(TRIG_F)
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(STREAM_F) --top-module erc_stream_top
	$(SLANG) -q --top erc_stream_top -f $(STREAM_F)
	$(SLANG) -q --top erc_top -G EOC_GROUP=3 -f $(TRIG_F)
	$(SLANG) -q --top erc_stream_top -G EOC_GROUP=3 -f $(STREAM_F)
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -GFT_BITS=0 -f $(TRIG_F) --top-module erc_top
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -GFT_BITS=0 -f $(STREAM_F) --top-module erc_stream_top
	$(SLANG) -q --top erc_top -G FT_BITS=0 -f $(TRIG_F)
	$(SLANG) -q --top erc_stream_top -G FT_BITS=0 -f $(STREAM_F)
	@echo "PASS lint"

# Each Verilator build leaves two precompiled headers of about 80 MB, which
# are dropped once the simulator is linked to keep the disk use of CI low.
drop_pch = find $(1) -name '*.gch' -delete

# $(1) object folder, $(2) simulator relative to it, $(3) build log,
# $(4) top module, $(5) sources, $(6) flags
define verilate
	@mkdir -p $(patsubst %/,%,$(dir $(3)))
	$(VERILATOR) --binary $(VFLAGS) $(6) -Mdir $(1) -o $(2) $(5) --top-module $(4) \
	  > $(3) 2>&1 || { tail -40 $(3); exit 1; }
	@$(call drop_pch,$(1))
endef

# -----------------------------------------------------------------------------
# Unit tests: dv/unit/<name>/files.f names the sources, tb_<name> is the top,
# and dv/unit/<name>/seeds holds one line of plusargs per run.
# -----------------------------------------------------------------------------
.SECONDEXPANSION:

# $(1) folder, $(2) unit, $(3) further flags
unit_build = $(call verilate,$(1),sim,$(1)/build.log,tb_$(2),-f dv/unit/$(2)/files.f,$(3) -j $(JOBS))

$(BUILD)/unit/%/sim: dv/unit/%/files.f $(wildcard rtl/*.sv) $$(wildcard dv/unit/$$*/*.sv) \
  $$(shell grep -v '^//' dv/unit/$$*/files.f)
	$(call unit_build,$(@D),$*)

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

# The reset stretch has no reset flops, so it alone is also started from
# unknown flops, in Icarus, which keeps X where Verilator has two states.
# The assertion section is left out, because Icarus lacks its repetition.
unit-rst_stretch-x: rtl/erc_sync.sv rtl/erc_rst_sync.sv rtl/erc_rst_stretch.sv \
                    dv/unit/rst_stretch/tb_rst_stretch_x.sv
	@mkdir -p $(BUILD)/unit/rst_stretch_x
	@iverilog -g2012 -DSYNTHESIS -s tb_rst_stretch_x -o $(BUILD)/unit/rst_stretch_x/sim.vvp $^ \
	  || { echo "FAIL unit-rst_stretch-x: build"; exit 1; }
	@vvp -n $(BUILD)/unit/rst_stretch_x/sim.vvp > $(BUILD)/unit/rst_stretch_x/run.log 2>&1; \
	  grep "^PASS tb_rst_stretch_x" $(BUILD)/unit/rst_stretch_x/run.log \
	  || { grep "^FAIL" $(BUILD)/unit/rst_stretch_x/run.log | head -5; echo "FAIL unit-rst_stretch-x"; exit 1; }

# -----------------------------------------------------------------------------
# Top-level tests: the reference model writes stimulus and expected files for
# each case in dv/tests/cases, and tb_top plays and compares them.
# -----------------------------------------------------------------------------

# A case whose file holds "build: {eoc_group: N}" runs on a testbench built
# with end-of-column groups of N buffers, named sim_gN, one whose geometry
# holds "ft_bits: N" on one built with FT_BITS = N, named sim_ftN, and every
# other case on sim with the defaults of 8 and 3.
CASE_GROUP := sed -n 's/^build: *{eoc_group: *\([0-9]*\)}.*/\1/p'
CASE_FT    := sed -n 's/^geometry: *{.*ft_bits: *\([0-9]*\).*}.*/\1/p'
top_sim    = sim$(addprefix _g,$(shell $(CASE_GROUP) dv/tests/cases/$(1).yaml))$(addprefix \
             _ft,$(shell $(CASE_FT) dv/tests/cases/$(1).yaml))

# Each case of $(1) as case:simulator, the simulator named by function $(2),
# and the simulators of such pairs
case_pairs = $(foreach c,$(1),$(c):$(call $(2),$(c)))
pair_sims  = $(sort $(foreach pair,$(1),$(lastword $(subst :, ,$(pair)))))
TOP_PAIRS  = $(call case_pairs,$(TOP_CASES),top_sim)

# $(1) folder, $(2) simulator name, $(3) parameters, $(4) further flags
top_build = $(call verilate,$(1)/obj$(patsubst sim%,%,$(2)),../$(2),$(1)/build$(patsubst sim%,%,$(2)).log, \
  tb_top,-f dv/tb/tb_top.f,$(4) -j $(JOBS) --build-jobs $(JOBS) $(TOP_PARAMS) $(3))

$(BUILD)/top/sim: dv/tb/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv)
	$(call top_build,$(@D),sim)

$(BUILD)/top/sim_g%: dv/tb/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv)
	$(call top_build,$(@D),sim_g$*,-GEOC_GROUP=$*)

$(BUILD)/top/sim_ft%: dv/tb/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv)
	$(call top_build,$(@D),sim_ft$*,-GFT_BITS=$*)

$(addprefix top-,$(TOP_CASES)): top-%: $(BUILD)/top/$$(call top_sim,$$*)
	@mkdir -p $(BUILD)/top/$*
	$(PYTHON) dv/model/gen.py --case dv/tests/cases/$*.yaml --out $(BUILD)/top/$* > $(BUILD)/top/$*/gen.log
	@if $< $(RUNFLAGS) $(call top_args,$(BUILD)/top/$*) > $(BUILD)/top/$*/run.log 2>&1 \
	  && grep "^PASS top" $(BUILD)/top/$*/run.log; then $(call known_pass,top-$*); \
	else tail -20 $(BUILD)/top/$*/run.log | sed 's/^/  /'; $(call known_fail,top-$*); fi

# Lane receiver self-test: loopback through the testbench's own transmitter,
# then the reference model's lane words for the nominal case.
LANES_SRCS := dv/tb/tb_link_pkg.sv dv/tb/tb_event_pkg.sv dv/tb/tb_check_pkg.sv \
              dv/tb/tb_tx_pkg.sv dv/tb/tb_lanes.sv

$(BUILD)/tb_lanes/sim: $(LANES_SRCS)
	$(call verilate,$(@D),sim,$(@D)/build.log,tb_lanes,$(LANES_SRCS),-j $(JOBS) -GN_CCOL=2 -GN_CROW=2)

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
# Start states: one case of each build again from other random power-up
# states of every flop, each in its own copy of the case folder
# -----------------------------------------------------------------------------
START_SEEDS ?= 1 2 3 4 5 6 7 8

# $(1) build, $(2) case, $(3) simulator, $(4) arguments of a folder, $(5) PASS line
define start_states
	@fails=0; for seed in $(START_SEEDS); do \
	  dir=$(BUILD)/start/$(2)_$$seed; rm -rf $$dir; mkdir -p $$dir; \
	  cp $(BUILD)/$(1)/$(2)/*.txt $$dir/; rm -f $$dir/got_*.txt; \
	  if $(3) +verilator+rand+reset+2 +verilator+seed+$$seed $(call $(4),$$dir,$(2)) > $$dir/run.log 2>&1 \
	    && grep -q "^$(5)" $$dir/run.log; then :; \
	  else echo "  $(2), start seed $$seed:"; tail -5 $$dir/run.log | sed 's/^/    /'; fails=$$((fails+1)); fi; \
	done; \
	if [ $$fails -eq 0 ]; then echo "PASS start-states $(2) (start seeds $(START_SEEDS))"; \
	else echo "FAIL start-states $(2): $$fails start seeds"; exit 1; fi
endef

start-states: top-nominal stream-late64
	$(call start_states,top,nominal,$(BUILD)/top/$(call top_sim,nominal),top_args,PASS top)
	$(call start_states,stream,late64,$(BUILD)/stream/$(call stream_sim,late64),stream_args,PASS stream)

# -----------------------------------------------------------------------------
# STREAM top-level tests: gen_stream.py writes the files of each case in
# dv/tests/cases/stream, and tb_stream_top plays and checks them. One
# simulator is built per case geometry, named sim_<N_CCOL>x<N_CROW>, with
# _gN for a case with "build: {eoc_group: N}" and _fB for a geometry with
# "ft_bits: B".
# -----------------------------------------------------------------------------
STREAM_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/stream/*.yaml))))
STREAM_LANES := dv/tb/tb_link_pkg.sv dv/tb/tb_event_pkg.sv dv/tb/tb_check_pkg.sv \
                dv/tb/tb_frame_pkg.sv dv/tb/tb_stream_lanes.sv
STREAM_FAULT := cluster_regions reset_bx ft_rate ft_storm
stream_geometry = $(shell sed -n 's/^geometry: *{n_ccol: *\([0-9]*\), *n_crow: *\([0-9]*\).*/\1x\2/p' \
                    dv/tests/cases/stream/$(1).yaml)
stream_ft       = $(shell sed -n 's/^geometry:.*ft_bits: *\([0-9]*\).*/\1/p' dv/tests/cases/stream/$(1).yaml)
stream_sim      = sim_$(call stream_geometry,$(1))$(addprefix _g,$(shell $(CASE_GROUP) dv/tests/cases/stream/$(1).yaml))$(addprefix _f,$(call stream_ft,$(1)))
STREAM_PAIRS    = $(call case_pairs,$(STREAM_CASES),stream_sim)

# $(1) is <N_CCOL>x<N_CROW>, with _gN for a group size other than 8 and _fB
# for a fine-time width other than 3
stream_param  = $(if $(filter g%,$(1)),-GEOC_GROUP=$(patsubst g%,%,$(1)), \
                  $(if $(filter f%,$(1)),-GFT_BITS=$(patsubst f%,%,$(1)), \
                    -GN_CCOL=$(word 1,$(subst x, ,$(1))) -GN_CROW=$(word 2,$(subst x, ,$(1)))))
stream_params = $(foreach part,$(subst _, ,$(1)),$(call stream_param,$(part)))

# $(1) folder, $(2) <N_CCOL>x<N_CROW> as above, $(3) further flags
stream_build = $(call verilate,$(1)/obj_$(2),../sim_$(2),$(1)/build_$(2).log,tb_stream_top,-f dv/tb/tb_stream.f, \
  $(3) -j $(JOBS) --build-jobs $(JOBS) $(call stream_params,$(2)))

.PHONY: stream stream-lanes stream-load stream-ft-rates $(addprefix stream-,$(STREAM_CASES))

$(BUILD)/stream/sim_%: dv/tb/tb_stream.f $(wildcard rtl/*.sv) $(wildcard rtl/*.f) $(wildcard dv/tb/*.sv)
	$(call stream_build,$(@D),$*)

$(addprefix stream-,$(STREAM_CASES)): stream-%: $(BUILD)/stream/$$(call stream_sim,$$*)
	@mkdir -p $(BUILD)/stream/$*
	$(PYTHON) dv/model/gen_stream.py --case dv/tests/cases/stream/$*.yaml --out $(BUILD)/stream/$* \
	  > $(BUILD)/stream/$*/gen.log 2>&1 || { cat $(BUILD)/stream/$*/gen.log; echo "FAIL stream-$*: model"; exit 1; }
	@if $< $(RUNFLAGS) $(call stream_args,$(BUILD)/stream/$*,$*) > $(BUILD)/stream/$*/run.log 2>&1 \
	  && grep "^PASS stream" $(BUILD)/stream/$*/run.log; then \
	  grep -E "^(LOAD|LAG|FT)" $(BUILD)/stream/$*/run.log; $(call known_pass,stream-$*); \
	else tail -20 $(BUILD)/stream/$*/run.log | sed 's/^/  /'; $(call known_fail,stream-$*); fi

# Frame decoder self-test: the model's own lanes for every case, then copies
# with planted faults that must fail
$(BUILD)/stream_lanes/sim_%: $(STREAM_LANES)
	$(call verilate,$(@D)/obj_$*,../sim_$*,$(@D)/build_$*.log,tb_stream_lanes,$(STREAM_LANES), \
	  -j $(JOBS) $(call stream_params,$*))

STREAM_LANES_PAIRS = $(call case_pairs,$(STREAM_CASES),stream_geometry)

stream-lanes: $(addprefix $(BUILD)/stream_lanes/sim_,$(call pair_sims,$(STREAM_LANES_PAIRS)))
	@set -e; for pair in $(STREAM_LANES_PAIRS); do c=$${pair%%:*}; \
	  dir=$(BUILD)/stream_lanes/$$c; mkdir -p $$dir; \
	  sim=$(BUILD)/stream_lanes/sim_$${pair#*:}; \
	  faults=; case " $(STREAM_FAULT) " in *" $$c "*) faults=--faults ;; esac; \
	  rm -f $$dir/lanes_*.txt; \
	  $(PYTHON) dv/model/gen_stream.py --lanes $$faults --case dv/tests/cases/stream/$$c.yaml --out $$dir > $$dir/gen.log 2>&1 \
	    || { cat $$dir/gen.log; echo "FAIL stream-lanes $$c: model"; exit 1; }; \
	  args="+exp_frames=$$dir/frames.txt +exp_hits=$$dir/hits.txt +exp_ctrl=$$dir/ctrl.txt"; \
	  $$sim $(RUNFLAGS) +lanes=$$dir/lanes.txt $$args > $$dir/run.log 2>&1 && grep "^PASS" $$dir/run.log \
	    || { tail -5 $$dir/run.log; echo "FAIL stream-lanes $$c"; exit 1; }; \
	  if [ -n "$$faults" ]; then \
	    planted=$$(cd $$dir && ls lanes_*.txt 2>/dev/null | sed 's/^lanes_//; s/\.txt$$//'); \
	    [ -n "$$planted" ] || { echo "FAIL stream-lanes $$c: no lane file with a planted fault"; exit 1; }; \
	    for f in $$planted; do \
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

# Full-chip link load with fine time on every hit, and the highest rates whose
# load stays within the 85 % budget and within the link
stream-ft-rates:
	@$(PYTHON) dv/model/gen_stream.py --ft-rates --ft-bits 3

stream: stream-load stream-lanes $(addprefix stream-,$(STREAM_CASES))

test: unit unit-rst_stretch-x top stream start-states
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
# Each task prints PROVED, BOUNDED with its depth, or FAIL. An undecided or
# timed-out task is a failure. The whole target prints a summary table.
FORMAL_TIMEOUT ?= 3600

$(addprefix formal-,$(FORMALS)): formal-%: dv/formal/%.sby
	@$(PYTHON) scripts/formal_report.py run $< --build $(BUILD)/formal --timeout $(FORMAL_TIMEOUT)

# A task of FORMAL_KNOWN_FAIL has never been decided. make formal lists it as
# XFAIL without running it, because it would spend FORMAL_TIMEOUT of the CI
# budget to fail again, and make formal-<task> still runs it.
FORMAL_KNOWN_FAIL :=

# The whole-core hit proof is left out of make formal, because region_contract
# and core_split prove its property by parts. make formal-core_hits runs it.
FORMAL_OUTSIDE    := core_hits
FORMAL_CI         := $(filter-out $(FORMAL_KNOWN_FAIL) $(FORMAL_OUTSIDE),$(FORMALS))

formal:
	@rm -f $(BUILD)/formal/*.result
	@$(MAKE) --no-print-directory -k $(addprefix formal-,$(FORMAL_CI)); \
	  status=0; $(PYTHON) scripts/formal_report.py summary $(FORMAL_CI) --build $(BUILD)/formal || status=1; \
	  for task in $(FORMAL_KNOWN_FAIL); do echo "XFAIL formal-$$task (undecided, not run by make formal, known issue)"; done; \
	  exit $$status

# -----------------------------------------------------------------------------
# erc_sort alone at full width on ASAP7: netlist, cells, then setup at WC and
# hold at BC before placement
# -----------------------------------------------------------------------------
SORT_SYNTH := $(CURDIR)/$(BUILD)/synth_sort
SORT_ORFS  := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/erc_sort.mk ERC_ROOT=$(CURDIR) WORK_HOME=$(SORT_SYNTH)

.PHONY: synth-sort

synth-sort:
	@mkdir -p $(SORT_SYNTH)
	TMPDIR=/tmp $(SORT_ORFS) $(SORT_SYNTH)/results/asap7/erc_sort/base/1_2_yosys.v \
	  > $(SORT_SYNTH)/synth.log 2>&1 || { tail -30 $(SORT_SYNTH)/synth.log; echo "FAIL synth-sort"; exit 1; }
	@grep -E "Chip area|cells$$" $(SORT_SYNTH)/reports/asap7/erc_sort/base/synth_stat.txt | head -2
	@for corner in WC BC; do \
	  libs=$$($(SORT_ORFS) print-$${corner}_LIB_FILES | sed 's/^[^:]*: *//'); \
	  ERC_LIBS="$$libs" ERC_NETLIST=$(SORT_SYNTH)/results/asap7/erc_sort/base/1_2_yosys.v \
	    ERC_SDC=syn/erc_sort.sdc ERC_CORNER=$$corner sta -exit -no_init syn/erc_sort_timing.tcl \
	    > $(SORT_SYNTH)/timing_$$corner.txt 2>&1 \
	    || { tail -20 $(SORT_SYNTH)/timing_$$corner.txt; echo "FAIL synth-sort: timing at $$corner"; exit 1; }; \
	  [ $$(grep -c "^== .*slack" $(SORT_SYNTH)/timing_$$corner.txt) -ge 2 ] \
	    || { tail -20 $(SORT_SYNTH)/timing_$$corner.txt; echo "FAIL synth-sort: no slack at $$corner"; exit 1; }; \
	  grep "^==" $(SORT_SYNTH)/timing_$$corner.txt; \
	done

# -----------------------------------------------------------------------------
# erc_region alone on ASAP7, cells by function in both builds
# -----------------------------------------------------------------------------
REGION_SYNTH := $(CURDIR)/$(BUILD)/synth_region
# Fine-time bits of the synthesized region, 0 to 3
REGION_FT_BITS ?= 3
REGION_ORFS  := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/unit.mk ERC_ROOT=$(CURDIR) ERC_UNIT=erc_core

.PHONY: synth-region

# The Liberty files are unpacked because ABC reads no compressed file
synth-region:
	@mkdir -p $(REGION_SYNTH)/lib
	@libs=""; for lib in $$($(REGION_ORFS) print-WC_LIB_FILES | sed 's/^[^:]*: *//'); do \
	  out=$(REGION_SYNTH)/lib/$$(basename $$lib .gz); \
	  case $$lib in *.gz) zcat $$lib > $$out ;; *) cp $$lib $$out ;; esac; libs="$$libs $$out"; done; \
	echo "set_driving_cell $$($(REGION_ORFS) print-ABC_DRIVER_CELL | sed 's/^[^:]*: *//')" \
	  > $(REGION_SYNTH)/abc.constr; \
	echo "set_load $$($(REGION_ORFS) print-ABC_LOAD_IN_FF | sed 's/^[^:]*: *//')" >> $(REGION_SYNTH)/abc.constr; \
	dont_use="$$($(REGION_ORFS) print-DONT_USE_CELLS | sed 's/^[^:]*: *//')"; \
	for stream in 0 1; do \
	  out=$(REGION_SYNTH)/stream$$stream; mkdir -p $$out; \
	  ERC_ROOT=$(CURDIR) ERC_LIBS="$$libs" ERC_DFF_LIB=$$(echo $$libs | tr ' ' '\n' | grep SEQ) \
	    DONT_USE_CELLS="$$dont_use" ERC_ABC_CONSTR=$(REGION_SYNTH)/abc.constr ERC_PERIOD=25000 \
	    ERC_STREAM=$$stream ERC_FT_BITS=$(REGION_FT_BITS) ERC_OUT=$$out $(YOSYS) -q -l $$out/yosys.log -c syn/erc_region.tcl \
	    > /dev/null 2>&1 || { tail -20 $$out/yosys.log; echo "FAIL synth-region: STREAM $$stream"; exit 1; }; \
	  $(PYTHON) syn/region_cells.py --build $$stream $$out || { echo "FAIL synth-region: report"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Targets on the RTL: 48-column slice, 3 GHz/cm2, 1 MHz triggers, window 1
# -----------------------------------------------------------------------------
# The core is verilated once into a library, and the slice links one stand-in
# per core position (dv/tb/slice/erc_core.sv), which calls the library through
# DPI. The flattened slice does not fit in memory, and the first pass of
# Verilator's own --hierarchical still elaborates every core. The stand-in
# hands the grant to the library apart from the other inputs, because no
# output of the core depends on it. In one call with them it closed a loop
# through every core of a DC, which the simulator settled by iteration.
# The core library is compiled whole at every build (-B), so that a change of
# SLICE_CORE_OPT reaches every object. -O2 ran the slice about 10 % faster.
# The data-flow optimizer is off for the slice, because its synthesis step
# grows with the square of the column height (9 s at 16 core rows, 97 s at 48).
SLICE_PARAMS    := -GN_CCOL=6 -GN_CROW=48 -GTAG_BITS=6
SLICE_THREADS   ?= 1
SLICE_CORE_OPT  ?= -O2
SLICE_SHORT     ?= 2000
SLICE_SEED      ?= 1
# make targets: seeds side by side, each with its own warm-up that is not
# measured, whose measured crossings add to 50,000
SLICE_SEEDS     ?= 1 2 3 4
SLICE_CROSSINGS ?= 12500
SLICE_WARMUP    ?= 1500
SLICE_PAR       ?= 4
# FT_EN=1 writes ft_en with the settings, so every event carries fine time,
# and SLICE_RATE scales the hit rate of 3 GHz/cm2. Either gives the runs a
# folder of their own.
FT_EN           ?= 0
SLICE_RATE      ?= 1.0
SLICE_TAG       := $(if $(filter 1,$(FT_EN)),_ft)$(if $(filter-out 1 1.0,$(SLICE_RATE)),_rate$(SLICE_RATE))
SLICE_OUT       ?= $(BUILD)/slice/targets$(SLICE_TAG)
# A prebuilt slice binary can be named here, and is then not rebuilt
SLICE_SIM       ?= $(BUILD)/slice/sim
# SLICE_RECORD=1 writes the events without the testbench's own comparison,
# so that the figures come out even where an event does not match.
# make targets always records, and targets.py compares every event.
SLICE_RECORD    ?=
SLICE_CORE_ONLY := rtl/erc_entry.sv rtl/erc_region.sv rtl/erc_pool.sv rtl/erc_core.sv
SLICE_CORE_SRCS := rtl/erc_pkg.sv rtl/erc_cg_reg.sv $(SLICE_CORE_ONLY)

# Core library of each slice, STREAM taken from the slice's folder
core_stream = $(if $(filter $(BUILD)/stream_slice/%,$(1)),1,0)

$(BUILD)/slice/core/liberc_core.a $(BUILD)/stream_slice/core/liberc_core.a: $(SLICE_CORE_SRCS) \
                                                                         dv/tb/slice/erc_core_lib.cpp
	@mkdir -p $(@D)
	$(VERILATOR) --cc $(VFLAGS) --lib-create erc_core -GSTREAM=$(call core_stream,$@) \
	  -CFLAGS -DERC_CORE_STREAM=$(call core_stream,$@) \
	  -Mdir $(@D) $(SLICE_CORE_SRCS) $(CURDIR)/dv/tb/slice/erc_core_lib.cpp --top-module erc_core \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	$(MAKE) --no-print-directory -C $(@D) -f Verc_core.mk -j $(JOBS) -B OPT_FAST="$(SLICE_CORE_OPT)" liberc_core.a \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Source list of a slice: the stand-in in place of the core's sources
# $(1) build's source list, $(2) testbench source list
define slice_list
	@mkdir -p $(@D)
	grep -v -x -F $(addprefix -e ,$(SLICE_CORE_ONLY)) $(1) | grep -v "^//" > $@
	echo "dv/tb/slice/erc_core.sv" >> $@
	grep -v -e "^-f" -e "^//" $(2) >> $@
endef

$(BUILD)/slice/tb_top.f: dv/tb/tb_top.f $(TRIG_F)
	$(call slice_list,$(TRIG_F),dv/tb/tb_top.f)

# A new core library alone is only linked again: the stand-in's calls do not
# change with it, and the slice's own C++ takes most of the build.
$(BUILD)/slice/obj/Vtb_top.mk: $(BUILD)/slice/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv) \
                               dv/tb/slice/erc_core.sv | $(BUILD)/slice/core/liberc_core.a
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(VFLAGS) -fno-dfg --threads $(SLICE_THREADS) -j $(JOBS) --build-jobs $(JOBS) \
	  $(SLICE_PARAMS) -f $(BUILD)/slice/tb_top.f $(CURDIR)/$(BUILD)/slice/core/liberc_core.a \
	  --top-module tb_top -Mdir $(@D) -o ../sim > $(BUILD)/slice/build.log 2>&1 \
	  || { tail -40 $(BUILD)/slice/build.log; exit 1; }

$(BUILD)/slice/sim: $(BUILD)/slice/obj/Vtb_top.mk $(BUILD)/slice/core/liberc_core.a
	rm -f $@
	$(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_top.mk ../sim >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# $(1) folder, $(2) measured crossings, $(3) name of the run, $(4) seed,
# $(5) warm-up crossings, $(6) plusargs of the run, $(7) options of the check
define slice_run
	@mkdir -p $(1); rm -f $(1)/run.log $(1)/time.txt $(1)/figures.json $(1)/results.txt
	$(PYTHON) dv/model/targets.py generate --crossings $(2) --warmup $(5) --seed $(4) --out $(1) \
	  --ft-en $(FT_EN) --rate-scale $(SLICE_RATE) \
	  > $(1)/gen.log 2>&1 || { cat $(1)/gen.log; echo "FAIL $(3): model"; exit 1; }
	@start=$$(date +%s); /usr/bin/time -v -o $(1)/time.txt $(SLICE_SIM) $(RUNFLAGS) $(6) \
	  +stim=$(1)/stim.txt +exp_events=$(1)/events.txt +exp_ctrl=$(1)/ctrl.txt +out=$(1) \
	  +case=slice_$(2) > $(1)/run.log 2>&1; echo "[$(3)] simulation wall time $$(( $$(date +%s) - start )) s"
	@$(PYTHON) dv/model/targets.py check --out $(1) --cmd-logs '$(BUILD)/unit/cmd/run*.log' $(7) \
	  > $(1)/check.log 2>&1 && { cat $(1)/check.log; echo "PASS $(3)"; } \
	  || { cat $(1)/check.log; echo "FAIL $(3): see $(1)/results.txt and $(1)/run.log"; exit 1; }
endef

.PHONY: FORCE
FORCE:

slice-short: $(SLICE_SIM) unit-cmd
	$(call slice_run,$(BUILD)/slice/short$(SLICE_TAG),$(SLICE_SHORT),slice-short,$(SLICE_SEED),0,$(if $(SLICE_RECORD),+record_events))

# One seed of make targets
slice-seed-%: FORCE
	$(call slice_run,$(SLICE_OUT)/seed$*,$(SLICE_CROSSINGS),seed $*,$*,$(SLICE_WARMUP),+record_events,--part)

define slice_figures
	@$(PYTHON) dv/model/targets.py combine --out $(SLICE_OUT) --runs $(addprefix $(SLICE_OUT)/seed,$(SLICE_SEEDS)) \
	  --cmd-logs '$(BUILD)/unit/cmd/run*.log' && echo "PASS targets" \
	  || { echo "FAIL targets: see $(SLICE_OUT)/combined.txt"; exit 1; }
endef

# A seed that fails leaves no figures, which fails the combination. With
# fine time the model's bits per hit exceed the release target of 14, so its
# verdict does not stop the slice runs, and the combined verdict still
# judges the RTL figure against that target.
targets: $(SLICE_SIM) unit-cmd
	$(PYTHON) dv/model/targets.py model --ft-en $(FT_EN) --rate-scale $(SLICE_RATE)
	-$(MAKE) --no-print-directory -k -j $(SLICE_PAR) $(addprefix slice-seed-,$(SLICE_SEEDS))
	$(slice_figures)

# Figures of seeds already run, without simulating again
targets-figures:
	$(slice_figures)

# Highest hit-rate scale at which the reference model's link keeps up, with
# fine time unless FT_EN=0 is given
RATE_FT_EN ?= $(if $(filter command line,$(origin FT_EN)),$(FT_EN),1)
slice-rate-model:
	$(PYTHON) dv/model/targets.py rate --ft-en $(RATE_FT_EN)

# -----------------------------------------------------------------------------
# STREAM slice on the RTL: 48 columns at the full chip's hit flow and twice it
# -----------------------------------------------------------------------------
# The slice links the STREAM build of the core library (see the TRIG slice).
STREAM_SLICE_PARAMS    := -GN_CCOL=6 -GN_CROW=48
STREAM_SLICE_SHORT     ?= 3000
STREAM_SLICE_CASES     := rated double
# make stream-slice: seeds of each case side by side, each with a warm-up
# that is not measured, whose measured crossings add to at least 20,000
STREAM_SLICE_SEEDS     ?= 1 2 3 4
STREAM_SLICE_CROSSINGS ?= 5000
STREAM_SLICE_WARMUP    ?= 1500
STREAM_SLICE_PAR       ?= 4
STREAM_SLICE_OUT       ?= $(BUILD)/stream_slice/full
STREAM_SLICE_SIM       ?= $(BUILD)/stream_slice/sim
# Cases that fail, each with its entry in dv/tests/stream_failures.md
STREAM_SLICE_KNOWN     :=
# STREAM_SLICE_FT_EN=1 sets CTRL.ft_en, and STREAM_SLICE_RATE=<MHz/cm2> gives
# the full chip's hit rate that the rated case carries in place of 80. The
# double case runs at twice that rate.
STREAM_SLICE_FT_EN     ?=
STREAM_SLICE_RATE      ?=
stream_slice_gen = $(if $(STREAM_SLICE_FT_EN),--ft-en) \
  $(if $(STREAM_SLICE_RATE),--rate $$(if [ $(1) = double ]; then echo "2 * $(STREAM_SLICE_RATE)" | bc; else echo $(STREAM_SLICE_RATE); fi))

.PHONY: stream-slice stream-slice-short

$(BUILD)/stream_slice/tb_stream.f: dv/tb/tb_stream.f $(STREAM_F)
	$(call slice_list,$(STREAM_F),dv/tb/tb_stream.f)

$(BUILD)/stream_slice/obj/Vtb_stream_top.mk: $(BUILD)/stream_slice/tb_stream.f $(wildcard rtl/*.sv) \
                                             $(wildcard dv/tb/*.sv) dv/tb/slice/erc_core.sv \
                                             | $(BUILD)/stream_slice/core/liberc_core.a
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(VFLAGS) -fno-dfg --threads $(SLICE_THREADS) -j $(JOBS) --build-jobs $(JOBS) \
	  $(STREAM_SLICE_PARAMS) -f $(BUILD)/stream_slice/tb_stream.f \
	  $(CURDIR)/$(BUILD)/stream_slice/core/liberc_core.a --top-module tb_stream_top -Mdir $(@D) -o ../sim \
	  > $(BUILD)/stream_slice/build.log 2>&1 || { tail -40 $(BUILD)/stream_slice/build.log; exit 1; }

$(BUILD)/stream_slice/sim: $(BUILD)/stream_slice/obj/Vtb_stream_top.mk $(BUILD)/stream_slice/core/liberc_core.a
	rm -f $@
	$(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_stream_top.mk ../sim >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# $(1) folder, $(2) crossings of traffic
define stream_slice_run
	@set -e; for c in $(STREAM_SLICE_CASES); do \
	  dir=$(1)/$$c; mkdir -p $$dir; \
	  $(PYTHON) dv/model/gen_stream.py --case dv/tests/cases/stream_slice/$$c.yaml --crossings $(2) --out $$dir \
	    $(call stream_slice_gen,$$c) > $$dir/gen.log 2>&1 || { cat $$dir/gen.log; echo "FAIL stream-slice $$c: model"; exit 1; }; \
	  sed -n 's/^\(hits per crossing\|hit rate\|model link load\|fine time\)/[stream-slice] '"$$c"' &/p' \
	    $$dir/summary.txt; \
	  start=$$(date +%s); rc=0; \
	  $(STREAM_SLICE_SIM) $(RUNFLAGS) +stim=$$dir/stim.txt +exp_frames=$$dir/frames.txt \
	    +exp_hits=$$dir/hits.txt +exp_ctrl=$$dir/ctrl.txt +exp_errors=$$dir/errors.txt +out=$$dir \
	    +case=slice_$$c > $$dir/run.log 2>&1 || rc=$$?; \
	  echo "[stream-slice] $$c simulation wall time $$(( $$(date +%s) - start )) s"; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS stream" $$dir/run.log; then \
	    grep -E "^(PASS|LOAD|LAG|WORDS|FT)" $$dir/run.log; \
	  elif case " $(STREAM_SLICE_KNOWN) " in *" $$c "*) true ;; *) false ;; esac; then \
	    tail -5 $$dir/run.log; echo "KNOWN FAIL stream-slice $$c, listed in dv/tests/stream_failures.md"; \
	  else \
	    tail -20 $$dir/run.log; echo "FAIL stream-slice $$c"; exit 1; \
	  fi; \
	done
endef

# The model's full-chip load comes first, for comparison with the LOAD lines
stream-slice-short: $(STREAM_SLICE_SIM) stream-load
	$(call stream_slice_run,$(BUILD)/stream_slice/short,$(STREAM_SLICE_SHORT))

# One seed of one case, named stream-seed-<case>-<seed>
stream-seed-%: FORCE
	@c=$(word 1,$(subst -, ,$*)); s=$(word 2,$(subst -, ,$*)); dir=$(STREAM_SLICE_OUT)/$$c/seed$$s; \
	mkdir -p $$dir; rm -f $$dir/run.log $$dir/results.txt $$dir/time.txt; \
	$(PYTHON) dv/model/gen_stream.py --case dv/tests/cases/stream_slice/$$c.yaml --seed $$s \
	  --crossings $(STREAM_SLICE_CROSSINGS) --warmup $(STREAM_SLICE_WARMUP) --out $$dir $(call stream_slice_gen,$$c) \
	  > $$dir/gen.log 2>&1 || { cat $$dir/gen.log; echo "FAIL stream-slice $$c seed $$s: model"; exit 1; }; \
	start=$$(date +%s); rc=0; \
	/usr/bin/time -v -o $$dir/time.txt $(STREAM_SLICE_SIM) $(RUNFLAGS) +stim=$$dir/stim.txt \
	  +exp_frames=$$dir/frames.txt +exp_hits=$$dir/hits.txt +exp_ctrl=$$dir/ctrl.txt \
	  +exp_errors=$$dir/errors.txt +out=$$dir +case=slice_$$c > $$dir/run.log 2>&1 || rc=$$?; \
	echo "[stream-slice] $$c seed $$s simulation wall time $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -eq 0 ] && grep -q "^PASS stream" $$dir/run.log; then \
	  grep -E "^(PASS|LOAD|LAG|WORDS|FT)" $$dir/run.log; \
	else \
	  tail -20 $$dir/run.log; echo "FAIL stream-slice $$c seed $$s"; exit 1; \
	fi

define stream_slice_figures
	@set -e; for c in $(STREAM_SLICE_CASES); do \
	  if $(PYTHON) dv/model/targets.py stream --case $$c --crossings $(STREAM_SLICE_CROSSINGS) \
	       --out $(STREAM_SLICE_OUT) --runs $(addprefix $(STREAM_SLICE_OUT)/$$c/seed,$(STREAM_SLICE_SEEDS)); then \
	    echo "PASS stream-slice $$c"; \
	  elif case " $(STREAM_SLICE_KNOWN) " in *" $$c "*) true ;; *) false ;; esac; then \
	    echo "KNOWN FAIL stream-slice $$c, listed in dv/tests/stream_failures.md"; \
	  else \
	    echo "FAIL stream-slice $$c: see $(STREAM_SLICE_OUT)/stream_$$c.txt"; exit 1; \
	  fi; \
	done
endef

# A seed that fails fails its case in the figures step
stream-slice: $(STREAM_SLICE_SIM) stream-load
	-$(MAKE) --no-print-directory -k -j $(STREAM_SLICE_PAR) \
	  $(foreach c,$(STREAM_SLICE_CASES),$(addprefix stream-seed-$(c)-,$(STREAM_SLICE_SEEDS)))
	$(stream_slice_figures)

# Figures of seeds already run, without simulating again
stream-slice-figures:
	$(stream_slice_figures)

# -----------------------------------------------------------------------------
# Coverage: line, branch and cover points over the unit, TRIG and STREAM tests
# -----------------------------------------------------------------------------
COV_DIR    := $(BUILD)/cov
COV_FLAGS  := --coverage-line --coverage-user

$(COV_DIR)/unit/%/sim: dv/unit/%/files.f $(wildcard rtl/*.sv) $$(wildcard dv/unit/$$*/*.sv)
	$(call unit_build,$(@D),$*,$(COV_FLAGS))

$(COV_DIR)/top/sim: dv/tb/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv)
	$(call top_build,$(@D),sim,,$(COV_FLAGS))

$(COV_DIR)/top/sim_g%: dv/tb/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv)
	$(call top_build,$(@D),sim_g$*,-GEOC_GROUP=$*,$(COV_FLAGS))

$(COV_DIR)/top/sim_ft%: dv/tb/tb_top.f $(wildcard rtl/*.sv) $(wildcard dv/tb/*.sv)
	$(call top_build,$(@D),sim_ft$*,-GFT_BITS=$*,$(COV_FLAGS))

$(COV_DIR)/stream/sim_%: dv/tb/tb_stream.f $(wildcard rtl/*.sv) $(wildcard rtl/*.f) $(wildcard dv/tb/*.sv)
	$(call stream_build,$(@D),$*,$(COV_FLAGS))

# Every build and run is attempted. One that fails is listed in failed.txt
# and fails the report, except a case of KNOWN_FAIL, which is listed as
# XFAIL. The report fails below the goal for the design as a whole or on a
# missed cover bin, and names a file below the goal without failing on it.
coverage:
	@rm -rf $(COV_DIR)/data; mkdir -p $(COV_DIR)/data; : > $(COV_DIR)/failed.txt; : > $(COV_DIR)/xfail.txt
	@start=$$(date +%s); for u in $(UNITS); do n=0; \
	  $(MAKE) --no-print-directory $(COV_DIR)/unit/$$u/sim > /dev/null \
	    || { echo "unit-$$u build" >> $(COV_DIR)/failed.txt; continue; }; \
	  while IFS= read -r args || [ -n "$$args" ]; do \
	    case "$$args" in ""|"#"*) continue ;; esac; n=$$((n+1)); \
	    $(COV_DIR)/unit/$$u/sim $(RUNFLAGS) $$args +verilator+coverage+file+$(COV_DIR)/data/unit_$${u}_$$n.dat \
	      > $(COV_DIR)/unit/$$u/run$$n.log 2>&1 && grep -q "^PASS" $(COV_DIR)/unit/$$u/run$$n.log \
	      || echo "unit-$$u run $$n" >> $(COV_DIR)/failed.txt; \
	  done < dv/unit/$$u/seeds; \
	done; echo "[coverage] units $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); for sim in $(call pair_sims,$(TOP_PAIRS)); do \
	  $(MAKE) --no-print-directory $(COV_DIR)/top/$$sim > /dev/null || echo "top build $$sim" >> $(COV_DIR)/failed.txt; \
	done; \
	for pair in $(TOP_PAIRS); do c=$${pair%%:*}; name=$${pair#*:}; dir=$(COV_DIR)/top/$$c; mkdir -p $$dir; \
	  grep -qx "top build $$name" $(COV_DIR)/failed.txt && { echo "top-$$c" >> $(COV_DIR)/failed.txt; continue; }; \
	  $(PYTHON) dv/model/gen.py --case dv/tests/cases/$$c.yaml --out $$dir > $$dir/gen.log 2>&1 \
	    || { echo "top-$$c generation" >> $(COV_DIR)/failed.txt; continue; }; \
	  $(COV_DIR)/top/$$name $(RUNFLAGS) $(call top_args,$$dir) +verilator+coverage+file+$(COV_DIR)/data/top_$$c.dat \
	    > $$dir/run.log 2>&1 && grep -q "^PASS top" $$dir/run.log && continue; \
	  case " $(KNOWN_FAIL) " in *" top-$$c "*) echo "top-$$c" >> $(COV_DIR)/xfail.txt ;; \
	    *) echo "top-$$c" >> $(COV_DIR)/failed.txt ;; esac; \
	done; echo "[coverage] TRIG top $$(( $$(date +%s) - start )) s"
	@start=$$(date +%s); for sim in $(call pair_sims,$(STREAM_PAIRS)); do \
	  $(MAKE) --no-print-directory $(COV_DIR)/stream/$$sim > /dev/null \
	    || echo "stream build $$sim" >> $(COV_DIR)/failed.txt; \
	done; \
	for pair in $(STREAM_PAIRS); do c=$${pair%%:*}; sim=$(COV_DIR)/stream/$${pair#*:}; \
	  dir=$(COV_DIR)/stream/$$c; mkdir -p $$dir; \
	  [ -x $$sim ] || { echo "stream-$$c" >> $(COV_DIR)/failed.txt; continue; }; \
	  $(PYTHON) dv/model/gen_stream.py --case dv/tests/cases/stream/$$c.yaml --out $$dir > $$dir/gen.log 2>&1 \
	    || { echo "stream-$$c generation" >> $(COV_DIR)/failed.txt; continue; }; \
	  $$sim $(RUNFLAGS) $(call stream_args,$$dir,$$c) +verilator+coverage+file+$(COV_DIR)/data/stream_$$c.dat \
	    > $$dir/run.log 2>&1 && grep -q "^PASS stream" $$dir/run.log && continue; \
	  case " $(KNOWN_FAIL) " in *" stream-$$c "*) echo "stream-$$c" >> $(COV_DIR)/xfail.txt ;; \
	    *) echo "stream-$$c" >> $(COV_DIR)/failed.txt ;; esac; \
	done; echo "[coverage] STREAM top $$(( $$(date +%s) - start )) s"
	@ls $(COV_DIR)/data/*.dat > /dev/null 2>&1 || { echo "FAIL coverage: no coverage data"; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat \
	  || { echo "FAIL coverage: merge"; exit 1; }
	$(PYTHON) scripts/coverage_report.py --data $(COV_DIR)/merged.dat --failed $(COV_DIR)/failed.txt \
	  --xfail $(COV_DIR)/xfail.txt --filelist $(TRIG_F) --filelist $(STREAM_F) --out $(COV_DIR)/report.txt

# -----------------------------------------------------------------------------
# Mutants: the table in dv/mutants is drawn by scripts/mutants_draw.sh
# -----------------------------------------------------------------------------
# Survivors listed in dv/mutants/equivalent.tsv carry a proof run here
MUTANT_PROOFS := $(sort $(basename $(notdir $(wildcard dv/mutants/*_equiv.sby))))

mutant-equiv:
	@mkdir -p $(BUILD)/mutants
	@for proof in $(MUTANT_PROOFS); do \
	  (cd dv/mutants && sby -f --prefix ../../$(BUILD)/mutants/$$proof $$proof.sby) \
	    > $(BUILD)/mutants/$$proof.log 2>&1 \
	    || { tail -30 $(BUILD)/mutants/$$proof.log; echo "FAIL mutant-equiv $$proof"; exit 1; }; \
	  grep -q "DONE (PASS" $(BUILD)/mutants/$$proof.log || { echo "FAIL mutant-equiv $$proof: no PASS"; exit 1; }; \
	  echo "PASS mutant-equiv $$proof"; \
	done
	@for id in $$(awk -F'\t' '$$2 ~ /mutants_netlist/ { print $$1 }' dv/mutants/equivalent.tsv); do \
	  scripts/mutants_netlist.sh $(BUILD)/mutants/netlist $$id || exit 1; \
	done

# Each mutant copy builds on one core
MUTANT_JOBS ?= $(JOBS)

# Every row runs in CI. MUTANT_SET=ci runs only the rows drawn before the
# fill draw (M01 to M51), for a quicker check while working.
MUTANT_SET  ?= all
MUTANT_LAST := 51
MUTANT_IDS   = $(if $(filter all,$(MUTANT_SET)),,$(shell awk -F'\t' \
                 '/^M/ && substr($$1, 2) + 0 <= $(MUTANT_LAST) { print $$1 }' dv/mutants/table.tsv))

# The rows run beside the proofs, and both must pass
mutants: mutant-equiv mutant-rows

mutant-rows:
	@mkdir -p $(BUILD)
	MUTANT_JOBS=$(MUTANT_JOBS) scripts/mutants_run.sh $(BUILD)/mutants $(MUTANT_IDS) > $(BUILD)/mutants.log 2>&1; \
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
# Core column of 48 rows with its wires, the core as a timing model
# -----------------------------------------------------------------------------
# The matrix is synthesized with the core and the bus slice as black boxes,
# flattened with the slice netlists, and timed at WC with the extracted model
# of erc_core in each core position. syn/dcbus.tcl adds the wires and
# repeaters of every net that crosses a core row. The default layer, repeater
# and spacing are the wiring the column requires of the chip integration.
# The TRIG build shares the core and slice netlists of make synth.
DCBUS_BUILD         ?= trig
DCBUS_LAYER         ?= M7
DCBUS_SPACING       ?= 200
DCBUS_REPEATER      ?= BUFx12f_ASAP7_75t_R
DCBUS_DIR_trig      := $(CURDIR)/$(BUILD)/synth_dcbus
DCBUS_DIR_stream    := $(CURDIR)/$(BUILD)/synth_dcbus_stream
DCBUS_UNIT_trig     := $(SYNTH_UNIT)
DCBUS_UNIT_stream   := $(DCBUS_DIR_stream)
DCBUS_PARAMS_trig   :=
DCBUS_PARAMS_stream := STREAM 1
DCBUS_F_trig        := $(TRIG_F)
DCBUS_F_stream      := $(STREAM_F)
DCBUS_DIR           := $(DCBUS_DIR_$(DCBUS_BUILD))
DCBUS_UNIT          := $(DCBUS_UNIT_$(DCBUS_BUILD))
DCBUS_F             := $(DCBUS_F_$(DCBUS_BUILD))
DCBUS_STREAM        := $(if $(filter stream,$(DCBUS_BUILD)),1,0)
DCBUS_NETLIST       := $(DCBUS_DIR)/results/asap7/erc_matrix/base/1_2_yosys.v
DCBUS_SECTIONS      := wires corner chain.to.the.feet chain.to.the.cores broadcast.to.the.cores done

.PHONY: synth-dcbus

synth-dcbus:
	@[ -n "$(DCBUS_DIR)" ] || { echo "FAIL synth-dcbus: DCBUS_BUILD is trig or stream"; exit 1; }
	@mkdir -p $(DCBUS_DIR)/chain
	@pids=""; for unit in erc_core erc_core_bus; do \
	  ($(call synth_unit,$(DCBUS_UNIT),$$unit,$(DCBUS_PARAMS_$(DCBUS_BUILD)),$(DCBUS_F))) & pids="$$pids $$!"; done; \
	TMPDIR=/tmp $(ORFS_UNIT) WORK_HOME=$(DCBUS_DIR) ERC_UNIT=erc_matrix ERC_UNITS="erc_core erc_core_bus" \
	  ERC_UNIT_PARAMS="N_CCOL 1 N_CROW 48 STREAM $(DCBUS_STREAM)" ERC_FILE_LIST=$(DCBUS_F) $(DCBUS_NETLIST) \
	  > $(DCBUS_DIR)/synth.log 2>&1 || { tail -30 $(DCBUS_DIR)/synth.log; echo "FAIL synth-dcbus: column"; exit 1; }; \
	for pid in $$pids; do wait $$pid || { echo "FAIL synth-dcbus: a unit, see $(DCBUS_UNIT)"; exit 1; }; done
	$(YOSYS) -q -l $(DCBUS_DIR)/chain/flatten.log -p "read_verilog $(DCBUS_NETLIST) \
	  $(DCBUS_UNIT)/erc_core_bus/results/asap7/erc_core_bus/base/1_2_yosys.v; hierarchy -top erc_matrix; \
	  flatten; write_verilog -noattr $(DCBUS_DIR)/chain/column.v" > /dev/null \
	  || { tail -20 $(DCBUS_DIR)/chain/flatten.log; echo "FAIL synth-dcbus: flatten"; exit 1; }
	@libs=$$($(ORFS_TOP) print-WC_LIB_FILES | sed 's/^[^:]*: *//'); \
	setrc=$$($(ORFS_TOP) print-PLATFORM_DIR | sed 's/^[^:]*: *//')/setRC.tcl; \
	ERC_STEP=model ERC_LIBS="$$libs" ERC_NETLIST=$(DCBUS_UNIT)/erc_core/results/asap7/erc_core/base/1_2_yosys.v \
	  ERC_MODEL=$(DCBUS_DIR)/chain/erc_core.lib sta -exit -no_init syn/dcbus.tcl > $(DCBUS_DIR)/chain/model.txt 2>&1 \
	  || { tail -20 $(DCBUS_DIR)/chain/model.txt; echo "FAIL synth-dcbus: core model"; exit 1; }; \
	out=$(DCBUS_DIR)/chain/timing_$(DCBUS_LAYER)_$(DCBUS_SPACING)_$(DCBUS_REPEATER).txt; \
	ERC_STEP=column ERC_CORNER=WC ERC_LIBS="$$libs" ERC_NETLIST=$(DCBUS_DIR)/chain/column.v \
	  ERC_MODEL=$(DCBUS_DIR)/chain/erc_core.lib ERC_SETRC=$$setrc ERC_LAYER=$(DCBUS_LAYER) \
	  ERC_SPACING=$(DCBUS_SPACING) ERC_REPEATER=$(DCBUS_REPEATER) \
	  /usr/bin/time -f "%e %M" -o $$out.time sta -exit -no_init syn/dcbus.tcl > $$out 2>&1 \
	  || { tail -20 $$out; echo "FAIL synth-dcbus: timing"; exit 1; }; \
	grep "^==" $$out; read -r wall peak < $$out.time; \
	echo "[synth-dcbus] $(DCBUS_BUILD) column, timing $$(printf %.0f $$wall) s, $$((peak / 1024)) MB"; \
	for section in $(DCBUS_SECTIONS); do \
	  grep -q "^== $$(echo $$section | tr . ' ')" $$out || { echo "FAIL synth-dcbus: no $$section line"; exit 1; }; \
	done; \
	grep -E "^== (chain|broadcast)" $$out | grep -E -v -q "slack -?[0-9.]+ ps" \
	  && { echo "FAIL synth-dcbus: a path line without slack"; exit 1; }; \
	if grep -E -q "^== (chain|broadcast).*slack -" $$out; then echo "FAIL synth-dcbus: negative slack"; exit 1; fi; \
	echo "PASS synth-dcbus"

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

# -----------------------------------------------------------------------------
# Full TRIG chip from the hierarchy, timed in one run
# -----------------------------------------------------------------------------
# erc_top at the product size with the core, the bus slice and the
# end-of-column buffer as black boxes, synthesized once each as in make synth.
# The timing run takes each unit as its extracted model or as its netlist.
FULL_CCOL         ?= 50
FULL_CROW         ?= 48
FULL_UNITS        := erc_core erc_core_bus erc_eoc
FULL_KEEP_SIZE    := 20000
FULL_DIR          ?= $(CURDIR)/$(BUILD)/synth_full
FULL_NETLIST      := $(FULL_DIR)/results/asap7/erc_top_full/base/1_2_yosys.v
FULL_UNIT_NETLIST  = $(SYNTH_UNIT)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

.PHONY: synth-full synth-full-netlist synth-full-timing

# Port-only copy of a black box unit
$(FULL_DIR)/stub/%.sv: rtl/%.sv
	@mkdir -p $(@D)
	{ awk '/^module /{on=1} on{print} on && /^ *\);/{exit}' $<; echo "endmodule"; } > $@.tmp
	@grep -q "^ *);" $@.tmp || { echo "FAIL synth-full: no port list in $<"; exit 1; }
	mv $@.tmp $@

synth-full-netlist: $(foreach unit,$(FULL_UNITS),$(FULL_DIR)/stub/$(unit).sv)
	@mkdir -p $(FULL_DIR)
	@pids=""; for unit in $(FULL_UNITS); do \
	  ($(call synth_unit,$(SYNTH_UNIT),$$unit,,$(TRIG_F))) & pids="$$pids $$!"; done; \
	TMPDIR=/tmp $(ORFS_TOP) WORK_HOME=$(FULL_DIR) \
	  ERC_UNITS="$(FULL_UNITS)" ERC_N_CCOL=$(FULL_CCOL) ERC_N_CROW=$(FULL_CROW) ERC_KEEP_SIZE=$(FULL_KEEP_SIZE) \
	  ERC_STUB_DIR=$(FULL_DIR)/stub SYNTH_SLANG_ARGS="--max-generate-steps 1000000" ERC_SIZE=full $(FULL_NETLIST) > $(FULL_DIR)/synth.log 2>&1 \
	  || { tail -30 $(FULL_DIR)/synth.log; echo "FAIL synth-full: top"; exit 1; }; \
	for pid in $$pids; do wait $$pid || { echo "FAIL synth-full: a unit, see $(SYNTH_UNIT)"; exit 1; }; done
	@awk '/Elapsed time:/ { sub(/\[.*/, "", $$3); count = split($$3, part, ":"); time = 0; \
	    for (i = 1; i <= count; i++) time = time * 60 + part[i]; wall += time; \
	    if (match($$0, /Peak memory: [0-9]+KB/)) { mem = substr($$0, RSTART + 13, RLENGTH - 15) + 0; \
	      if (mem > peak) peak = mem } } \
	  END { if (wall == 0 || peak == 0) exit 1; printf "[synth-full] top synthesis %.0f s, %d MB\n", wall, peak / 1024 }' \
	  $(FULL_DIR)/logs/asap7/erc_top_full/base/1_1_yosys_canonicalize.log $(FULL_DIR)/logs/asap7/erc_top_full/base/1_2_yosys.log \
	  || { echo "FAIL synth-full: no run time in the synthesis logs"; exit 1; }

# A unit of FULL_MODELS is taken into the timing as its model at WC and BC,
# and the others as their netlists. The port paths of each modelled netlist
# are found once and checked against both models. A model that misses a
# path still goes into the timing, and the target fails after the report.
# Every unit netlist and then the top are buffered by the resizer first.
# At the product size only models fit into memory.
FULL_MODELS       ?= erc_core erc_core_bus erc_eoc
FULL_GATES        := $(filter-out $(FULL_MODELS),$(FULL_UNITS))
FULL_SECTIONS     := design edges.into.the.erc_core.models setup.group.clk_per setup.group.clk_bx hold.group.clk_per hold.group.clk_bx \
  setup.group.asynchronous hold.group.asynchronous setup.into.the.cores hold.into.the.cores \
  setup.into.the.cores.from.flops hold.into.the.cores.from.flops setup.out.of.the.cores \
  hold.out.of.the.cores setup.out.of.the.cores.into.flops hold.out.of.the.cores.into.flops \
  setup.through.the.cores hold.through.the.cores column.copies reset.leaves \
  setup.into.the.column.copies hold.into.the.column.copies setup.into.the.repeaters hold.into.the.repeaters \
  setup.into.the.reset.leaves hold.into.the.reset.leaves setup.out.of.the.reset.leaves hold.out.of.the.reset.leaves \
  crossing.clk_per.to.clk_bx crossing.clk_bx.to.clk_per check.unconstrained_endpoints check.no_clock \
  check.no_input_delay check.no_output_delay check.multiple_clock check.loops check.generated_clocks done
full_libs = $$($(ORFS_TOP) print-$(1)_LIB_FILES | sed 's/^[^:]*: *//')
full_lefs = $$($(ORFS_TOP) print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS | sed 's/^[^:]*: *//' | tr '\n' ' ')
full_dont_use = $$($(ORFS_TOP) print-DONT_USE_CELLS | sed 's/^[^:]*: *//')
FULL_BUFFERED = $(FULL_DIR)/buffer/$(1).v

# The core is laid out as its own block, so its ports are buffered as the
# flow does before its model is written.
FULL_PORT_UNITS   := erc_core

# $(1) netlist name, $(2) top module, $(3) LEF files, $(4) libraries,
# $(5) netlists in, $(6) constraints, $(7) non-empty to buffer the ports
define full_buffer
out=$(FULL_DIR)/buffer/$(1); \
	  ERC_TOP=$(2) ERC_LEFS="$(3)" ERC_LIBS="$(4)" ERC_NETLIST="$(5)" ERC_SDC=$(6) ERC_OUT=$$out.v \
	  ERC_BUFFER_PORTS="$(7)" ERC_DONT_USE="$(call full_dont_use)" \
	    /usr/bin/time -f "%e %M" -o $$out.time openroad -exit -no_init syn/buffer.tcl > $$out.txt 2>&1 \
	    || { tail -20 $$out.txt; echo "FAIL synth-full: buffering of $(1)"; exit 1; }; \
	  grep -q "^== done" $$out.txt || { tail -20 $$out.txt; echo "FAIL synth-full: buffering of $(1) cut short"; exit 1; }; \
	  read -r wall peak < $$out.time; \
	  echo "$$(grep "^== buffer" $$out.txt), $$(printf %.0f $$wall) s, $$((peak / 1024)) MB"
endef

synth-full: synth-full-netlist
	@$(MAKE) --no-print-directory synth-full-timing

# The models and the timing run on netlists that are already made
synth-full-timing:
	@[ -n "$(filter erc_core,$(FULL_MODELS))" ] || { echo "FAIL synth-full: erc_core is timed only as a model"; exit 1; }
	@$(PYTHON) syn/cells.py --top erc_top $(FULL_DIR)/reports/asap7/erc_top_full/base/synth_stat.txt \
	  $(foreach unit,$(FULL_UNITS),$(SYNTH_UNIT)/$(unit)/reports/asap7/$(unit)/base/synth_stat.txt) \
	  > $(FULL_DIR)/cells.txt || { echo "FAIL synth-full: cell report"; exit 1; }; cat $(FULL_DIR)/cells.txt
	@mkdir -p $(FULL_DIR)/model $(FULL_DIR)/buffer
	@rm -f $(FULL_DIR)/model/mismatch.txt $(FULL_DIR)/model/inside.txt
	@for unit in $(FULL_UNITS); do \
	  ports=$$(echo " $(FULL_PORT_UNITS) " | grep -o " $$unit "); \
	  $(call full_buffer,$$unit,$$unit,$(call full_lefs),$(call full_libs,WC),$(call FULL_UNIT_NETLIST,$$unit),syn/$$unit.sdc,$$ports); \
	done
	@for unit in $(FULL_MODELS); do \
	  for corner in WC BC; do \
	    out=$(FULL_DIR)/model/$${unit}_$$corner; expect=""; \
	    [ $$corner = WC ] && expect=$(FULL_DIR)/model/$$unit.expect; \
	    ERC_UNIT=$$unit ERC_CORNER=$$corner ERC_LIBS="$(call full_libs,$${corner})" \
	      ERC_NETLIST=$(call FULL_BUFFERED,$$unit) ERC_SDC=syn/$$unit.sdc ERC_MODEL=$$out.lib \
	      ERC_EXPECT=$$expect sta -exit -no_init syn/model.tcl > $$out.txt 2>&1 \
	      || { tail -20 $$out.txt; echo "FAIL synth-full: model of $$unit at $$corner"; exit 1; }; \
	    grep -q "^== done" $$out.txt || { tail -20 $$out.txt; echo "FAIL synth-full: model of $$unit at $$corner"; exit 1; }; \
	    grep "^== inside" $$out.txt | sed "s/^== /== $$unit $$corner /" | tee -a $(FULL_DIR)/model/inside.txt; \
	    $(PYTHON) syn/model_range.py $$out.lib $(call FULL_BUFFERED,$$unit) $(call full_libs,$${corner}) > $$out.range \
	      || { echo "FAIL synth-full: no edge range for the model of $$unit at $$corner"; exit 1; }; \
	    echo "== $$unit $$corner model edge range: $$(cat $$out.range | sed "s/ / ps from the /")"; \
	  done; \
	  for corner in WC BC; do \
	    $(PYTHON) syn/model_check.py --title "$$unit $$corner" $(FULL_DIR)/model/$${unit}_$$corner.lib \
	      $(FULL_DIR)/model/$$unit.expect || echo "$$unit $$corner" >> $(FULL_DIR)/model/mismatch.txt; \
	  done; \
	done
	@$(PYTHON) syn/model_lef.py $(FULL_DIR)/buffer/models.lef $(foreach unit,$(FULL_MODELS),$(FULL_DIR)/model/$(unit)_WC.lib) \
	  || { echo "FAIL synth-full: LEF view of the models"; exit 1; }
	@$(call full_buffer,erc_top,erc_top,$(call full_lefs) $(FULL_DIR)/buffer/models.lef,$(call full_libs,WC) \
	  $(foreach unit,$(FULL_MODELS),$(FULL_DIR)/model/$(unit)_WC.lib),$(FULL_NETLIST) \
	  $(foreach unit,$(FULL_GATES),$(call FULL_BUFFERED,$(unit))),syn/constraints.sdc)
	@out=$(FULL_DIR)/timing.txt; \
	ERC_CORNER="WC setup, BC hold" ERC_SDC=syn/constraints.sdc ERC_MODELS="$(FULL_MODELS)" \
	  ERC_MODEL_RANGES="$(foreach unit,$(FULL_MODELS),$$(cat $(FULL_DIR)/model/$(unit)_WC.range) $$(cat $(FULL_DIR)/model/$(unit)_BC.range))" \
	  ERC_WC_LIBS="$(call full_libs,WC) $(foreach unit,$(FULL_MODELS),$(FULL_DIR)/model/$(unit)_WC.lib)" \
	  ERC_BC_LIBS="$(call full_libs,BC) $(foreach unit,$(FULL_MODELS),$(FULL_DIR)/model/$(unit)_BC.lib)" \
	  ERC_NETLIST=$(call FULL_BUFFERED,erc_top) /usr/bin/time -f "%e %M" -o $$out.time sta -exit -no_init syn/full.tcl \
	  > $$out 2>&1 || { tail -20 $$out; echo "FAIL synth-full: timing"; exit 1; }; \
	grep "^==" $$out; read -r wall peak < $$out.time; \
	echo "[synth-full] timing $$(printf %.0f $$wall) s, $$((peak / 1024)) MB"; \
	grep "^   edge " $$out > $(FULL_DIR)/edges.txt || { echo "FAIL synth-full: no edge line per pin"; exit 1; }; \
	echo "[synth-full] edge per model pin in $(FULL_DIR)/edges.txt: $$(grep -c " PASS$$" $(FULL_DIR)/edges.txt) PASS," \
	  "$$(grep -c " FAIL$$" $(FULL_DIR)/edges.txt) FAIL"; \
	for section in $(FULL_SECTIONS); do \
	  grep -E -q "^== $$(echo $$section | tr . ' ')([ :]|$$)" $$out || { echo "FAIL synth-full: no $$section line"; exit 1; }; \
	done; \
	grep -E "^== (setup|hold) " $$out | grep -E -v -q "slack -?[0-9.]+ ps, " \
	  && { echo "FAIL synth-full: a path line without slack"; exit 1; }; \
	if grep -E -q "inside max: slack -" $(FULL_DIR)/model/inside.txt; then \
	  echo "FAIL synth-full: negative setup slack inside a unit"; exit 1; fi; \
	if grep -q "^== FAIL" $$out; then echo "FAIL synth-full: see $$out"; exit 1; fi; \
	if grep -E -q "^== setup .*slack -" $$out; then echo "FAIL synth-full: negative setup slack"; exit 1; fi; \
	if [ -s $(FULL_DIR)/model/mismatch.txt ]; then \
	  echo "FAIL synth-full: a model without every port path of its netlist:" $$(cat $(FULL_DIR)/model/mismatch.txt); exit 1; fi; \
	echo "PASS synth-full"

# -----------------------------------------------------------------------------
# Layout on ASAP7, one block per run
# -----------------------------------------------------------------------------
PNR_BLOCK   ?= erc_trig
PNR_SIZE    ?= reduced
PNR_CORES   ?= 4
# Each size has its own folder. A run with ERC_PARAMS on the command line
# needs a PNR_DIR of its own, because the flow does not see a parameter
# change and would carry on from the synthesis already in the folder.
# PNR_HIER=1 lays out erc_core from the abstracts of its units, each laid
# out first in its own folder, or taken from there if it is up to date.
PNR_HIER    ?= 0
PNR_UNITS   := erc_region erc_pool
PNR_DIR     ?= $(CURDIR)/$(BUILD)/pnr_$(PNR_BLOCK)$(if $(filter erc_trig,$(PNR_BLOCK)),_$(PNR_SIZE))$(if $(filter 1,$(PNR_HIER)),_hier)
PNR_FLOW    := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(PNR_DIR) ERC_ROOT=$(CURDIR) \
  PNR_BLOCK=$(PNR_BLOCK) PNR_SIZE=$(PNR_SIZE) NUM_CORES=$(PNR_CORES) \
  PNR_HIER=$(PNR_HIER) PNR_UNIT_HOME=$(CURDIR)/$(BUILD)

.PHONY: pnr pnr-synth pnr-report pnr-units pnr-abstract

# The flow's synthesis alone, for the cell count of a size before layout
pnr-synth:
	@mkdir -p $(PNR_DIR)
	TMPDIR=/tmp $(PNR_FLOW) synth > $(PNR_DIR)/synth.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/synth.log; echo "FAIL pnr-synth: flow"; exit 1; }
	@$(PYTHON) syn/cells.py --top $(PNR_BLOCK) $(PNR_DIR)/reports/asap7/$(PNR_BLOCK)/base/synth_stat.txt \
	  || { echo "FAIL pnr-synth: cell report"; exit 1; }

# A core laid out from older abstracts of its units starts again.
PNR_UNIT_FILES = $(if $(filter 1,$(PNR_HIER)),$(foreach unit,$(PNR_UNITS),\
  $(addprefix $(CURDIR)/$(BUILD)/pnr_$(unit)/results/asap7/$(unit)/base/$(unit),.lef _WC.lib _BC.lib)))

pnr: $(if $(filter 1,$(PNR_HIER)),pnr-units)
	@mkdir -p $(PNR_DIR)
	@if [ -n "$(PNR_UNIT_FILES)" ] && [ -e $(PNR_RESULTS)/1_synth.odb ] \
	  && [ -n "$$(find $(PNR_UNIT_FILES) -newer $(PNR_RESULTS)/1_synth.odb)" ]; then \
	  echo "Abstracts of the units are newer than the layout in $(PNR_DIR), which starts again"; \
	  rm -rf $(PNR_DIR)/results $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/objects; \
	fi
	TMPDIR=/tmp $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/flow.log; echo "FAIL pnr: flow"; exit 1; }
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=7_erc_table \
	  > $(PNR_DIR)/report.log 2>&1 || { tail -20 $(PNR_DIR)/report.log; echo "FAIL pnr: report"; exit 1; }
	@grep "^|" $(PNR_DIR)/report.log
	@grep -q "^PASS pnr" $(PNR_DIR)/report.log || { grep "^FAIL" $(PNR_DIR)/report.log; exit 1; }
	@grep "^PASS pnr" $(PNR_DIR)/report.log

# A unit counts only once its own layout has passed the report.
pnr-units:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-abstract PNR_BLOCK=$$unit PNR_HIER=0 PNR_DIR=$(CURDIR)/$(BUILD)/pnr_$$unit \
	    || exit 1; \
	done

PNR_RESULTS  = $(PNR_DIR)/results/asap7/$(PNR_BLOCK)/base
PNR_ABSTRACT = $(addprefix $(PNR_RESULTS)/$(PNR_BLOCK),.lef _WC.lib _BC.lib)

pnr-abstract: pnr
	@if [ -z "$$(find $(PNR_ABSTRACT) \( ! -newer $(PNR_RESULTS)/6_final.odb -o ! -newer syn/pnr_abstract.tcl \) 2>&1)" ]; then \
	  echo "Abstract of $(PNR_BLOCK) up to date"; \
	else \
	  $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_abstract.tcl RUN_LOG_NAME_STEM=7_erc_abstract \
	    > $(PNR_DIR)/abstract.log 2>&1 && ls $(PNR_ABSTRACT) > /dev/null \
	    || { tail -20 $(PNR_DIR)/abstract.log; echo "FAIL pnr: abstract of $(PNR_BLOCK)"; exit 1; }; \
	fi

# -----------------------------------------------------------------------------
# Gate-level runs: the flow's synthesized netlist of a block under its unit
# testbench in Verilator, and its reset from X in Icarus. Outside CI.
# -----------------------------------------------------------------------------
GATE_DIR      := $(CURDIR)/$(BUILD)/gate
CELL_DIR      := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS   := $(sort $(wildcard $(CELL_DIR)/*RVT*.v)) $(CELL_DIR)/empty.v
# The netlist's C++ is compiled without optimisation, because at -Os one
# file of a 45,000-cell netlist took more than 20 minutes. Verilator and the
# C++ compile run as two steps, because the Verilator front end holds 3 GB on
# the core netlist and would keep it through the compile. Each file is
# compiled alone, because the two combined files of the core took 2 to 3 GB
# each at -O0.
GATE_VFLAGS   := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
                 --x-assign unique --x-initial unique --output-groups 0 dv/gate/gate.vlt
GATE_CFLAGS   := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Netlists: the trigger table at the two sizes of its testbench (64 tags on
# six double columns, four tags on three), and the core
GATE_BLOCK_trig64  := erc_trig
GATE_BLOCK_trig4   := erc_trig
GATE_BLOCK_core    := erc_core
GATE_PARAMS_trig64 := N_DC 6 TAG_BITS 6
GATE_PARAMS_trig4  := N_DC 3 TAG_BITS 2
GATE_PARAMS_core   := STREAM 0
GATE_TB_trig64     := -GTAG_BITS=6 -GN_DC=6 -DERC_GATE_TRIG
GATE_TB_trig4      := -GTAG_BITS=2 -GN_DC=3 -DERC_GATE_TRIG
GATE_SEEDS_trig64  := grep -v -e "+tags=4" -e "+upset" dv/unit/trig/seeds
GATE_SEEDS_trig4   := grep "+tags=4" dv/unit/trig/seeds | grep -v "+upset"
GATE_SEEDS_core    := cat dv/unit/dcol/seeds
GATE_X_trig64      :=
GATE_X_core        := -DERC_GATE_CORE
GATE_X_top         := -DERC_GATE_TOP
GATE_XTB_top       := dv/tb/tb_pll.sv
GATE_PAR           ?= 3
GATE_ONLY          ?=
GATE_DCOL_FILES    := $(filter-out rtl/erc_core.sv,$(shell grep -v '^//' dv/unit/dcol/files.f))

# Cell models of the Verilator builds: the platform files with their
# flip-flops taken out of the sequential file and replaced by
# dv/gate/cells_dff.v. Icarus reads the platform files as they are.
GATE_SEQ_MODELS    := $(filter %_SEQ_RVT_TT_220101.v,$(CELL_MODELS))
GATE_DFF_MODELS    := dv/gate/cells_dff.v
GATE_MODELS        := $(filter-out $(GATE_SEQ_MODELS),$(CELL_MODELS)) $(GATE_DIR)/seq_no_dff.v $(GATE_DFF_MODELS)

# The top at the size of its top-level test, synthesized with erc_core as a
# black box, and the core netlist of gate-core in each of its four places
GATE_BLOCK_top     := erc_top
GATE_PARAMS_top    := $(subst =, ,$(subst -G,,$(TOP_PARAMS)))
GATE_UNITS_top     := erc_core
GATE_EXTRA_top     := $(GATE_DIR)/core/netlist.v
GATE_TOP_TB        := $(filter dv/%,$(shell grep -v '^//' dv/tb/tb_top.f))
GATE_TOP_NETLISTS  := $(GATE_DIR)/top/netlist.v $(GATE_EXTRA_top)

# The STREAM top at the geometry of its case, with the STREAM build of the
# core as a netlist of its own in each of the core places
GATE_STREAM_CASE        := late64
GATE_BLOCK_core_stream  := erc_core
GATE_PARAMS_core_stream := STREAM 1
GATE_BLOCK_stream       := erc_stream_top
GATE_STREAM_SIZE        := $(call stream_geometry,$(GATE_STREAM_CASE))
GATE_PARAMS_stream      := N_CCOL $(subst x, N_CROW ,$(GATE_STREAM_SIZE))
GATE_UNITS_stream       := erc_core
GATE_EXTRA_stream       := $(GATE_DIR)/core_stream/netlist.v
GATE_X_stream           := -DERC_GATE_STREAM
GATE_XTB_stream         := dv/tb/tb_pll.sv
GATE_STREAM_TB          := $(filter dv/%,$(shell grep -v '^//' dv/tb/tb_stream.f))
GATE_STREAM_NETLISTS    := $(GATE_DIR)/stream/netlist.v $(GATE_EXTRA_stream)

.PHONY: gate-trig gate-core gate-top gate-stream

# $(1) netlist name
define gate_netlist
$(GATE_DIR)/$(1)/netlist.v: $(wildcard rtl/*.sv) syn/pnr.mk syn/common.mk
	@mkdir -p $(GATE_DIR)/$(1)
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk \
	  WORK_HOME=$(GATE_DIR)/$(1) ERC_ROOT=$(CURDIR) PNR_BLOCK=$(GATE_BLOCK_$(1)) ERC_UNITS="$(GATE_UNITS_$(1))" \
	  ERC_PARAMS="$(GATE_PARAMS_$(1))" $(GATE_DIR)/$(1)/results/asap7/$(GATE_BLOCK_$(1))/base/1_2_yosys.v \
	  > $(GATE_DIR)/$(1)/synth.log 2>&1 || { tail -30 $(GATE_DIR)/$(1)/synth.log; echo "FAIL gate-$(1): synthesis"; exit 1; }
	cp $(GATE_DIR)/$(1)/results/asap7/$(GATE_BLOCK_$(1))/base/1_2_yosys.v $$@

# The check's own files come first and give the rest their timescale.
$(GATE_DIR)/$(1)/reset_x.vvp: $(GATE_DIR)/$(1)/netlist.v $(GATE_EXTRA_$(1)) dv/gate/tb_reset_x.sv $(GATE_XTB_$(1))
	iverilog -g2012 $(GATE_X_$(1)) -o $$@ dv/gate/tb_reset_x.sv $(GATE_XTB_$(1)) \
	  $(GATE_DIR)/$(1)/netlist.v $(GATE_EXTRA_$(1)) \
	  rtl/erc_ram_fakeregfile_128x64.sv $(CELL_MODELS) > $(GATE_DIR)/$(1)/reset_x_build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/$(1)/reset_x_build.log; echo "FAIL gate-$(1): Icarus build"; exit 1; }
endef
$(foreach name,trig64 trig4 core top core_stream stream,$(eval $(call gate_netlist,$(name))))

$(GATE_DIR)/trig%/sim: $(GATE_DIR)/trig%/netlist.v dv/unit/trig/tb_trig_env.sv dv/gate/tb_trig_gate.sv \
  $(GATE_DIR)/seq_no_dff.v
	$(VERILATOR) $(GATE_VFLAGS) -j $(JOBS) $(GATE_TB_trig$*) -Mdir $(@D)/obj -o ../sim \
	  rtl/erc_pkg.sv rtl/erc_ram_fakeregfile_128x64.sv $< $(GATE_MODELS) \
	  dv/unit/trig/tb_trig_env.sv dv/gate/tb_trig_gate.sv --top-module tb_trig_gate > $(@D)/build.log 2>&1 \
	  && $(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_trig_gate.mk -j $(JOBS) $(GATE_CFLAGS) >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "FAIL gate-trig$*: build"; exit 1; }

# The platform's sequential file without the flip-flops of $(GATE_DFF_MODELS)
$(GATE_DIR)/seq_no_dff.v: $(GATE_SEQ_MODELS) $(GATE_DFF_MODELS)
	@mkdir -p $(@D)
	awk -v names="$$(sed -n 's/^`ERC_GATE_DFF[A-Z_]*(\([A-Za-z0-9_]*\)[,)].*/\1/p' $(GATE_DFF_MODELS) | tr '\n' ' ')" \
	  'BEGIN { n = split(names, list, " "); for (i = 1; i <= n; i++) drop[list[i]] = 1 } \
	   /^module / { name = $$2; sub(/\(.*/, "", name); if (name in drop) { skip = 1; found++ } } \
	   !skip { print } /^endmodule/ { skip = 0 } \
	   END { if (n == 0 || found != n) { print "FAIL: " found " of " n " flip-flops found" > "/dev/stderr"; exit 1 } }' \
	  $(GATE_SEQ_MODELS) > $@.tmp && mv $@.tmp $@

# The core netlist takes the place of erc_core in the double column test.
# The testbench files carry no timescale. Read after the cell models they
# would take their `timescale of 1 ns, which rounds the 1250 ps half period
# of clk_per to 1 ns and breaks the ten-to-one clock ratio, so they are read
# first and given 1 ps as in the RTL run.
$(GATE_DIR)/core/sim: $(GATE_DIR)/core/netlist.v $(GATE_DCOL_FILES) $(GATE_DIR)/seq_no_dff.v
	$(VERILATOR) $(GATE_VFLAGS) --timescale 1ps/1ps -j $(JOBS) -Mdir $(@D)/obj -o ../sim \
	  $(filter-out dv/unit/dcol/%,$(GATE_DCOL_FILES)) $(filter dv/unit/dcol/%,$(GATE_DCOL_FILES)) \
	  $< $(GATE_MODELS) --top-module tb_dcol > $(@D)/build.log 2>&1 \
	  && $(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_dcol.mk -j $(JOBS) $(GATE_CFLAGS) >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "FAIL gate-core: build"; exit 1; }

# The top netlist and the core netlist take the place of erc_top in the
# top-level testbench, read after the testbench for the same reason.
$(GATE_DIR)/top/sim: $(GATE_TOP_NETLISTS) $(GATE_TOP_TB) $(GATE_DIR)/seq_no_dff.v dv/gate/gate.vlt
	$(VERILATOR) $(GATE_VFLAGS) --timescale 1ps/1ps -j $(JOBS) $(TOP_PARAMS) -Mdir $(@D)/obj -o ../sim \
	  $(GATE_TOP_TB) rtl/erc_ram_fakeregfile_128x64.sv $(GATE_TOP_NETLISTS) $(GATE_MODELS) \
	  --top-module tb_top > $(@D)/build.log 2>&1 \
	  && $(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_top.mk -j $(JOBS) $(GATE_CFLAGS) >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "FAIL gate-top: build"; exit 1; }

# The STREAM testbench in the same way, with the STREAM core netlist
$(GATE_DIR)/stream/sim: $(GATE_STREAM_NETLISTS) $(GATE_STREAM_TB) $(GATE_DIR)/seq_no_dff.v dv/gate/gate.vlt
	$(VERILATOR) $(GATE_VFLAGS) --timescale 1ps/1ps -j $(JOBS) $(call stream_params,$(GATE_STREAM_SIZE)) \
	  -Mdir $(@D)/obj -o ../sim $(GATE_STREAM_TB) rtl/erc_ram_fakeregfile_128x64.sv $(GATE_STREAM_NETLISTS) \
	  $(GATE_MODELS) --top-module tb_stream_top > $(@D)/build.log 2>&1 \
	  && $(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_stream_top.mk -j $(JOBS) $(GATE_CFLAGS) >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; echo "FAIL gate-stream: build"; exit 1; }

# $(1) netlist name. Up to GATE_PAR runs go at once, each under
# /usr/bin/time, and GATE_ONLY (an extended regular expression) picks lines
# of the seeds file. Each log is named after its arguments, so that two
# invocations with different picks can run side by side. Every run is
# reported and the target fails if any does.
define gate_runs
	@n=0; start=$$(date +%s); names=(); picked=(); \
	while IFS= read -r args; do \
	  case "$$args" in ""|"#"*) continue ;; esac; n=$$((n+1)); \
	  name=$(GATE_DIR)/$(1)/run_$$(echo "$$args" | tr -d '+' | tr ' =' '_-'); \
	  names+=("$$name"); picked+=("$$args"); \
	  while [ $$(jobs -rp | wc -l) -ge $(GATE_PAR) ]; do wait -n || true; done; \
	  rm -f $$name.log $$name.time; \
	  /usr/bin/time -f "%e %M %x" -o $$name.time \
	    $(GATE_DIR)/$(1)/sim $(RUNFLAGS) $$args < /dev/null > $$name.log 2>&1 & \
	done < <($(GATE_SEEDS_$(1)) | grep -E -e "$(GATE_ONLY)"); \
	wait; \
	if [ $$n -eq 0 ]; then \
	  if [ -n "$(GATE_ONLY)" ]; then echo "[gate-$(1)] no line matches GATE_ONLY"; exit 0; fi; \
	  echo "FAIL gate-$(1): no runs"; exit 1; \
	fi; \
	fails=0; for i in $$(seq 0 $$((n-1))); do name=$${names[$$i]}; args=$${picked[$$i]}; \
	  read -r wall peak status < <(tail -1 $$name.time 2>/dev/null) || true; \
	  used=$$(awk -v w="$$wall" -v m="$$peak" 'BEGIN {if (m != "") printf "%d s, %d MB", w, m / 1024}'); \
	  if [ "$$status" = 0 ] && grep -q "^PASS" $$name.log; then result=PASS; \
	  else result=FAIL; fails=$$((fails+1)); fi; \
	  echo "[gate-$(1)] $$args: $$result ($${used:-no time record})"; \
	  [ $$result = PASS ] || tail -5 $$name.log; \
	done; \
	total="$$n runs, $$fails failed, $$(( $$(date +%s) - start )) s"; \
	if [ $$fails -eq 0 ]; then echo "PASS gate-$(1) ($$total)"; else echo "FAIL gate-$(1) ($$total)"; exit 1; fi
endef

# $(1) netlist name
define gate_reset_x
	@vvp -n $(GATE_DIR)/$(1)/reset_x.vvp > $(GATE_DIR)/$(1)/reset_x.log 2>&1; \
	  grep -E "^(PASS|FAIL|o_)" $(GATE_DIR)/$(1)/reset_x.log; grep -q "^PASS" $(GATE_DIR)/$(1)/reset_x.log
endef

gate-trig: $(GATE_DIR)/trig64/sim $(GATE_DIR)/trig4/sim $(GATE_DIR)/trig64/reset_x.vvp
	$(call gate_runs,trig64)
	$(call gate_runs,trig4)
	$(call gate_reset_x,trig64)

gate-core: $(GATE_DIR)/core/sim $(GATE_DIR)/core/reset_x.vvp
	$(call gate_runs,core)
	$(call gate_reset_x,core)

# The case nominal on the netlist against the model's expected files, and
# on the RTL from the same files. The netlist run must print the PASS line
# of the RTL run, and receive the same events, readbacks and blocks at the
# same crossings. Both runs hold the power-up reset for the eight edges the
# interface asks for, because with a shorter one the reset stretch ends at
# an edge set by its start state, which moves every event.
GATE_TOP_GOT   := got_events got_ctrl got_blocks got_times
GATE_TOP_EDGES := 8

gate-top: $(BUILD)/top/sim $(GATE_DIR)/top/sim $(GATE_DIR)/top/reset_x.vvp
	@for dir in nominal rtl/nominal; do \
	  mkdir -p $(GATE_DIR)/top/$$dir; \
	  $(PYTHON) dv/model/gen.py --case dv/tests/cases/nominal.yaml --reset-edges $(GATE_TOP_EDGES) \
	    --out $(GATE_DIR)/top/$$dir > $(GATE_DIR)/top/$$dir/gen.log || { echo "FAIL gate-top: model"; exit 1; }; \
	done
	@$(BUILD)/top/sim $(RUNFLAGS) $(call top_args,$(GATE_DIR)/top/rtl/nominal) > $(GATE_DIR)/top/rtl/nominal/run.log 2>&1; \
	  grep -q "^PASS top" $(GATE_DIR)/top/rtl/nominal/run.log || { tail -5 $(GATE_DIR)/top/rtl/nominal/run.log; echo "FAIL gate-top: RTL run"; exit 1; }
	@/usr/bin/time -f "%e %M %x" -o $(GATE_DIR)/top/nominal/run.time $(GATE_DIR)/top/sim $(RUNFLAGS) \
	  $(call top_args,$(GATE_DIR)/top/nominal) < /dev/null > $(GATE_DIR)/top/nominal/run.log 2>&1; \
	  read -r wall peak status < <(tail -1 $(GATE_DIR)/top/nominal/run.time 2>/dev/null) || true; \
	  gate=$$(grep "^PASS top" $(GATE_DIR)/top/nominal/run.log); rtl=$$(grep "^PASS top" $(GATE_DIR)/top/rtl/nominal/run.log); \
	  echo "[gate-top] nominal: $${gate:-no PASS line} ($$wall s, $$((peak / 1024)) MB, status $$status)"; \
	  echo "[gate-top] RTL run: $${rtl:-no PASS line}"; \
	  same=1; for name in $(GATE_TOP_GOT); do \
	    cmp -s $(GATE_DIR)/top/nominal/$$name.txt $(GATE_DIR)/top/rtl/nominal/$$name.txt \
	      || { echo "[gate-top] $$name.txt differs from the RTL run"; same=0; }; \
	  done; \
	  if [ "$$status" = 0 ] && [ -n "$$gate" ] && [ "$$gate" = "$$rtl" ] && [ $$same = 1 ]; then echo "PASS gate-top nominal"; \
	  else tail -5 $(GATE_DIR)/top/nominal/run.log | sed 's/^/  /'; echo "FAIL gate-top nominal"; exit 1; fi
	$(call gate_reset_x,top)

# The STREAM case late64 on the netlist and on the RTL, both from the files
# of one model run with the eight-edge power-up reset, as in gate-top. It
# fills the regions of one core column so that their frames leave the
# sorter late, behind frames of the other column. Every file the two runs
# write must be the same byte for byte, the lane words of every crossing
# among them.
GATE_STREAM_GOT := got_frames got_ctrl results lanes
GATE_STREAM_DIR := $(GATE_DIR)/stream/$(GATE_STREAM_CASE)
GATE_STREAM_SIM := $(BUILD)/stream/$(call stream_sim,$(GATE_STREAM_CASE))

# $(1) simulator, $(2) output folder, $(3) log name
gate_stream_run = /usr/bin/time -f "%e %M %x" -o $(2)/$(3).time $(1) $(RUNFLAGS) \
	  $(filter-out +out=%,$(call stream_args,$(GATE_STREAM_DIR),$(GATE_STREAM_CASE))) +out=$(2) +lane_log=$(2)/lanes.txt \
	  < /dev/null > $(2)/$(3).log 2>&1

gate-stream: $(GATE_STREAM_SIM) $(GATE_DIR)/stream/sim $(GATE_DIR)/stream/reset_x.vvp
	@rm -rf $(GATE_STREAM_DIR); mkdir -p $(GATE_STREAM_DIR)/rtl $(GATE_STREAM_DIR)/gate
	@$(PYTHON) dv/model/gen_stream.py --case dv/tests/cases/stream/$(GATE_STREAM_CASE).yaml \
	  --reset-edges $(GATE_TOP_EDGES) --out $(GATE_STREAM_DIR) > $(GATE_STREAM_DIR)/gen.log 2>&1 \
	  || { cat $(GATE_STREAM_DIR)/gen.log; echo "FAIL gate-stream: model"; exit 1; }
	@$(call gate_stream_run,$(GATE_STREAM_SIM),$(GATE_STREAM_DIR)/rtl,run); \
	  grep -q "^PASS stream" $(GATE_STREAM_DIR)/rtl/run.log \
	  || { tail -5 $(GATE_STREAM_DIR)/rtl/run.log | sed 's/^/  /'; echo "FAIL gate-stream: RTL run"; exit 1; }
	@$(call gate_stream_run,$(GATE_DIR)/stream/sim,$(GATE_STREAM_DIR)/gate,run); \
	  read -r wall peak status < <(tail -1 $(GATE_STREAM_DIR)/gate/run.time 2>/dev/null) || true; \
	  gate=$$(grep "^PASS stream" $(GATE_STREAM_DIR)/gate/run.log); rtl=$$(grep "^PASS stream" $(GATE_STREAM_DIR)/rtl/run.log); \
	  echo "[gate-stream] $(GATE_STREAM_CASE): $${gate:-no PASS line} ($$wall s, $$((peak / 1024)) MB, status $$status)"; \
	  echo "[gate-stream] RTL run: $${rtl:-no PASS line}"; \
	  same=1; for name in $(GATE_STREAM_GOT); do \
	    if [ ! -s $(GATE_STREAM_DIR)/rtl/$$name.txt ]; then echo "[gate-stream] $$name.txt missing or empty in the RTL run"; same=0; \
	    elif ! cmp $(GATE_STREAM_DIR)/gate/$$name.txt $(GATE_STREAM_DIR)/rtl/$$name.txt; then \
	      echo "[gate-stream] $$name.txt differs from the RTL run"; same=0; fi; \
	  done; \
	  if [ "$$status" = 0 ] && [ -n "$$gate" ] && [ "$$gate" = "$$rtl" ] && [ $$same = 1 ]; then echo "PASS gate-stream $(GATE_STREAM_CASE)"; \
	  else tail -5 $(GATE_STREAM_DIR)/gate/run.log | sed 's/^/  /'; echo "FAIL gate-stream $(GATE_STREAM_CASE)"; exit 1; fi
	$(call gate_reset_x,stream)

# $(1) folder and target suffix, $(2) testbench, $(3) simulators whose logs
# must each end with a PASS line
define gate_verdict
fails=0; for sim in $(3); do \
	    line=$$(grep -E "^(PASS|FAIL) $(2) \(" $(GATE_DIR)/$(1)/$$sim.log); \
	    echo "[gate-$(1)] $$sim: $${line:-no result line}"; \
	    case "$$line" in PASS*) ;; *) fails=$$((fails+1)); grep "^FAIL" $(GATE_DIR)/$(1)/$$sim.log | head -5 ;; esac; \
	  done; \
	  if [ $$fails -eq 0 ]; then echo "PASS gate-$(1)"; else echo "FAIL gate-$(1)"; exit 1; fi
endef

# One clock-gated bank per clock pairing of the double column, with the
# platform's ICG model, against an enable flop in Icarus and in Verilator
GATE_CG_FILES := dv/gate/tb_cg_reg.sv dv/unit/dcol/tb_bx_clocks.sv rtl/erc_cg_reg.sv \
                 $(CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v $(CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v

.PHONY: gate-cg

gate-cg:
	@mkdir -p $(GATE_DIR)/cg
	iverilog -g2012 -DERC_ASAP7_CG -s tb_cg_reg -o $(GATE_DIR)/cg/icarus.vvp $(GATE_CG_FILES) \
	  > $(GATE_DIR)/cg/icarus_build.log 2>&1 || { tail -20 $(GATE_DIR)/cg/icarus_build.log; echo "FAIL gate-cg: Icarus build"; exit 1; }
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --x-assign unique \
	  --x-initial unique -DERC_ASAP7_CG -Mdir $(GATE_DIR)/cg/obj -o ../sim $(GATE_CG_FILES) --top-module tb_cg_reg \
	  > $(GATE_DIR)/cg/build.log 2>&1 || { tail -20 $(GATE_DIR)/cg/build.log; echo "FAIL gate-cg: Verilator build"; exit 1; }
	@vvp -n $(GATE_DIR)/cg/icarus.vvp > $(GATE_DIR)/cg/icarus.log 2>&1; \
	  $(GATE_DIR)/cg/sim $(RUNFLAGS) > $(GATE_DIR)/cg/verilator.log 2>&1; \
	  $(call gate_verdict,cg,tb_cg_reg,icarus verilator)

# Chains of three of every flip-flop of $(GATE_DFF_MODELS) against shift
# registers of the testbench, on those models in Verilator and on the
# platform's models in Icarus. Both must pass. The platform's models are also
# run in Verilator and only reported, because their asynchronous reset cell
# there releases a whole chain at the edge after the pin rises, which is why
# the Verilator builds replace it.
GATE_DFF_FILES := dv/gate/tb_dff_chain.sv $(CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v
GATE_DFF_VFLAGS := --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --top-module tb_dff_chain

.PHONY: gate-dff

gate-dff: $(GATE_DIR)/seq_no_dff.v
	@mkdir -p $(GATE_DIR)/dff
	$(VERILATOR) $(GATE_DFF_VFLAGS) -Mdir $(GATE_DIR)/dff/obj -o ../sim $(GATE_DFF_FILES) $< $(GATE_DFF_MODELS) \
	  > $(GATE_DIR)/dff/build.log 2>&1 || { tail -20 $(GATE_DIR)/dff/build.log; echo "FAIL gate-dff: Verilator build"; exit 1; }
	$(VERILATOR) $(GATE_DFF_VFLAGS) -Mdir $(GATE_DIR)/dff/obj_platform -o ../sim_platform $(GATE_DFF_FILES) \
	  $(GATE_SEQ_MODELS) > $(GATE_DIR)/dff/build_platform.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/dff/build_platform.log; echo "FAIL gate-dff: Verilator build of the platform models"; exit 1; }
	iverilog -g2012 -s tb_dff_chain -o $(GATE_DIR)/dff/icarus.vvp $(GATE_DFF_FILES) $(GATE_SEQ_MODELS) \
	  > $(GATE_DIR)/dff/icarus_build.log 2>&1 || { tail -20 $(GATE_DIR)/dff/icarus_build.log; echo "FAIL gate-dff: Icarus build"; exit 1; }
	@$(GATE_DIR)/dff/sim $(RUNFLAGS) > $(GATE_DIR)/dff/verilator.log 2>&1; \
	  vvp -n $(GATE_DIR)/dff/icarus.vvp > $(GATE_DIR)/dff/icarus.log 2>&1; \
	  $(GATE_DIR)/dff/sim_platform $(RUNFLAGS) > $(GATE_DIR)/dff/platform.log 2>&1; \
	  line=$$(grep -E "^(PASS|FAIL) tb_dff_chain \(" $(GATE_DIR)/dff/platform.log); \
	  echo "[gate-dff] platform models in Verilator, not judged: $${line:-no result line}"; \
	  grep "^\[tb_dff_chain\]" $(GATE_DIR)/dff/platform.log | sed 's/^/  /'; \
	  $(call gate_verdict,dff,tb_dff_chain,verilator icarus)

clean:
	rm -rf $(BUILD)
