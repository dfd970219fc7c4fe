# Dunite-MMSE build

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILD_DIR ?= build/work
JOBS ?= 2
SEED ?= 1
TEST_TIMEOUT ?= 900

TOP := dn_top
RTL_F := rtl/dn_rtl.f
SIZES := full layout

# Build sizes
PARAMS_full := NANT=32 NLAYER=8 NRB_MAX=273 EQ_ANT_PER_CYCLE=16 GRAM_MACS=32 FILT_MACS=64 INV_II=1 WHT_MACS=256 CINV_MACS=128
PARAMS_layout := NANT=8 NLAYER=4 NRB_MAX=25 EQ_ANT_PER_CYCLE=1 GRAM_MACS=1 FILT_MACS=1 INV_II=64 WHT_MACS=8 CINV_MACS=4

# Parameter-range sizes, named mNANTxNLAYERxNRB_MAX. They are linted and elaborated like the
# two sizes above and run only the top-level test lines that name them.
MATRIX := m8x2x25 m16x3x52 m16x4x106 m24x6x273 m32x8x106
PARAMS_m8x2x25 := NANT=8 NLAYER=2 NRB_MAX=25 EQ_ANT_PER_CYCLE=4 GRAM_MACS=4 FILT_MACS=4 INV_II=8 WHT_MACS=4 CINV_MACS=4
PARAMS_m16x3x52 := NANT=16 NLAYER=3 NRB_MAX=52 EQ_ANT_PER_CYCLE=8 GRAM_MACS=8 FILT_MACS=9 INV_II=4 WHT_MACS=16 CINV_MACS=8
PARAMS_m16x4x106 := NANT=16 NLAYER=4 NRB_MAX=106 EQ_ANT_PER_CYCLE=8 GRAM_MACS=8 FILT_MACS=16 INV_II=4 WHT_MACS=32 CINV_MACS=16
PARAMS_m24x6x273 := NANT=24 NLAYER=6 NRB_MAX=273 EQ_ANT_PER_CYCLE=8 GRAM_MACS=8 FILT_MACS=36 INV_II=2 WHT_MACS=72 CINV_MACS=24
PARAMS_m32x8x106 := NANT=32 NLAYER=8 NRB_MAX=106 EQ_ANT_PER_CYCLE=16 GRAM_MACS=32 FILT_MACS=64 INV_II=1 WHT_MACS=256 CINV_MACS=128
ALL_SIZES := $(SIZES) $(MATRIX)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
PYTHON ?= python3

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -f $(RTL_F)
SLANG_LINT := $(SLANG) -q -Wextra -Werror -f lint/slang.f --top $(TOP) -f $(RTL_F)

