# ============================================================================
# Makefile : Headland-DFE build, lint and test targets
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

JOBS        ?= $(shell nproc)
SEED        ?= 1
WAVES_ARGS  ?= build/waves
MODEL_ARGS  ?= build/waves/nr100q256_nr40qpsk build/waves/nr40q256_nr40qpsk
FLOW_HOME   ?= /opt/orfs/flow

TOP         := hld_dfe_top
RTL_LIST    := rtl/hld_dfe.f
CHK_LIST    := dv/checkers/checkers.f
MACRO_DEF   := HLD_ASAP7_MACROS
MACRO_MODELS := dv/models/fakeregfile_128x64.v dv/models/fakeram7_2048x39.v

# .v files are read as Verilog-2005, the bound checkers as SystemVerilog
VERILATOR_LINT := verilator --lint-only -Wall +1364-2005ext+v --top-module $(TOP)
SLANG_LINT     := slang -Werror --top $(TOP)

export JOBS SEED WAVES_ARGS MODEL_ARGS

.PHONY: all lint lint-behavioural lint-macros lint-checkers test coverage elab mutants synth pnr pnr-unit pnr-lint lint-pnr clean formal \
        gls gls-reset

all: lint test elab

# ============================================================================
# Lint
# ============================================================================

lint: lint-behavioural lint-macros lint-checkers

lint-behavioural:
	$(VERILATOR_LINT) -f $(RTL_LIST)
	$(SLANG_LINT) -f $(RTL_LIST)

lint-macros:
	$(VERILATOR_LINT) +define+$(MACRO_DEF) -f $(RTL_LIST) $(MACRO_MODELS)
	$(SLANG_LINT) -D $(MACRO_DEF) -f $(RTL_LIST) $(MACRO_MODELS)

lint-checkers:
	$(VERILATOR_LINT) --assert -f $(RTL_LIST) -f $(CHK_LIST)
	$(SLANG_LINT) -f $(RTL_LIST) -f $(CHK_LIST)

# ============================================================================
# Tests
# ============================================================================

test:
	bash scripts/run_tests.sh

# the same suite with coverage counters, failing as test does
coverage:
	bash scripts/run_coverage.sh

# ============================================================================
# Elaboration checks
# ============================================================================

