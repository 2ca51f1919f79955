# Mellen-OLT lint, test and elaboration

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

BUILD_DIR := build
NPROC := $(shell nproc 2>/dev/null || echo 4)
TOP := mo_top

# Shipped builds and the macro models that stand in for the ASAP7 RAMs
FILE_LISTS := $(wildcard rtl/mo_tdma.f rtl/mo_ofdma.f)
MACRO_MODELS := $(sort $(wildcard rtl/macros/*.sv))
MACROS := $(basename $(notdir $(MACRO_MODELS)))
VERILATOR_CONFIG := rtl/lint/verilator.vlt
KNOWN_ISSUES := dv/known_issues.txt

# Simulation
VERILATOR_JOBS ?= 2
SIM_SEED ?= 1
SIM_TIMEOUT ?= 600
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -j $(VERILATOR_JOBS)
SIM_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED) +seed=$(SIM_SEED)

# Coverage builds, set by the coverage target for its own test run. A unit
# test listed in dv/coverage/uninstrumented runs without coverage, because its
# instrumented build does not behave as the plain one.
COVERAGE ?=
COVERAGE_SIM_FLAGS := --coverage-line --coverage-user
UNINSTRUMENTED := $(shell awk -F '\t' '!/^\#/ && NF { print $$1 }' dv/coverage/uninstrumented 2>/dev/null)
unit_coverage = $(if $(COVERAGE),$(if $(filter $(1),$(UNINSTRUMENTED)),,yes))

# Generated C++ goes through ccache when the machine has it
OBJCACHE := $(if $(shell command -v ccache 2>/dev/null),ccache)
export OBJCACHE

SLANG_FLAGS := -q -Wextra -Wpedantic -Werror
YOSYS_BLACKBOXES := $(foreach macro,$(MACROS),--blackboxed-module $(macro))

# read_slang feeds bits that nothing assigns from an x constant instead of
# leaving them without a driver, so check cannot see them. A buffer whose
# input holds x marks such a net in the flattened netlist.
X_DRIVEN_AWK = '/^ *cell \$$buf / { buffer = 1; driver = "" } \
  buffer && /^ *connect \\A / { driver = $$0 } \
  buffer && /^ *connect \\Y / { sink = $$3 " " $$4 } \
  buffer && /^ *end$$/ { if (driver ~ /[0-9]+\047[01z]*x/) print "undriven: " sink; buffer = 0 }'

# Sources of a file list, without options and comments
list_sources = $(shell sed -e 's@//.*@@' $(1) | tr -s ' \t' '\n' | grep -v -e '^[-+]' -e '^$$')

# Top modules of a list: mo_top once the list holds it, every module before that
list_tops = $(if $(filter rtl/$(TOP).sv,$(call list_sources,$(1))),$(TOP),$(shell \
  sed -n -E 's/^[[:space:]]*module[[:space:]]+([A-Za-z_][A-Za-z0-9_]*).*/\1/p' \
  $(wildcard $(call list_sources,$(1)))))

build_name = $(basename $(notdir $(1)))

PHONY_SYN := synth pnr gate
.PHONY: help all lint test elab coverage mutants formal format model clean $(PHONY_SYN) check-lists lint-jobs elab-jobs test-jobs

help:
	@echo "Targets:"
	@echo "  lint   Verilator -Wall and slang on every shipped file list"
	@echo "  test   build and run every unit test and the top-level tests"
	@echo "  elab   Yosys elaboration with latch, loop and driver checks"
	@echo "  coverage  line, branch and cover-point counts of the tests, from make test COVERAGE=1 or a run of its own"
	@echo "  mutants  run every deliberate fault of dv/mutants/mutants.tsv against its unit test"
	@echo "  formal  SymbiYosys proofs of formal/ and their SVA in Verilator, in $(BUILD_DIR)/formal/"
	@echo "  format  verible-verilog-format in place on rtl/ with the house settings"
	@echo "  model  run the protocol models in model/ (outside CI)"
	@echo "  synth  synthesis and pre-layout timing, TOP=<unit> for one unit (outside CI)"
	@echo "  pnr    layout through detailed routing unit by unit, TOP=<unit> for one unit (outside CI)"
	@echo "  gate   top-level test and run from X on the synthesized mo_top, LIST=ofdma for the OFDMA build (outside CI)"
	@echo "  all    lint, test, elab and mutants"
	@echo "  clean  remove $(BUILD_DIR)/"
	@echo "Variables: SIM_SEED=$(SIM_SEED) VERILATOR_JOBS=$(VERILATOR_JOBS)"

all: lint test elab mutants

clean:
	rm -rf $(BUILD_DIR)

# File lists

check-lists:
	@test -n "$(FILE_LISTS)" || { echo "check-lists: rtl/mo_tdma.f is missing"; exit 1; }
	@status=0; \
	for list in $(FILE_LISTS); do \
	  for dir in $$(sed -n -E 's@^[[:space:]]*\+incdir\+([^[:space:]]+).*@\1@p' $$list | tr '+' ' '); do \
	    test -d "$$dir" || { echo "$$list: include folder $$dir is missing"; status=1; }; \
	  done; \
	  for file in $$(sed -e 's@//.*@@' $$list | tr -s ' \t' '\n' | grep -v -e '^[-+]' -e '^$$'); do \
	    test -f "$$file" || { echo "$$list: $$file is missing"; status=1; }; \
	  done; \
	done; \
	exit $$status

# Lint

define LINT_RULES
LINT_JOBS += lint/$(2)/$(3)/verilator lint/$(2)/$(3)/slang lint/$(2)/$(3)/slang-synth

.PHONY: lint/$(2)/$(3)/verilator lint/$(2)/$(3)/slang lint/$(2)/$(3)/slang-synth

lint/$(2)/$(3)/verilator:
	@mkdir -p $(BUILD_DIR)/lint/$(2)
	@log=$(BUILD_DIR)/lint/$(2)/$(3).verilator.log; \
	if verilator --lint-only -Wall $(VERILATOR_CONFIG) -f $(1) --top-module $(3) >$$$$log 2>&1; \
	then echo "lint $(2) $(3): verilator -Wall clean"; \
	else cat $$$$log; echo "lint $(2) $(3): verilator -Wall FAILED"; exit 1; fi

lint/$(2)/$(3)/slang:
	@mkdir -p $(BUILD_DIR)/lint/$(2)
	@log=$(BUILD_DIR)/lint/$(2)/$(3).slang.log; \
	if slang $(SLANG_FLAGS) -f $(1) --top $(3) >$$$$log 2>&1; \
	then echo "lint $(2) $(3): slang clean"; \
	else cat $$$$log; echo "lint $(2) $(3): slang FAILED"; exit 1; fi

lint/$(2)/$(3)/slang-synth:
	@mkdir -p $(BUILD_DIR)/lint/$(2)
	@log=$(BUILD_DIR)/lint/$(2)/$(3).slang-synth.log; \
	if slang $(SLANG_FLAGS) -D SYNTHESIS -f $(1) $(MACRO_MODELS) --top $(3) >$$$$log 2>&1; \
	then echo "lint $(2) $(3): slang with SYNTHESIS clean"; \
	else cat $$$$log; echo "lint $(2) $(3): slang with SYNTHESIS FAILED"; exit 1; fi
endef

$(foreach list,$(FILE_LISTS),$(foreach top,$(call list_tops,$(list)),\
  $(eval $(call LINT_RULES,$(list),$(call build_name,$(list)),$(top)))))

lint: check-lists
	@$(MAKE) --no-print-directory -k -j$(NPROC) -O lint-jobs

lint-jobs: $(LINT_JOBS)

# Elaboration

define ELAB_RULES
ELAB_JOBS += elab/$(2)/$(3)

.PHONY: elab/$(2)/$(3)

elab/$(2)/$(3):
	@mkdir -p $(BUILD_DIR)/elab/$(2)
	@log=$(BUILD_DIR)/elab/$(2)/$(3).log; \
	if yosys -q -l $$$$log -p "\
	  read_slang -D SYNTHESIS -f $(1) $(MACRO_MODELS) $(YOSYS_BLACKBOXES) --top $(3); \
	  hierarchy -check -top $(3); \
	  proc; \
	  flatten; \
	  select -assert-none t:\$$$$dlatch t:\$$$$adlatch t:\$$$$dlatchsr; \
	  check -assert -nolatches -force-detailed-loop-check; \
	  write_rtlil $(BUILD_DIR)/elab/$(2)/$(3).il; \
	  stat" >/dev/null 2>&1; \
	then \
	  if grep -q '^Warning:' $$$$log; then \
	    grep '^Warning:' $$$$log; echo "elab $(2) $(3): FAILED on Yosys warnings"; exit 1; \
	  fi; \
	  undriven=$$$$(awk $$(X_DRIVEN_AWK) $(BUILD_DIR)/elab/$(2)/$(3).il); \
	  if [ -n "$$$$undriven" ]; then \
	    echo "$$$$undriven"; echo "elab $(2) $(3): FAILED on undriven nets"; exit 1; \
	  fi; \
	  cells=$$$$(awk '/^ +[0-9]+ +cells$$$$/ { print $$$$1; exit }' $$$$log); \
	  echo "elab $(2) $(3) ($$$$cells cells): no latch, no combinational loop, no undriven or multiply driven net"; \
	else \
	  grep -E -A12 '^(ERROR|Warning):|error:' $$$$log | head -60; \
	  echo "elab $(2) $(3): FAILED (log in $$$$log)"; exit 1; \
	fi
endef

$(foreach list,$(FILE_LISTS),$(foreach top,$(call list_tops,$(list)),\
  $(eval $(call ELAB_RULES,$(list),$(call build_name,$(list)),$(top)))))

elab: check-lists
	@$(MAKE) --no-print-directory -k -j$(NPROC) -O elab-jobs

elab-jobs: $(ELAB_JOBS)

# Tests
# Each dv/unit/<name>/ holds tb.sv, whose last module is the top, and files.f,
# which gets tb.sv added when it does not list it. An optional file named
# variants lists one build a line, a suffix and extra Verilator arguments, and
# each line becomes the test <name>_<suffix>.

UNIT_DIRS := $(patsubst %/,%,$(sort $(wildcard dv/unit/*/)))

unit_variants = $(if $(wildcard $(1)/variants),$(shell \
  awk '!/^[[:space:]]*(#|$$)/ { print $$1 }' $(1)/variants))

define UNIT_RULES
TEST_RESULTS += $(BUILD_DIR)/unit/$(1)/result

.PHONY: $(BUILD_DIR)/unit/$(1)/result

$(BUILD_DIR)/unit/$(1)/result:
	@dir=$(BUILD_DIR)/unit/$(1); rm -f $$$$dir/result $$$$dir/coverage.dat; mkdir -p $$$$dir; \
	args=""; \
	grep -q -x '$(2)/tb.sv' $(2)/files.f 2>/dev/null || args=$(2)/tb.sv; \
	if [ -n "$(3)" ]; then \
	  args="$$$$args $$$$(awk -v variant=$(3) '$$$$1 == variant { $$$$1 = ""; print }' $(2)/variants)"; \
	fi; \
	if [ ! -f $(2)/files.f ] || [ ! -f $(2)/tb.sv ]; then \
	  echo "FAIL $(1): $(2) needs tb.sv and files.f" >$$$$dir/result; \
	elif ! top=$$$$(sed -n -E 's/^[[:space:]]*module[[:space:]]+([A-Za-z_][A-Za-z0-9_]*).*/\1/p' \
	      $(2)/tb.sv | tail -n 1) || [ -z "$$$$top" ]; then \
	  echo "FAIL $(1): no module in $(2)/tb.sv" >$$$$dir/result; \
	elif ! verilator $(VERILATOR_SIM_FLAGS) $(if $(call unit_coverage,$(1)),$(COVERAGE_SIM_FLAGS)) \
	    --top-module $$$$top --prefix Vtb -f $(2)/files.f \
	    $$$$args -Mdir $$$$dir/obj >$$$$dir/build.log 2>&1; then \
	  echo "FAIL $(1): build failed: $$$$(grep -m1 -E '%Error|error:' $$$$dir/build.log)" \
	    >$$$$dir/result; \
	else \
	  status=0; \
	  timeout $(SIM_TIMEOUT) $$$$dir/obj/Vtb $(SIM_FLAGS) +test_name=$(1) \
	    $(if $(call unit_coverage,$(1)),+verilator+coverage+file+$$$$dir/coverage.dat) >$$$$dir/run.log 2>&1 \
	    || status=$$$$?; \
	  fail_line=$$$$(grep -m1 -E '^FAIL $(1): ' $$$$dir/run.log || true); \
	  if [ $$$$status -eq 0 ] && [ -z "$$$$fail_line" ] && grep -q -E '^PASS $(1)( |$$$$)' $$$$dir/run.log; then \
	    echo "PASS $(1)" >$$$$dir/result; \
	  elif [ -n "$$$$fail_line" ]; then \
	    echo "$$$$fail_line" >$$$$dir/result; \
	  else \
	    reason=$$$$(grep -m1 -E '%Error|%Fatal' $$$$dir/run.log || echo "exit status $$$$status, no result line"); \
	    echo "FAIL $(1): $$$$reason" >$$$$dir/result; \
	  fi; \
	fi
endef

$(foreach dir,$(UNIT_DIRS),$(if $(call unit_variants,$(dir)),\
  $(foreach variant,$(call unit_variants,$(dir)),\
    $(eval $(call UNIT_RULES,$(notdir $(dir))_$(variant),$(dir),$(variant)))),\
  $(eval $(call UNIT_RULES,$(notdir $(dir)),$(dir),))))

# Top-level tests report PASS and FAIL lines of the same form. Anything after
# the name on a PASS line is dropped from the summary. Both models are built
# side by side first, and dv/top then finds them up to date, or builds a
# failed one again and reports it. Coverage models are built in a folder of
# their own, because dv/top rebuilds a model only when a source changes and
# would otherwise run a plain one.
ifneq ($(wildcard dv/top/Makefile),)
TEST_RESULTS += $(BUILD_DIR)/top/result
TOP_COVERAGE_DIR := $(BUILD_DIR)/top/coverage

.PHONY: $(BUILD_DIR)/top/result

$(BUILD_DIR)/top/result:
	@dir=$(BUILD_DIR)/top; rm -f $$dir/result; mkdir -p $$dir; \
	status=0; \
	$(if $(COVERAGE),rm -f $(TOP_COVERAGE_DIR)/log/*.dat;) \
	$(MAKE) -C dv/top -j2 build build-ofdma $(if $(COVERAGE),OUT=$(abspath $(TOP_COVERAGE_DIR))) \
	  >$$dir/models.log 2>&1 || true; \
	$(MAKE) -C dv/top test $(if $(COVERAGE),OUT=$(abspath $(TOP_COVERAGE_DIR))) >$$dir/test.log 2>&1 \
	  || status=$$?; \
	grep -E '^(PASS [^ ]+( |$$)|FAIL [^ ]+: )' $$dir/test.log \
	  | sed -E 's/^(PASS [^ ]+) .*/\1/' >$$dir/result || true; \
	if [ ! -s $$dir/result ]; then \
	  echo "FAIL top: dv/top reported no results (exit status $$status)" >$$dir/result; \
	elif [ $$status -ne 0 ] && ! grep -q '^FAIL ' $$dir/result; then \
	  echo "FAIL top: make -C dv/top test exited with status $$status" >>$$dir/result; \
	fi
endif

# The top-level run goes first, because its two model builds take longest
test-jobs: $(filter $(BUILD_DIR)/top/%,$(TEST_RESULTS)) $(TEST_RESULTS)

# Results in a fixed order, with known issues turned into XFAIL or XPASS
test:
	@rm -f $(TEST_RESULTS)
	@$(MAKE) --no-print-directory -j$(NPROC) test-jobs
	@if [ -f $(BUILD_DIR)/top/test.log ]; then grep -E '^([a-z0-9_]+: |top-level test times)' $(BUILD_DIR)/top/test.log || true; fi
	@for result in $(TEST_RESULTS); do \
	  if [ -s $$result ]; then cat $$result; \
	  else echo "FAIL $$(basename $$(dirname $$result)): no result"; fi; \
	done | awk -v known_file=$(KNOWN_ISSUES) ' \
	  BEGIN { \
	    while ((getline line < known_file) > 0) { \
	      if (line ~ /^[[:space:]]*(#|$$)/) continue; \
	      name = line; sub(/:.*/, "", name); gsub(/[[:space:]]/, "", name); known[name] = 1; \
	    } \
	  } \
	  /^PASS / { \
	    if ($$2 in known) { print "XPASS " $$2; failed++ } else { print; passed++ } \
	    next; \
	  } \
	  /^FAIL / { \
	    name = $$2; sub(/:$$/, "", name); \
	    if (name in known) { print "XFAIL " name; xfailed++ } else { print; failed++ } \
	    next; \
	  } \
	  END { \
	    printf "%d xfailed\n%d passed, %d failed\n", xfailed, passed, failed; \
	    exit failed > 0; \
	  }'

# Coverage
# With COVERAGE set, the data comes from the test run of the same make
# command (make test coverage COVERAGE=1), which CI uses to run the tests only
# once. Without it the tests run again with coverage under $(BUILD_DIR)/coverage/.
# Reports always go to $(BUILD_DIR)/coverage/.

COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_RUN_DIR := $(if $(COVERAGE),$(BUILD_DIR),$(COVERAGE_DIR))
COVERAGE_GOAL := 90

coverage:
	@mkdir -p $(COVERAGE_DIR)
	@rm -rf $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/uncovered.txt
	@status=0; \
	$(if $(COVERAGE),,$(MAKE) --no-print-directory test BUILD_DIR=$(COVERAGE_DIR) COVERAGE=1 || status=1;) \
	data=""; \
	for name in $(UNINSTRUMENTED); do \
	  echo "coverage: $$name ran without coverage, see dv/coverage/uninstrumented"; \
	done; \
	for result in $(patsubst $(BUILD_DIR)/%,$(COVERAGE_RUN_DIR)/%,$(filter-out \
	    $(patsubst %,$(BUILD_DIR)/unit/%/result,$(UNINSTRUMENTED)),$(filter $(BUILD_DIR)/unit/%,$(TEST_RESULTS)))); do \
	  file=$$(dirname $$result)/coverage.dat; \
	  if [ -s $$file ]; then data="$$data $$file"; \
	  else echo "FAIL coverage: no data from $$(basename $$(dirname $$result))"; status=1; fi; \
	done; \
	if [ -f dv/top/Makefile ]; then \
	  names=$$(sed -E 's/^[A-Z]+ ([^ :]+).*/\1/' $(COVERAGE_RUN_DIR)/top/result 2>/dev/null || true); \
	  [ -n "$$names" ] || { echo "FAIL coverage: no top-level results in $(COVERAGE_RUN_DIR)/top"; status=1; }; \
	  for name in $$names; do \
	    file=$(COVERAGE_RUN_DIR)/top/coverage/log/$$name.dat; \
	    if [ -s $$file ]; then data="$$data $$file"; \
	    else echo "FAIL coverage: no data from $$name"; status=1; fi; \
	  done; \
	fi; \
	if [ -z "$$data" ]; then echo "FAIL coverage: no coverage data at all"; exit 1; fi; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat >/dev/null; \
	dv/coverage/report --goal $(COVERAGE_GOAL) --exclusions dv/coverage/exclusions --plan dv/coverage/plan \
	  --known dv/coverage/known_misses --builds dv/coverage/builds \
	  --uncovered $(COVERAGE_DIR)/uncovered.txt $(COVERAGE_DIR)/merged.dat --tests $$data || status=1; \
	exit $$status

# Mutants

mutants:
	@BUILD_DIR=$(BUILD_DIR) dv/mutants/run

# Formal

formal:
	@BUILD_DIR=$(BUILD_DIR) formal/run

# Formatting

VERIBLE_FLAGS := --port_declarations_indentation=indent --named_parameter_indentation=indent \
  --named_port_indentation=indent --formal_parameters_indentation=indent --wrap_spaces=2

format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace $(sort $(wildcard rtl/*.sv rtl/*/*.sv))

# Protocol models

model:
	@test -f model/Makefile || { echo "model: model/Makefile is missing, so the models cannot run"; exit 1; }
	@$(MAKE) -C model

# Synthesis and layout

synth pnr:
	$(MAKE) -C syn $@ $(if $(TOP),TOP=$(TOP)) $(if $(LIST),LIST=$(LIST))

# Gate-level runs, synthesizing first when the netlist is missing or older
# than the sources

gate:
	@BUILD_DIR=$(BUILD_DIR) LIST=$(or $(LIST),tdma) dv/gate/run