LINT_TARGETS := $(foreach s,$(ALL_SIZES),lint-verilator-$(s) lint-slang-$(s))
ELAB_TARGETS := $(foreach s,$(ALL_SIZES),elab-$(s))
# Unit bench folders, leaving out the includes they share
UNITS := $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/)))
FORMAL_FILES := $(sort $(wildcard formal/*/*.sby))

RUN_TESTS := $(PYTHON) scripts/run_tests.py --build $(BUILD_DIR)/test --jobs $(JOBS) \
	--seed $(SEED) --timeout $(TEST_TIMEOUT) \
	--full "$(PARAMS_full)" --layout "$(PARAMS_layout)" \
	$(foreach s,$(MATRIX),--matrix "$(s)=$(PARAMS_$(s))") $(if $(ONLY),--only "$(ONLY)")

# Pass a failed check named in dv/known_issues.txt (a name or glob) as known, fail any other
known_or_fail = name=$(1); \
	while read -r pattern reason; do \
		case "$$name" in $$pattern) echo "KNOWN $$name: $$reason"; exit 0;; esac; \
	done < dv/known_issues.txt; \
	echo "FAIL $$name"; exit 1

.PHONY: ci lint elab test test-top test-model coverage formal synth synth-layout synth-paths synth-top equiv pnr pnr-report pnr-hold pnr-corners \
	gate-x gate-sim mutants clean help \
	$(LINT_TARGETS) $(ELAB_TARGETS) $(addprefix test-,$(UNITS))

help:
	@echo "make ci          lint, elab, formal, coverage and mutants, as CI runs them"
	@echo "make lint        Verilator -Wall and slang at both build sizes"
	@echo "make elab        Yosys elaboration check at both build sizes"
	@echo "make test        every unit, model and top-level test"
	@echo "make test-UNIT   the tests in dv/unit/UNIT"
	@echo "make test-top    the top-level tests at both build sizes"
	@echo "                 ONLY=glob[,glob] limits any test target to matching names"
	@echo "make coverage    every test with line, branch and cover point coverage, and its report"
	@echo "make formal      every proof in formal/"
	@echo "make synth       ASAP7 synthesis at full size, unit by unit, with the worst paths"
	@echo "make synth-layout ASAP7 synthesis of the whole design at layout size"
	@echo "make synth-top   full-size dn_top timed with a timing model of each make synth unit"
	@echo "make equiv       eqy proof that the laid out parts equal the RTL of their layout runs and the delivered RTL"
	@echo "make pnr         ASAP7 layout at layout size, of one unit or part with PNR_UNIT=dn_UNIT[/PATH]"
	@echo "make pnr-report  layout pass check of the runs of PNR_UNIT"
	@echo "make pnr-hold    port hold after clock tree synthesis of the placed run of PNR_UNIT"
	@echo "make pnr-corners corner report of the finished run of PNR_UNIT written again"
	@echo "make gate-x      layout-size netlist leaves reset with known control outputs"
	@echo "make gate-sim    layout-size netlist runs one top-level traffic test"
	@echo "make mutants     the mutant table against its tests"

# Run every CI stage and report each one that failed. The proofs run beside lint and elab,
# and the tests run once, with coverage, for both their results and the coverage report.
ci:
	@failed=""; \
	$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target lint elab formal || failed="$$failed lint/elab/formal"; \
	$(MAKE) --no-print-directory coverage || failed="$$failed test/coverage"; \
	$(MAKE) --no-print-directory mutants || failed="$$failed mutants"; \
	if [ -n "$$failed" ]; then echo "ci: FAILED in$$failed"; exit 1; fi; \
	echo "ci: passed"

lint: $(LINT_TARGETS)
	@echo "lint: passed or known at sizes $(ALL_SIZES)"

$(foreach s,$(ALL_SIZES),lint-verilator-$(s)): lint-verilator-%:
	@echo "lint: verilator -Wall, $* size"
	$(VERILATOR_LINT) $(addprefix -G,$(PARAMS_$*)) || { $(call known_or_fail,lint/verilator/$*); }

$(foreach s,$(ALL_SIZES),lint-slang-$(s)): lint-slang-%:
	@echo "lint: slang, $* size"
	$(SLANG_LINT) $(foreach p,$(PARAMS_$*),-G $(p)) || { $(call known_or_fail,lint/slang/$*); }

elab: $(ELAB_TARGETS)
	@echo "elab: passed or known at sizes $(ALL_SIZES)"

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: yosys read_slang, $* size (log $(BUILD_DIR)/elab/$*.log)"
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
		-p 'read_slang -f $(RTL_F) --top $(TOP) $(foreach p,$(PARAMS_$*),-G $(p)); script scripts/elab_check.ys' \
		|| { sed -n '/^elab: undriven/,/^elab: end/p;/^elab: latches/,/^elab: end/p' $(BUILD_DIR)/elab/$*.log; \
		grep -iE 'warning|error' $(BUILD_DIR)/elab/$*.log | head -n 40; $(call known_or_fail,elab/$*); }

test:
	$(RUN_TESTS) --all

test-top:
	$(RUN_TESTS) --top

test-model:
	$(RUN_TESTS) --model

$(addprefix test-,$(UNITS)): test-%:
	$(RUN_TESTS) --unit $*

# Units of the coverage report, each the rtl/dn_UNIT*.sv files. dn_top.sv holds only
# instances and connections, so it has no line or branch point and is not a unit here.
COVER_UNITS := cfg slot seq hin cinv wht gram inv filt rx eq wbank out

# Run every test with coverage and report even when a test failed, then fail on either
coverage:
	@status=0; rm -f $(BUILD_DIR)/coverage/coverage_files.txt; \
	$(RUN_TESTS) --build $(BUILD_DIR)/coverage --coverage --all || status=1; \
	$(PYTHON) scripts/coverage_report.py --list $(BUILD_DIR)/coverage/coverage_files.txt \
		--merged $(BUILD_DIR)/coverage/merged.dat --units "$(COVER_UNITS)" || status=1; \
	exit $$status

# Run each proof from its own folder, where its file paths start
formal:
	@if [ -z "$(FORMAL_FILES)" ]; then echo "formal: no formal/*/*.sby found"; exit 1; fi
	@mkdir -p $(BUILD_DIR)/formal
	@failed=0; \
	for f in $(FORMAL_FILES); do \
		name=$$(basename $$(dirname $$f))_$$(basename $$f .sby); \
		echo "formal: $$f"; \
		if (cd $$(dirname $$f) && $(SBY) -f --prefix $(abspath $(BUILD_DIR))/formal/$$name $$(basename $$f)) \
			> $(BUILD_DIR)/formal/$$name.log 2>&1; then \
			sed -n 's#.*/formal/\([^]]*\)\] DONE (\(.*\))#formal:   \1 \2#p' $(BUILD_DIR)/formal/$$name.log; \
			echo "formal: $$f PASS"; \
		else \
			echo "formal: $$f FAIL (log $(BUILD_DIR)/formal/$$name.log)"; \
			tail -n 20 $(BUILD_DIR)/formal/$$name.log; \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: $$failed proof(s) did not pass"; exit 1; fi; \
	echo "formal: every proof passed"

# ASAP7 flow, never part of CI
ORFS_ARGS = -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(BUILD_DIR))/orfs DN_ROOT=$(CURDIR)
include syn/units.mk

# Check the unit list against the instances of dn_top, and the groups $(2) against the list
define unit_check
	@$(PYTHON) scripts/unit_list_check.py --label $(1) --filelist $(RTL_F) --groups "$(2)" $(DN_ALL_UNITS)
endef

# The whole full-size design does not fit the build machine's memory, so make synth runs the
# units in these groups one after another. dn_eq runs alone, because ABC was killed at 10 GB
# on the data path group with dn_eq in it.
SYNTH_GROUPS := cfg,slot,seq hin,rx,wbank,out gram eq inv filt cinv wht
space := $() $()
DN_SIZE ?= full
DN_TAG = dunite_$(DN_SIZE)$(if $(DN_UNITS),_$(subst $(space),_,$(strip $(DN_UNITS:dn_%=%))))

# Synthesize the unit groups $(1) one after another at size $(2), each with its worst paths
define synth_groups
	@for group in $(1); do \
		units=$$(echo $$group | tr , ' ' | sed 's/[a-z]\+/dn_&/g'); \
		echo "synth: $(2) size, units $$units"; \
		TMPDIR=/tmp $(MAKE) $(ORFS_ARGS) DN_SIZE=$(2) DN_UNITS="$$units" do-yosys-canonicalize do-yosys || exit 1; \
		$(MAKE) --no-print-directory synth-paths DN_SIZE=$(2) DN_UNITS="$$units" || exit 1; \
	done
endef

synth:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "synth: FLOW_HOME is not set"; exit 1; fi
	$(call unit_check,synth,$(SYNTH_GROUPS))
	$(call synth_groups,$(SYNTH_GROUPS),full)

# The whole design fits at layout size. DN_UNITS limits the run to some units, and
# LAYOUT_GROUPS (groups as in SYNTH_GROUPS) runs the groups one after another instead.
LAYOUT_GROUPS ?=

synth-layout:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "synth-layout: FLOW_HOME is not set"; exit 1; fi
	$(call unit_check,synth-layout,$(LAYOUT_GROUPS))
ifeq ($(strip $(LAYOUT_GROUPS)),)
	TMPDIR=/tmp $(MAKE) $(ORFS_ARGS) DN_SIZE=layout $(if $(DN_UNITS),DN_UNITS="$(DN_UNITS)") \
		do-yosys-canonicalize do-yosys
	$(MAKE) --no-print-directory synth-paths DN_SIZE=layout
else
	$(call synth_groups,$(LAYOUT_GROUPS),layout)
endif

# Report the worst setup paths of each unit from a synthesized netlist, and with
# UNIT_PAIRS=1 the worst path between every two units as well
UNIT_PAIRS ?=

synth-paths:
	@base=$(abspath $(BUILD_DIR))/orfs/results/asap7/$(DN_TAG)/base; \
	test -f $$base/1_2_yosys.v || { echo "synth-paths: no netlist in $$base"; exit 1; }; \
	libs=$$($(MAKE) -s $(ORFS_ARGS) DN_SIZE=$(DN_SIZE) print-LIB_FILES | sed 's/^LIB_FILES: //'); \
	echo "synth-paths: $(DN_TAG), report $(BUILD_DIR)/orfs/$(DN_TAG).paths"; \
	DN_LIBS="$$libs" DN_NETLIST=$$base/1_2_yosys.v DN_SDC=$$base/1_2_yosys.sdc DN_PATHS_PER_UNIT=5 \
		DN_ALL_UNITS="$(DN_ALL_UNITS)" DN_UNITS="$(DN_UNITS)" DN_UNIT_PAIRS=$(UNIT_PAIRS) sta -no_init -exit syn/unit_paths.tcl > $(BUILD_DIR)/orfs/$(DN_TAG).paths 2>&1; \
	grep -E '^(unit|path|pair|cells) ' $(BUILD_DIR)/orfs/$(DN_TAG).paths; \
	grep -q '^unit paths: done' $(BUILD_DIR)/orfs/$(DN_TAG).paths

# Time the full-size dn_top with a timing model of every unit, each extracted from the netlist
# of its make synth group, and report the worst path between every two units. A model is
# extracted again only when its netlist or one of its scripts is newer than the model. A unit
# without a netlist or model fails the target, after the other units are timed.
SYNTH_TOP_DIR = $(abspath $(BUILD_DIR))/orfs/synth_top
SYNTH_TOP_UNITS := $(filter-out slot,$(DN_ALL_UNITS:dn_%=%))

synth-top:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "synth-top: FLOW_HOME is not set"; exit 1; fi
	$(call unit_check,synth-top,$(SYNTH_GROUPS))
	@mkdir -p $(SYNTH_TOP_DIR)
	@results=$(abspath $(BUILD_DIR))/orfs/results/asap7; \
	netlist() { \
		for group in $(SYNTH_GROUPS); do \
			case ",$$group," in *,$$1,*) echo $$results/dunite_full_$$(echo $$group | tr , _)/base/1_2_yosys.v; return;; esac; \
		done; \
	}; \
	file=$$(netlist slot); \
	test -n "$$file" || { echo "synth-top: FAIL: dn_slot is in no group of SYNTH_GROUPS"; exit 1; }; \
	test -f $$file || { echo "synth-top: FAIL: no netlist $$file, run make synth"; exit 1; }; \
	libs=$$($(MAKE) -s $(ORFS_ARGS) DN_SIZE=full print-LIB_FILES | sed 's/^LIB_FILES: //'); \
	models=""; missing=""; \
	for unit in $(SYNTH_TOP_UNITS); do \
		file=$$(netlist $$unit); \
		if [ -z "$$file" ]; then \
			echo "synth-top: FAIL: dn_$$unit is in no group of SYNTH_GROUPS, so it has no model"; \
			missing="$$missing dn_$$unit"; continue; \
		fi; \
		if [ ! -f $$file ]; then \
			echo "synth-top: FAIL: no netlist $$file for dn_$$unit, run make synth"; \
			missing="$$missing dn_$$unit"; continue; \
		fi; \
		model=$(SYNTH_TOP_DIR)/dn_$$unit.lib; \
		if [ $$model -nt $$file ] && [ $$model -nt syn/unit_model.tcl ] && [ $$model -nt syn/sta_procs.tcl ] && [ -f $(SYNTH_TOP_DIR)/dn_$$unit.ports ]; then \
			echo "synth-top: dn_$$unit model is up to date"; models="$$models $$model"; continue; \
		fi; \
		rm -f $$model $(SYNTH_TOP_DIR)/dn_$$unit.ports; \
		echo "synth-top: dn_$$unit model from $$file (log $(SYNTH_TOP_DIR)/dn_$$unit.log)"; \
		status=0; \
		DN_LIBS="$$libs" DN_UNIT=dn_$$unit DN_NETLIST=$$file DN_PERIOD=$$(cat $$(dirname $$file)/clock_period.txt) \
			DN_MODEL=$$model /usr/bin/time -f "synth-top: dn_$$unit model %e s, peak %M KB" \
			sta -no_init -exit syn/unit_model.tcl > $(SYNTH_TOP_DIR)/dn_$$unit.log 2>&1 || status=$$?; \
		grep '^synth-top: ' $(SYNTH_TOP_DIR)/dn_$$unit.log || true; \
		if [ $$status -ne 0 ] || [ ! -s $$model ]; then \
			echo "synth-top: FAIL: no model of dn_$$unit (exit $$status)"; rm -f $$model; \
			missing="$$missing dn_$$unit"; continue; \
		fi; \
		models="$$models $$model"; \
	done; \
	file=$$(netlist slot); \
	echo "synth-top: dn_top from $$file (log $(SYNTH_TOP_DIR)/top.log)"; \
	status=0; \
	DN_LIBS="$$libs" DN_MODELS="$$models" DN_UNITS="$(SYNTH_TOP_UNITS)" DN_NETLIST=$$file \
		DN_SDC=syn/constraint.sdc /usr/bin/time -f "synth-top: dn_top %e s, peak %M KB" \
		sta -no_init -exit syn/top_paths.tcl 2>&1 | tee $(SYNTH_TOP_DIR)/top.log | grep --line-buffered -E '^(synth-top:|pair) ' \
		|| status=$${PIPESTATUS[0]}; \
	if [ -n "$$missing" ]; then echo "synth-top: FAIL, no model for$$missing"; exit 1; fi; \
	if [ $$status -ne 0 ]; then echo "synth-top: FAIL, timing of dn_top exited with $$status"; exit 1; fi; \
	grep -q '^synth-top: passed$$' $(SYNTH_TOP_DIR)/top.log

