BUILD := build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_TIMEOUT ?= 300
TESTS ?=

include tools/tools.mk

# whole-design builds as top:file-list pairs
BUILDS := gsk_toe:rtl/gsk_toe.f

UNITS := \
  feed_rx:gsk_feed_rx \
  dedup:gsk_dedup \
  exact:gsk_exact_table \
  sched:gsk_trigger_sched \
  build:gsk_order_build \
  tcp_tx:gsk_tcp_tx \
  retx:gsk_retx \
  tcp_rx:gsk_tcp_rx \
  mac_tx:gsk_mac_tx \
  host_if:gsk_host_if \
  risk:gsk_risk

LINT_WAIVERS := rtl/lint_waivers.vlt
SLANG_FLAGS := -Wextra -Werror
VERILATOR_LINT_FLAGS := --lint-only -Wall

comma := ,
BASE_INPUTS := rtl/gsk_pkg.sv,rtl/common.f

list_files = $(filter %.sv %.v,$(shell cat $(1)))
modules_in = $(shell sed -n 's/^module[[:space:]]\{1,\}\([A-Za-z0-9_]\{1,\}\).*/\1/p' $(1))
unit_name = $(firstword $(subst :, ,$(1)))
unit_top = $(lastword $(subst :, ,$(1)))
check_top = $(firstword $(subst :, ,$(1)))
check_inputs = $(subst $(comma), ,$(lastword $(subst :, ,$(1))))
input_args = $(foreach item,$(1),$(if $(filter %.f,$(item)),-f $(item),$(item)))

COMMON_TOPS := $(if $(wildcard rtl/common.f),$(call modules_in,$(call list_files,rtl/common.f)))
COMMON_CHECKS := $(foreach top,$(COMMON_TOPS),$(top):$(BASE_INPUTS))
UNIT_CHECKS := $(foreach unit,$(UNITS),$(if $(wildcard rtl/$(call unit_name,$(unit)).f),$(call unit_top,$(unit)):$(BASE_INPUTS)$(comma)rtl/$(call unit_name,$(unit)).f))
CHECKS := $(BUILDS) $(UNIT_CHECKS) $(COMMON_CHECKS)

.PHONY: all lint lint-waivers test elab model ci clean

all: ci

# lint

define lint_rule
.PHONY: lint-$(call check_top,$(1))
lint: lint-$(call check_top,$(1))
lint-$(call check_top,$(1)): lint-waivers
	@for input in $(call check_inputs,$(1)); do \
	  test -f $$$$input || { echo "error: $$$$input not found"; exit 1; }; \
	done
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) $(wildcard $(LINT_WAIVERS)) --top-module $(call check_top,$(1)) $(call input_args,$(call check_inputs,$(1)))
	$(SLANG) $(SLANG_FLAGS) --top $(call check_top,$(1)) $(call input_args,$(call check_inputs,$(1))) > $(BUILD)/lint/$(call check_top,$(1)).slang.log 2>&1 || { cat $(BUILD)/lint/$(call check_top,$(1)).slang.log; exit 1; }
endef

$(foreach check,$(CHECKS),$(eval $(call lint_rule,$(check))))

lint:
	@test -n "$(strip $(CHECKS))" || { echo "error: no build or unit file list to lint"; exit 1; }
	@echo "lint passed: $(foreach check,$(CHECKS),$(call check_top,$(check)))"

# every waiver sits in one file, each with a comment line above it
lint-waivers:
	@mkdir -p $(BUILD)/lint
	@awk 'function reason(line) { return line ~ /^[[:space:]]*\/\/[[:space:]]*[a-z]/ && line !~ /lint_o(n|ff)/ } \
	  function fail(file, line) { printf "error: %s:%d: waiver without a reason next to it\n", file, line; bad = 1 } \
	  FNR == 1 { if (pending) fail(pending_file, pending); previous = ""; pending = 0 } \
	  NF && pending { if (!reason($$0)) fail(FILENAME, pending); pending = 0 } \
	  /lint_off/ { if (!reason(previous)) { pending = FNR; pending_file = FILENAME } } \
	  NF { previous = $$0 } \
	  END { if (pending) fail(pending_file, pending); exit bad }' \
	  $(wildcard $(LINT_WAIVERS)) $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.v')

