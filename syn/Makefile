# Synthesis and layout of Mellen-OLT with the OpenROAD flow on ASAP7

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

TOP ?= mo_top
JOBS ?= 4
# Units laid out side by side by make pnr without a unit
PNR_PARALLEL ?= 1
# LIST picks the build: tdma (rtl/mo_tdma.f) or ofdma (rtl/mo_ofdma.f)
LIST ?= tdma
BUILD := $(ROOT)/build/syn/$(TOP)$(if $(filter-out tdma,$(LIST)),_$(LIST))
MACRO_MODELS := $(wildcard $(ROOT)/rtl/macros/*.sv)

# The flow runs from the build folder and keeps every output there
FLOW = $(MAKE) --no-print-directory -C $(BUILD) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk TOP=$(TOP) LIST=$(LIST) NUM_CORES=$(JOBS) \
  WORK_HOME=$(BUILD) RESULTS_DIR=$(BUILD)/results LOG_DIR=$(BUILD)/logs \
  REPORTS_DIR=$(BUILD)/reports OBJECTS_DIR=$(BUILD)/objects

# Run one flow step quietly, with the tail of its log on failure
define run_flow
log=$(BUILD)/logs/flow_$(1).log; \
if ! $(FLOW) $(1) >$$log 2>&1; then \
  tail -n 40 $$log; echo "$(2) $(TOP): flow step $(1) FAILED (log in $$log)"; exit 1; \
fi
endef

# Timing runs outside the flow take its variables from the file that make vars
# writes. That file gives SCRIPTS_DIR relative to the flow folder, so it is
# made absolute again.
FLOW_ENV = $(FLOW) vars >$(BUILD)/logs/vars.log 2>&1 || { tail -n 20 $(BUILD)/logs/vars.log; exit 1; }; \
  set -a; source $(BUILD)/objects/vars.sh; set +a; export SCRIPTS_DIR=$(FLOW_HOME)/scripts

# Layout partition. The whole top is past 250,000 cells, so it is laid out
# unit by unit, and the timeline (67,074 cells) stage by stage. The OFDMA
# build adds the allocator and its RTT arbiter and lays out again every unit
# whose VARIANT parameter changes its logic.
PNR_UNITS_tdma := mo_config_tables mo_gate_builder mo_registration mo_dba mo_burst_monitor \
  mo_timeline_place_walker mo_timeline_output mo_timeline_release_path mo_timeline_lead \
  mo_timeline_release_walker mo_timeline_place mo_timeline_length mo_timeline_input \
  mo_statistics mo_registers mo_us_parser mo_ranging mo_ds_mux mo_time_base
PNR_UNITS_ofdma := mo_ofdma_allocator mo_ofdma_rtt_arbiter \
  $(shell grep -l -E 'parameter +variant_e +VARIANT' $(addprefix $(ROOT)/rtl/,$(addsuffix .sv,$(PNR_UNITS_tdma))) \
  | xargs -r -n1 basename | sed 's/\.sv$$//')

.PHONY: help synth pnr check-flow

help:
	@echo "Targets:"
	@echo "  synth  synthesis, then timing at the WC and BC corners before placement"
	@echo "  pnr    the flow through detailed routing, then the routed checks, for one unit or"
	@echo "         for every unit of the layout partition when TOP is mo_top (outside CI)"
	@echo "Variables: TOP=$(TOP) (mo_top or one unit) LIST=$(LIST) (tdma or ofdma) JOBS=$(JOBS)"
	@echo "  PNR_PARALLEL=$(PNR_PARALLEL) (units laid out side by side for TOP=mo_top)"
	@echo "Everything is written to build/syn/<TOP>/, or build/syn/<TOP>_ofdma/ for LIST=ofdma"

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must point at the flow folder of OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(BUILD)/logs
	@first=$(BUILD)/results/1_1_yosys_canonicalize.rtlil; \
	if [ -e $$first ] && [ $(SYN_DIR)/config.mk -nt $$first ]; then \
	  echo "config.mk changed after the run in build/syn/$(notdir $(BUILD)); remove that folder first"; exit 1; \
	fi

# Yosys keeps the frontend messages out of its log, so slang reads the same
# files first and shows any elaboration error in full
synth: check-flow
	@$(FLOW_ENV); \
	params=$${VERILOG_TOP_PARAMS:+$$(printf -- '-G %s=%s ' $$VERILOG_TOP_PARAMS)}; \
	if ! slang -q $$VERILOG_DEFINES $$params --top $(TOP) $$(printf -- '-I %s ' $$VERILOG_INCLUDE_DIRS) \
	    $$VERILOG_FILES $(MACRO_MODELS) >$(BUILD)/logs/slang.log 2>&1; then \
	  head -n 40 $(BUILD)/logs/slang.log; echo "synth $(TOP): elaboration FAILED"; exit 1; \
	fi
	@$(call run_flow,synth,synth)
	@cells=$$(awk '$$NF == "cells" && $$1 ~ /^[0-9]+$$/ { print $$1; exit }' \
	  $(BUILD)/reports/synth_stat.txt); \
	test -n "$$cells" || { echo "synth $(TOP): no cell count in synth_stat.txt"; exit 1; }; \
	echo "synth $(TOP): $$cells cells"
	@rm -f $(BUILD)/reports/synth_timing.txt $(BUILD)/reports/synth_timing.rpt
	@$(FLOW_ENV); \
	status=0; \
	sta -no_init -no_splash -exit $(SYN_DIR)/synth_timing.tcl \
	  >$(BUILD)/logs/synth_timing.log 2>&1 || status=$$?; \
	if [ -s $(BUILD)/reports/synth_timing.txt ]; then cat $(BUILD)/reports/synth_timing.txt; fi; \
	if [ $$status -ne 0 ] || ! grep -q '^timing: met' $(BUILD)/reports/synth_timing.txt 2>/dev/null; then \
	  grep -E '^(Error|\[ERROR)' $(BUILD)/logs/synth_timing.log || true; \
	  echo "synth $(TOP): FAILED (paths in build/syn/$(TOP)/reports/synth_timing.rpt)"; exit 1; \
	fi; \
	echo "synth $(TOP): passed"

ifeq ($(TOP),mo_top)
# Every unit runs even when another fails. Each unit's output goes to
# build/syn/pnr_<list>/<unit>.log, whose last line is its result.
PNR_LOGS := $(ROOT)/build/syn/pnr_$(LIST)

pnr:
	@test -n "$(PNR_UNITS_$(LIST))" || { echo "pnr: no layout partition for LIST=$(LIST)"; exit 1; }
	@mkdir -p $(PNR_LOGS)
	@$(MAKE) --no-print-directory -j$(PNR_PARALLEL) $(addprefix pnr-unit/,$(PNR_UNITS_$(LIST)))
	@failed=0; \
	for unit in $(PNR_UNITS_$(LIST)); do \
	  result=$$(tail -n 1 $(PNR_LOGS)/$$unit.log 2>/dev/null || true); \
	  [ "$$result" = "pnr $$unit: passed" ] || failed=1; \
	  echo "$${result:-pnr $$unit: FAILED (no result)}"; \
	done; \
	if [ $$failed -ne 0 ]; then echo "pnr $(LIST): FAILED"; exit 1; fi; \
	echo "pnr $(LIST): every unit passed"

pnr-unit/%:
	@$(MAKE) --no-print-directory TOP=$* LIST=$(LIST) JOBS=$(JOBS) pnr >$(PNR_LOGS)/$*.log 2>&1 || true
	@echo "$$(tail -n 1 $(PNR_LOGS)/$*.log)"
else
pnr: check-flow
	@$(call run_flow,route,pnr)
	@rm -f $(BUILD)/reports/route_check.txt
	@$(FLOW_ENV); \
	status=0; \
	openroad -no_init -no_splash -threads $(JOBS) -exit $(SYN_DIR)/route_check.tcl \
	  >$(BUILD)/logs/route_check.log 2>&1 || status=$$?; \
	if [ -s $(BUILD)/reports/route_check.txt ]; then cat $(BUILD)/reports/route_check.txt; fi; \
	if [ $$status -ne 0 ] || ! grep -q '^routed: passed' $(BUILD)/reports/route_check.txt 2>/dev/null; then \
	  grep -E '^(Error|\[ERROR)' $(BUILD)/logs/route_check.log || true; \
	  echo "pnr $(TOP): FAILED (log in build/syn/$(TOP)/logs/route_check.log)"; exit 1; \
	fi; \
	echo "pnr $(TOP): passed"
endif