# Prove with eqy that the laid out parts equal the RTL of their layout runs, in two steps. The
# divide and steps sets prove the parts changed before release 1.0 equal to release 1.0: the
# rewritten divides against the revision before them, and the dn_inv parts that import the
# inverter step table against the revision before its shared routes. The release set proves the
# laid out units and parts that were not meant to change in function after release 1.0 equal
# to it in the working tree (or in EQUIV_GATE). Never part of CI.
EQUIV_DIVIDE_GOLD ?= 0b14b851d2c4b1c6106676b7aac7654e89ebce5d
EQUIV_STEPS_GOLD ?= ba0a2971b0d50a67b2f6ab3b65ab77712986be41
EQUIV_RELEASE ?= 512ff3566c3b13a232eb0f4664d30b5561619fd7
EQUIV_GATE ?=
EQUIV_SETS ?= divide steps release
EQUIV_PARTS ?=

equiv:
	@failed=""; \
	for set in $(EQUIV_SETS); do \
		case $$set in \
			divide) gold=$(EQUIV_DIVIDE_GOLD); gate=$(EQUIV_RELEASE);; \
			steps) gold=$(EQUIV_STEPS_GOLD); gate=$(EQUIV_RELEASE);; \
			release) gold=$(EQUIV_RELEASE); gate="$(EQUIV_GATE)";; \
			*) echo "equiv: unknown set $$set"; exit 2;; \
		esac; \
		echo "equiv: $$set set"; \
		PARAMS_layout="$(PARAMS_layout)" PARAMS_full="$(PARAMS_full)" JOBS=$(JOBS) EQUIV_PARTS="$(EQUIV_PARTS)" \
			syn/equiv/equiv.sh $$set $$gold $(BUILD_DIR)/equiv $$gate || failed="$$failed $$set"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv: FAIL in$$failed"; exit 1; fi; \
	echo "equiv: every set passed$(if $(strip $(EQUIV_PARTS)), for the parts of EQUIV_PARTS alone)"