# tests

# every Verilator build of the tests is instrumented, so one run serves the tests and the coverage
COVER_BIND := gsk_toe=dv/coverage/cover.f tb_gsk_mac_tx=dv/coverage/mac_tx_cover.f
COVER_BIND_FLAGS := $(addprefix --cover-bind ,$(COVER_BIND))
TEST_FLAGS := --coverage --coverage-dir $(BUILD)/coverage $(COVER_BIND_FLAGS)

test:
	$(PYTHON) dv/scripts/run_tests.py -j $(JOBS) --sim $(SIM_RUN) --build $(BUILD)/tests $(TEST_FLAGS) $(TESTS)

# coverage of the last test run, refused when any Verilator test has no current data

.PHONY: coverage

coverage:
	@command -v verilator_coverage >/dev/null || { echo "error: verilator_coverage not found on PATH"; exit 1; }
	$(PYTHON) dv/coverage/report.py --data $(BUILD)/coverage $(COVER_BIND_FLAGS) --rst $(BUILD)/coverage/units.rst

# formal proofs, one folder each under formal/

FORMAL_PROOFS := retx_ring tcp_tx_state tcp_rx_table dedup_commit sched_queues sched_drain sched_take risk_exposure
FORMAL_LIMIT ?= 1800
# one or more proofs by name (PROOF or PROOF:TASK), run without the count of FORMAL_PROOFS
FORMAL_ONLY ?=
# FORMAL_PROOFS given on the command line runs those proofs alone, in the same way
formal_named = $(if $(strip $(FORMAL_ONLY)),$(FORMAL_ONLY),$(if $(filter command line,$(origin FORMAL_PROOFS)),$(FORMAL_PROOFS)))

.PHONY: formal

formal:
	$(PYTHON) dv/scripts/run_formal.py -j $(JOBS) --build $(BUILD)/formal --limit $(FORMAL_LIMIT) $(if $(strip $(formal_named)),--only $(formal_named),--expect $(FORMAL_PROOFS))

# elaboration in synthesis

define elab_rule
.PHONY: elab-$(call check_top,$(1))
elab: elab-$(call check_top,$(1))
elab-$(call check_top,$(1)):
	@mkdir -p $(BUILD)/elab
	$(ELAB_RUN) $(call check_top,$(1)) $(call check_inputs,$(1)) > $(BUILD)/elab/$(call check_top,$(1)).log 2>&1 || { cat $(BUILD)/elab/$(call check_top,$(1)).log; exit 1; }
endef

$(foreach check,$(CHECKS),$(eval $(call elab_rule,$(check))))

elab:
	@test -n "$(strip $(CHECKS))" || { echo "error: no build or unit file list to elaborate"; exit 1; }
	@echo "elab passed: $(foreach check,$(CHECKS),$(call check_top,$(check)))"

# synthesis at the slow corner, outside CI

include syn/synth.mk

SYNTH_UNITS := $(foreach unit,$(UNITS),$(if $(wildcard rtl/$(call unit_name,$(unit)).f),$(unit)))

define synth_rule
.PHONY: synth-$(call unit_name,$(1))
synth-$(call unit_name,$(1)):
	@echo "synthesis of $(call unit_top,$(1))"
	@$(SYNTH_ENV) $(SYNTH_RUN) $(call unit_top,$(1)) $(BUILD)/synth/$(call unit_name,$(1)) $(SYNTH_BASE) rtl/$(call unit_name,$(1)).f
endef

$(foreach unit,$(UNITS),$(eval $(call synth_rule,$(unit))))