elab:
	mkdir -p build/elab
	rm -f build/elab/*.log
	@if ! yosys -l build/elab/elab.log -s scripts/elab.ys > /dev/null 2>&1; then \
	    echo "elab: failed, see build/elab/elab.log"; \
	    if [[ -f build/elab/check.log ]]; then \
	        echo "  latches          $$(grep -c . build/elab/latches.log)"; \
	        echo "  logic loops      $$(grep -c 'found logic loop' build/elab/check.log)"; \
	        echo "  undriven         $$(grep -c 'is used but has no driver' build/elab/check.log)"; \
	        echo "  multiple driven  $$(grep -c 'multiple conflicting drivers' build/elab/check.log)"; \
	    fi; \
	    grep -m 3 '^ERROR' build/elab/elab.log; \
	    exit 1; \
	fi
	@echo "elab: no latch, logic loop, undriven or multiply driven net"

# ============================================================================
# Mutants
# ============================================================================

mutants:
	bash scripts/run_mutants.sh

# ============================================================================
# Formal proofs
# ============================================================================

formal:
	JOBS=2 bash scripts/run_formal.sh

# ============================================================================
# Synthesis
# ============================================================================

SYN_WORK    := $(CURDIR)/build/syn
SYN_REPORTS := $(SYN_WORK)/reports/asap7/hld_dfe/base
SYN_LOGS    := $(SYN_WORK)/logs/asap7/hld_dfe/base
SYN_FLOW    := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               WORK_HOME=$(SYN_WORK) HLD_SRC=$(SYN_WORK)/src

synth:
	rm -rf $(SYN_WORK)
	mkdir -p $(SYN_WORK)/src
	cp -r rtl $(SYN_WORK)/src/
	$(SYN_FLOW) synth
	@test -f $(SYN_LOGS)/1_2_yosys.log || { echo "synth: no Yosys log"; exit 1; }
	@if grep -q 'is used but has no driver' $(SYN_LOGS)/1_2_yosys.log; then \
	    grep 'is used but has no driver' $(SYN_LOGS)/1_2_yosys.log; \
	    echo "synth: the netlist has undriven nets"; exit 1; fi
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report_synth.tcl RUN_LOG_NAME_STEM=1_3_report
	@echo "synth: cells and area of each module (um^2), the first row for the whole design"
	@awk '/=== design hierarchy ===/ { on = 1 } on && /^$$/ { blank++ } \
	    on && blank < 2 { print } blank >= 2 { exit }' $(SYN_REPORTS)/synth_stat.txt
	@echo "synth: worst paths before placement, reset port excluded"
	@cat $(SYN_REPORTS)/synth_paths_summary.rpt
	@echo "synth: worst setup slack per unit (ps)"
	@cat $(SYN_REPORTS)/synth_unit_slack.rpt
	@echo "synth: worst path of each unit in $(SYN_REPORTS)/synth_unit_paths.rpt"

# ============================================================================
# Layout
# ============================================================================

# Each unit of syn/pnr_units.mk is laid out on its own (floorplan to
# routing) from a copy of the sources in build/pnr/<unit>/src, so edits
# made during a run do not reach it. PNR_UNITS selects a subset; run under
# taskset with NUM_CORES to bound the cores.
include syn/pnr_units.mk
PNR_UNITS   ?= $(PNR_ALL_UNITS)
PNR_WORK    := $(CURDIR)/build/pnr

pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	python3 scripts/pnr_report.py $(addprefix $(PNR_WORK)/,$(PNR_UNITS)) || status=1; \
	exit $$status

# Verilator lint of each unit as its own top, with the macros and the size
# defines of its layout, so a reduced configuration elaborates cleanly
pnr_lint_defines = $(addprefix +define+,$(filter-out -D,$(PNR_DEFINES_$(1))))

lint-pnr:
	@for unit in $(PNR_UNITS); do \
	    echo "lint-pnr: $$unit"; \
	    $(MAKE) --no-print-directory pnr-lint PNR_UNIT=$$unit || exit 1; \
	done

pnr-lint:
	@test -n "$(PNR_TOP_$(PNR_UNIT))" || { echo "pnr: unknown unit '$(PNR_UNIT)'"; exit 1; }
	verilator --lint-only -Wall +1364-2005ext+v --top-module $(PNR_TOP_$(PNR_UNIT)) \
	    +define+$(MACRO_DEF) $(call pnr_lint_defines,$(PNR_UNIT)) -f $(RTL_LIST) $(MACRO_MODELS)

pnr-unit: pnr-lint
	rm -rf $(PNR_WORK)/$(PNR_UNIT)
	mkdir -p $(PNR_WORK)/$(PNR_UNIT)/src
	cp -r rtl syn scripts $(PNR_WORK)/$(PNR_UNIT)/src/
	@echo "pnr: $(PNR_UNIT) ($(PNR_TOP_$(PNR_UNIT)) $(PNR_DEFINES_$(PNR_UNIT))), log $(PNR_WORK)/$(PNR_UNIT)/flow.log"
	@env -u HLD_SRC TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) \
	    DESIGN_CONFIG=$(PNR_WORK)/$(PNR_UNIT)/src/syn/config.mk \
	    WORK_HOME=$(PNR_WORK)/$(PNR_UNIT) HLD_TOP=$(PNR_TOP_$(PNR_UNIT)) \
	    HLD_UNIT_DEFINES="$(PNR_DEFINES_$(PNR_UNIT))" $(PNR_VARS_$(PNR_UNIT)) \
	    finish > $(PNR_WORK)/$(PNR_UNIT)/flow.log 2>&1 \
	    || { echo "pnr: $(PNR_UNIT) failed, see $(PNR_WORK)/$(PNR_UNIT)/flow.log"; \
	         tail -5 $(PNR_WORK)/$(PNR_UNIT)/flow.log; exit 1; }

# ============================================================================
# Gate-level simulation
# ============================================================================

# Without GLS_UNIT the checks take the whole-design netlist of make synth,
# with it the routed netlist of that unit's layout. NETLIST names another.
GLS_UNIT    ?=
GLS_TEST    ?= reg_access
GLS_SEED    ?= 1
NETLIST     ?=
GLS_ENV     := NETLIST=$(NETLIST) GLS_SEED=$(GLS_SEED) GLS_TEST=$(GLS_TEST) FLOW_HOME=$(FLOW_HOME)
GLS_DEFINES ?= $(PNR_DEFINES_$(GLS_UNIT))
# flow settings of the unit's layout, for its top parameters
GLS_VARS    ?= $(PNR_VARS_$(GLS_UNIT))
GLS_UNIT_ENV = GLS_UNIT=$(GLS_UNIT) GLS_TOP=$(PNR_TOP_$(GLS_UNIT)) GLS_DEFINES="$(GLS_DEFINES)" \
               GLS_VARS='$(GLS_VARS)'

gls:
ifeq ($(GLS_UNIT),)
	$(GLS_ENV) bash scripts/gls_top.sh compare
else
	@test -n "$(PNR_TOP_$(GLS_UNIT))" || { echo "gls: unknown unit '$(GLS_UNIT)'"; exit 1; }
	$(GLS_ENV) $(GLS_UNIT_ENV) bash scripts/gls_unit.sh compare
endif

gls-reset:
ifeq ($(GLS_UNIT),)
	$(GLS_ENV) bash scripts/gls_top.sh reset
else
	@test -n "$(PNR_TOP_$(GLS_UNIT))" || { echo "gls: unknown unit '$(GLS_UNIT)'"; exit 1; }
	$(GLS_ENV) $(GLS_UNIT_ENV) bash scripts/gls_unit.sh reset
endif

clean:
	rm -rf build