# Lay out the unit PNR_UNIT at layout size, or the whole design when it is empty. PNR_UNIT
# can also name a part of a unit by instance path (dn_inv/u_xbar.g_unit[1].g_mul.u_mul2), and
# PNR_BLACKBOX names modules left out of the run. PNR_STEP=synth stops after synthesis.
PNR_UNIT ?=
PNR_BLACKBOX ?=
PNR_STEP ?= finish
NUM_CORES ?= 4
# Same run name rule as syn/config.mk
pnr_tag = $(subst $(space),_,$(strip $(patsubst dn_%,%,$(firstword $(subst /, ,$(1)))) \
	$(patsubst u_%,%,$(lastword $(subst ., ,$(word 2,$(subst /, ,$(1)))))) $(if $(strip $(PNR_BLACKBOX)),shell)))
PNR_TAGS = $(if $(strip $(PNR_UNIT)),$(foreach u,$(PNR_UNIT),dunite_layout_pnr_$(call pnr_tag,$(u))),dunite_layout)

pnr:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "pnr: FLOW_HOME is not set"; exit 1; fi
	@echo "pnr: layout size, $(if $(strip $(PNR_UNIT)),$(PNR_UNIT) as $(PNR_TAGS),whole design)"
	TMPDIR=/tmp $(MAKE) $(ORFS_ARGS) DN_SIZE=layout NUM_CORES=$(NUM_CORES) \
		$(if $(strip $(PNR_UNIT)),DN_PNR_UNIT='$(PNR_UNIT)' DN_PNR_BLACKBOX='$(PNR_BLACKBOX)') $(PNR_STEP)
	$(if $(filter finish,$(PNR_STEP)),$(MAKE) --no-print-directory pnr-report)