# cells by submodule, with the hierarchy kept, at the product's sizes or with
# SYNTH_CELLS_DEFINES=GSK_LAYOUT_SIZES at the layout sizes
SYNTH_CELLS_DEFINES ?=

define synth_cells_rule
.PHONY: synth-cells-$(call unit_name,$(1))
synth-cells-$(call unit_name,$(1)):
	@echo "cells by module of $(call unit_top,$(1))"
	@$(SYNTH_ENV) SYNTH_DEFINES='$(SYNTH_DEFINES) $(SYNTH_CELLS_DEFINES)' $(SYNTH_CELLS_RUN) $(call unit_top,$(1)) \
	  $(BUILD)/synth-cells/$(call unit_name,$(1)) $(SYNTH_BASE) rtl/$(call unit_name,$(1)).f
endef

$(foreach unit,$(UNITS),$(eval $(call synth_cells_rule,$(unit))))

.PHONY: synth synth-units

synth-units: $(foreach unit,$(SYNTH_UNITS),synth-$(call unit_name,$(unit)))

ifneq ($(wildcard rtl/gsk_toe.f),)
synth:
	@echo "synthesis of gsk_toe"
	@$(SYNTH_ENV) SYNTH_MARGIN=$(SYNTH_FULL_MARGIN) $(SYNTH_RUN) gsk_toe $(BUILD)/synth/gsk_toe $(SYNTH_BASE) rtl/gsk_toe.f
else
synth: synth-units
	@echo "rtl/gsk_toe.f not found: synthesized the units only"
endif

# layout of each unit, outside CI

# Every unit is laid out at the product's sizes. A unit named in PNR_REDUCED
# is laid out at the layout sizes of gsk_pkg (GSK_LAYOUT_SIZES) instead, in
# build/pnr-quick, so such a run never replaces a full-size one. Each layout
# synthesizes its unit into its own folder, so make synth-UNIT keeps the
# product's sizes.
PNR_REDUCED ?=
PNR_QUICK_UNITS ?= dedup sched retx
PNR_THREADS ?= 3
PNR_JOBS ?= 1
PNR_TIMEOUT ?= 14400
PNR_UNITS ?= $(SYNTH_UNITS)
PNR_CONFIG := $(abspath pnr/config.mk)

pnr_reduced = $(filter $(call unit_name,$(1)),$(PNR_REDUCED))
pnr_size = $(if $(call pnr_reduced,$(1)),reduced,whole)
pnr_defines = $(SYNTH_DEFINES) $(if $(call pnr_reduced,$(1)),GSK_LAYOUT_SIZES)
pnr_root = $(BUILD)/$(if $(call pnr_reduced,$(1)),pnr-quick,pnr)
pnr_work = $(call pnr_root,$(1))/$(call unit_name,$(1))
equiv_work = $(BUILD)/$(if $(call pnr_reduced,$(1)),equiv-quick,equiv)/$(call unit_name,$(1))