# Hold at the ports after clock tree synthesis of the placed run of PNR_UNIT, without repair, with
# the port delays from the ideal clock edge and from a flop clock pin
pnr-hold:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "pnr-hold: FLOW_HOME is not set"; exit 1; fi
	TMPDIR=/tmp $(MAKE) $(ORFS_ARGS) DN_SIZE=layout DN_PNR_UNIT='$(PNR_UNIT)' DN_PNR_BLACKBOX='$(PNR_BLACKBOX)' \
		NUM_CORES=1 RUN_SCRIPT=$(CURDIR)/syn/cts_hold.tcl RUN_LOG_NAME_STEM=cts_hold run

# Write the corner report of the finished run of PNR_UNIT again, with the current
# syn/corner_report.tcl, and check it
pnr-corners:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "pnr-corners: FLOW_HOME is not set"; exit 1; fi
	TMPDIR=/tmp $(MAKE) $(ORFS_ARGS) DN_SIZE=layout DN_PNR_UNIT='$(PNR_UNIT)' DN_PNR_BLACKBOX='$(PNR_BLACKBOX)' \
		NUM_CORES=1 RUN_SCRIPT=$(CURDIR)/syn/corner_rerun.tcl RUN_LOG_NAME_STEM=corners run
	$(MAKE) --no-print-directory pnr-report

# Check the routed runs of PNR_UNIT (one or more units) against the layout pass criteria
pnr-report:
	$(PYTHON) scripts/pnr_report.py --flow $(abspath $(BUILD_DIR))/orfs $(PNR_TAGS)

# Netlist checks on the layout-size netlist of make synth-layout, never part of CI
GATE_NETLIST ?= $(abspath $(BUILD_DIR))/orfs/results/asap7/dunite_layout/base/1_2_yosys.v
GATE_TEST ?= gran_l4
GATE_TIMEOUT ?= 14400
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

gate-x:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "gate-x: FLOW_HOME is not set"; exit 1; fi
	@test -f $(GATE_NETLIST) || { echo "gate-x: no netlist $(GATE_NETLIST), run make synth-layout"; exit 1; }
	@mkdir -p $(BUILD_DIR)/gate
	@echo "gate-x: compiling $(GATE_NETLIST) with Icarus Verilog (log $(BUILD_DIR)/gate/reset_build.log)"
	iverilog -g2012 -o $(BUILD_DIR)/gate/reset.vvp -s tb_gate_reset \
		$(wildcard $(ASAP7_CELLS)/asap7sc7p5t_*_RVT_*.v) $(ASAP7_CELLS)/empty.v syn/asap7_macros.sv \
		rtl/dn_pkg.sv $(GATE_NETLIST) dv/gate/tb_gate_reset.sv > $(BUILD_DIR)/gate/reset_build.log 2>&1 \
		|| { grep -v 'sorry: ifnone' $(BUILD_DIR)/gate/reset_build.log | head -n 40; exit 1; }
	@echo "gate-x: simulating (log $(BUILD_DIR)/gate/reset.log)"
	vvp -n $(BUILD_DIR)/gate/reset.vvp | tee $(BUILD_DIR)/gate/reset.log
	@grep -q '^gate-x: PASS$$' $(BUILD_DIR)/gate/reset.log

gate-sim:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "gate-sim: FLOW_HOME is not set"; exit 1; fi
	@test -f $(GATE_NETLIST) || { echo "gate-sim: no netlist $(GATE_NETLIST), run make synth-layout"; exit 1; }
	$(PYTHON) scripts/run_tests.py --build $(BUILD_DIR)/gate-sim --jobs 1 --seed $(SEED) \
		--timeout $(GATE_TIMEOUT) --layout "$(PARAMS_layout)" --top --only "gate/$(GATE_TEST)/layout" \
		--gate $(GATE_NETLIST) --cells $(ASAP7_CELLS)

# The mutant build of dn_hin/tb_dn_hin, which holds dn_cinv, compiles for over 600 s on one core
mutants:
	$(PYTHON) scripts/mutants_run.py --build $(BUILD_DIR)/mutants --table dv/mutants/table.tsv \
		--waivers dv/mutants/waivers.tsv --jobs $(JOBS) --timeout 1800

clean:
	rm -rf $(BUILD_DIR)