define pnr_rule
.PHONY: pnr-$(call unit_name,$(1)) pnr-quick-$(call unit_name,$(1))
pnr-$(call unit_name,$(1)):
	@test -n "$(ROUTER_EXE)" || { echo "FAIL $(call unit_name,$(1)): the router is not on PATH"; exit 1; }
	@rm -rf $(call pnr_work,$(1)) && mkdir -p $(call pnr_work,$(1))
	@start=$$$$(date +%s); \
	$(SYNTH_ENV) SYNTH_DEFINES='$(call pnr_defines,$(1))' $(SYNTH_RUN) $(call unit_top,$(1)) $(call pnr_work,$(1))/synth \
	  $(SYNTH_BASE) rtl/$(call unit_name,$(1)).f > $(call pnr_work,$(1))/synth.log 2>&1 \
	  || { echo "FAIL $(call unit_name,$(1)): synthesis failed, see $(call pnr_work,$(1))/synth.log"; exit 1; }; \
	cd $(call pnr_work,$(1)) && timeout -k 60 $(PNR_TIMEOUT) $(MAKE) --no-print-directory -f $$(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$$$$PWD NUM_CORES=$(PNR_THREADS) OPENROAD_EXE=$(ROUTER_EXE) \
	  PNR_HOME=$(abspath pnr) PNR_UNIT=$(call unit_name,$(1)) PNR_TOP=$(call unit_top,$(1)) \
	  PNR_NETLIST=$$$$PWD/synth/$(call unit_top,$(1)).v \
	  PNR_SDC=$(abspath $(SYNTH_SDC)) finish > flow.log 2>&1; echo $$$$? > flow.status; \
	cd $(CURDIR) && $(PYTHON) pnr/check.py unit $(call unit_name,$(1)) $(call pnr_work,$(1)) \
	  $(call pnr_work,$(1))/synth/summary.txt --size $(call pnr_size,$(1)) --seconds $$$$(( $$$$(date +%s) - start ))

pnr-quick-$(call unit_name,$(1)):
	-@$(MAKE) --no-print-directory pnr-$(call unit_name,$(1)) PNR_REDUCED=$(call unit_name,$(1))
	-@test -f $(BUILD)/pnr-quick/$(call unit_name,$(1))/results/asap7/$(call unit_name,$(1))/base/6_final.v \
	  && $(MAKE) --no-print-directory equiv-$(call unit_name,$(1)) PNR_REDUCED=$(call unit_name,$(1))
	@$(PYTHON) pnr/check.py table $(BUILD)/pnr-quick $(call unit_name,$(1)) --size reduced
endef

$(foreach unit,$(UNITS),$(eval $(call pnr_rule,$(unit))))

# Every unit is laid out and checked for equivalence even when an earlier one
# fails, and the table at the end decides the exit code. The table of
# build/pnr fails every run that was not laid out whole.
.PHONY: pnr pnr-table pnr-quick pnr-quick-table

pnr:
	@test -z "$(strip $(PNR_REDUCED))" || { echo "error: make pnr lays out every unit whole, use make pnr-quick for the layout sizes"; exit 1; }
	@echo $(foreach unit,$(PNR_UNITS),$(call unit_name,$(unit))) | tr ' ' '\n' \
	  | xargs -P $(PNR_JOBS) -I UNIT sh -c '$(MAKE) --no-print-directory pnr-UNIT; \
	    test -f $(BUILD)/pnr/UNIT/results/asap7/UNIT/base/6_final.v && $(MAKE) --no-print-directory equiv-UNIT; true'
	@$(MAKE) --no-print-directory pnr-table

pnr-table:
	@$(PYTHON) pnr/check.py table $(BUILD)/pnr $(foreach unit,$(PNR_UNITS),$(call unit_name,$(unit))) --size whole

pnr-quick:
	@echo $(PNR_QUICK_UNITS) | tr ' ' '\n' \
	  | xargs -P $(PNR_JOBS) -I UNIT sh -c '$(MAKE) --no-print-directory pnr-UNIT PNR_REDUCED=UNIT; \
	    test -f $(BUILD)/pnr-quick/UNIT/results/asap7/UNIT/base/6_final.v \
	    && $(MAKE) --no-print-directory equiv-UNIT PNR_REDUCED=UNIT; true'
	@$(MAKE) --no-print-directory pnr-quick-table

pnr-quick-table:
	@$(PYTHON) pnr/check.py table $(BUILD)/pnr-quick $(PNR_QUICK_UNITS) --size reduced

# equivalence of each routed unit with its sources, outside CI

define equiv_rule
.PHONY: equiv-$(call unit_name,$(1))
equiv-$(call unit_name,$(1)):
	@rm -f $(call pnr_work,$(1))/equiv.status
	@test -d $(call pnr_work,$(1)) || { echo "FAIL $(call unit_name,$(1)) equivalence: no layout, run make pnr-$(call unit_name,$(1))"; exit 1; }
	@$(SYNTH_ENV) SYNTH_DEFINES='$(call pnr_defines,$(1))' $(EQUIV_RUN) $(call unit_top,$(1)) \
	  $(call pnr_work,$(1))/results/asap7/$(call unit_name,$(1))/base/6_final.v \
	  $(call pnr_work,$(1))/synth/stages $(call equiv_work,$(1)) \
	  $(SYNTH_BASE) rtl/$(call unit_name,$(1)).f > $(call pnr_work,$(1))/equiv.log 2>&1; \
	  status=$$$$?; echo $$$$status > $(call pnr_work,$(1))/equiv.status; \
	  if [ $$$$status -eq 0 ]; then echo "PASS $(call unit_name,$(1)) equivalence: $$$$(tail -n 1 $(call pnr_work,$(1))/equiv.log)"; \
	  else echo "FAIL $(call unit_name,$(1)) equivalence: $$$$(tail -n 1 $(call pnr_work,$(1))/equiv.log)"; exit 1; fi
endef

$(foreach unit,$(UNITS),$(eval $(call equiv_rule,$(unit))))

.PHONY: equiv

equiv:
	@failed=""; \
	for unit in $(foreach unit,$(PNR_UNITS),$(call unit_name,$(unit))); do \
	  $(MAKE) --no-print-directory equiv-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv failed:$$failed"; exit 1; fi; \
	echo "equiv passed"

# gate-level checks of the full-design netlist of make synth, outside CI

GATE_NETLIST := $(BUILD)/synth/gsk_toe/gsk_toe.v
GATE_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LOGIC_MODELS := $(addprefix $(GATE_MODELS)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GATE_TEST ?= tc_basic_sf_sim

.PHONY: gate gate-test gate-xstart gate-netlist

gate-netlist:
	@test -f $(GATE_NETLIST) || { echo "error: $(GATE_NETLIST) not found, run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/gate

# The flip-flop models of the kit are tables that Verilator does not run, so
# the test takes the platform's plain flip-flops instead.
gate-test: gate-netlist
	@printf '%s\n' $(GATE_LOGIC_MODELS) $(GATE_MODELS)/dff.v $$(cat syn/macros/macros.f) \
	  $(abspath $(GATE_NETLIST)) > $(BUILD)/gate/netlist.f
	@awk -v test=$(GATE_TEST) '$$1 == test { $$1 = test "_gate"; $$4 = "$(BUILD)/gate/netlist.f"; print }' \
	  dv/tests.list > $(BUILD)/gate/tests.list
	@test -s $(BUILD)/gate/tests.list || { echo "FAIL $(GATE_TEST)_gate: $(GATE_TEST) not in dv/tests.list"; exit 1; }
	@: > $(BUILD)/gate/known.rst
	@taskset -c 0-$$(( $(PNR_THREADS) - 1 )) $(PYTHON) dv/scripts/run_tests.py --list $(BUILD)/gate/tests.list \
	  --known $(BUILD)/gate/known.rst --build $(BUILD)/gate/tests --sim $(SIM_RUN) --timeout-scale 4 \
	  > $(BUILD)/gate/test.log 2>&1; status=$$?; tail -n 3 $(BUILD)/gate/test.log; \
	  if [ $$status -eq 0 ]; then echo "PASS gsk_toe $(GATE_TEST)_gate"; else echo "FAIL gsk_toe $(GATE_TEST)_gate"; exit 1; fi

gate-xstart: gate-netlist
	@printf '%s\n' $(GATE_LOGIC_MODELS) $(GATE_MODELS)/asap7sc7p5t_SEQ_RVT_TT_220101.v $$(cat syn/macros/macros.f) \
	  $(abspath $(GATE_NETLIST)) syn/gate/tb_gsk_toe_xstart.sv > $(BUILD)/gate/xstart.f
	@$(SIM_RUN) gate $(BUILD)/gate/xstart tb_gsk_toe_xstart 1 $(PNR_THREADS) -f $(BUILD)/gate/xstart.f \
	  > $(BUILD)/gate/xstart.log 2>&1; status=$$?; \
	  if [ $$status -eq 0 ] && grep -q '^PASS x-start' $(BUILD)/gate/xstart.log && ! grep -q '^FAIL' $(BUILD)/gate/xstart.log; then \
	    echo "PASS gsk_toe x-start"; \
	  else \
	    grep -E '^(FAIL|cycle)' $(BUILD)/gate/xstart.log | head -n 11; \
	    echo "FAIL gsk_toe x-start (exit $$status), see $(BUILD)/gate/xstart.log"; exit 1; \
	  fi

gate:
	@failed=""; \
	for target in gate-test gate-xstart; do \
	  $(MAKE) --no-print-directory $$target || failed="$$failed $$target"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate failed:$$failed"; exit 1; fi; \
	echo "gate passed"

# Synthesis times setup only, so the netlist of make synth is timed for hold
# at the fast corner by the router's timer, with the same ideal clock. Hold
# into macro write data and into the block outputs is reported apart and left
# to layout (syn/hold.tcl).
.PHONY: synth-check

synth-check:
	@test -f $(BUILD)/synth/gsk_toe/summary.txt || { echo "FAIL gsk_toe synthesis: no summary, run make synth first"; exit 1; }
	@test -n "$(ROUTER_EXE)" || { echo "FAIL gsk_toe synthesis: the router is not on PATH"; exit 1; }
	@HOLD_LIBS='$(SYNTH_FAST_LIBS)' HOLD_NETLIST=$(BUILD)/synth/gsk_toe/gsk_toe.v HOLD_TOP=gsk_toe \
	  HOLD_SDC=$(SYNTH_SDC) $(ROUTER_EXE) -exit syn/hold.tcl > $(BUILD)/synth/gsk_toe/hold.log 2>&1 \
	  || { echo "FAIL gsk_toe synthesis: hold timing did not run, see $(BUILD)/synth/gsk_toe/hold.log"; exit 1; }
	@setup=$$(awk '$$1 == "worst_slack_ps" { print $$2 }' $(BUILD)/synth/gsk_toe/summary.txt); \
	hold=$$(awk '$$1 == "worst_hold_slack_ps" { print $$2 }' $(BUILD)/synth/gsk_toe/hold.log); \
	macro=$$(awk '$$1 == "macro_data_hold_slack_ps" { print $$2 }' $(BUILD)/synth/gsk_toe/hold.log); \
	outputs=$$(awk '$$1 == "block_output_hold_slack_ps" { print $$2 }' $(BUILD)/synth/gsk_toe/hold.log); \
	if [ -z "$$setup" ] || [ -z "$$hold" ] || [ -z "$$macro" ] || [ -z "$$outputs" ]; then echo "FAIL gsk_toe synthesis: slack not found"; exit 1; fi; \
	line="gsk_toe setup at the slow corner $$setup ps, hold at the fast corner $$hold ps"; \
	line="$$line, left to layout: macro write data $$macro ps, block outputs $$outputs ps"; \
	if awk -v s=$$setup -v h=$$hold 'BEGIN { exit !(s >= 0 && h >= 0) }'; then echo "PASS $$line"; \
	else echo "FAIL $$line"; grep '^hold_path' $(BUILD)/synth/gsk_toe/hold.log; exit 1; fi

# protocol models, outside CI

# every configuration of the protocol models, each run limited to MODEL_TIMEOUT seconds
.PHONY: model

model:
	MODEL_TIME_LIMIT=$(MODEL_TIMEOUT) dv/model/run_models.sh $(BUILD)/model

# planted faults

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/mutate.py run -j $(JOBS)

# continuous integration

ci:
	@failed=""; \
	for target in lint test elab coverage formal mutants; do \
	  $(MAKE) --no-print-directory $$target || failed="$$failed $$target"; \
	done; \
	if [ -n "$$failed" ]; then echo "ci failed:$$failed"; exit 1; fi; \
	echo "ci passed"

clean:
	rm -rf $(BUILD) obj_dir
