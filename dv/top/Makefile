# Top-level testbench: one Verilator model of mo_top per build, one process per named test
#
#   make build          model from rtl/mo_tdma.f into build/top/
#   make build-ofdma    model from rtl/mo_ofdma.f with VARIANT = OFDMA into build/top/ofdma/
#   make test           both builds, then every test of each with its fixed seed

ROOT := $(abspath ../..)
OUT := $(ROOT)/build/top
JOBS ?= 8

TESTS := \
  one_onu_end_to_end:101 \
  fast_grant_idle:102 \
  fast_grant_loaded:103 \
  jumbo_move:104 \
  report_all_bits_zero:105 \
  malformed_mpcpdus:106 \
  reset_mid_traffic:107 \
  random_initial_state:108 \
  ds_backpressure:109 \
  two_reports_one_burst:110 \
  fast_grant_256:111 \
  saturated_upstream:112 \
  registration_20km:113 \
  drift_alarm:114 \
  rogue_burst:115 \
  deregistration_outstanding:116 \
  timestamp_wrap_grant:117 \
  live_reconfiguration:118 \
  restart_poll:119 \
  mpcpdu_flood_ds_stall:120 \
  enable_refused:121 \
  random_mix:122 \
  random_mix_2:123 \
  random_mix_3:124 \
  random_mix_4:125 \
  low_rate_tokens:124 \
  token_conformance:125 \
  excess_redistribution:126 \
  fixed_grants_loaded:127 \
  discovery_fixed_collision:128 \
  jumbo_fixed_release:129 \
  calendar_swap_mid_period:130 \
  second_swap_calendar:131 \
  trim_and_refund:132 \
  deregistration_fixed:133 \
  fixed_near_far:134 \
  fixed_20km:135 \
  sched_stop_fixed:136 \
  calendar_handover_loaded:137 \
  discovery_full_calendar:138 \
  deregistration_fixed_rogue:139 \
  watchdog_under_load:140 \
  calendar_gap_at_minimum:141 \
  discovery_after_swap:142 \
  swap_settings_change:143 \
  long_request:144 \
  ds_stall_long:147 \
  moved_gate_one_frame:145 \
  jumbo_late_polls:148 \
  jumbo_late_polls_near:303

OFDMA_TESTS := \
  ofdma_three_onu:201 \
  ofdma_equal_rtt:202 \
  ofdma_shared_frame_move:203 \
  ofdma_saturated:204 \
  ofdma_fast_grant_256:205 \
  ofdma_registration:206 \
  ofdma_enable_refused:216 \
  ofdma_fixed_frames:207 \
  ofdma_discovery_reservations:208 \
  ofdma_timestamp_wrap_frame:209 \
  ofdma_report_all_bits_zero:210 \
  ofdma_jumbo_move_tag:211 \
  ofdma_deregistration_outstanding:212 \
  ofdma_reset_mid_traffic:213 \
  ofdma_live_reconfiguration:214 \
  ofdma_rogue_burst:215 \
  ofdma_reservation_spacing:217 \
  ofdma_fast_grant_loaded:218 \
  ofdma_ds_backpressure:219 \
  ofdma_cancelled_frame:220 \
  ofdma_reservation_deregistered:221 \
  ofdma_member_counters:222 \
  ofdma_jumbo_fixed_release:231 \
  ofdma_drift_alarm:232 \
  ofdma_mpcpdu_flood_ds_stall:233 \
  ofdma_two_reports_one_burst:234 \
  ofdma_malformed_mpcpdus:235 \
  ofdma_reservation_group_deregistered:223 \
  ofdma_swap_settings_change:236 \
  ofdma_long_frame:237 \
  ofdma_moved_gate_one_frame:238 \
  ofdma_ds_stall_long:239 \
  ofdma_deregistration_fixed:240 \
  ofdma_discovery_full_calendar:241 \
  ofdma_jumbo_late_polls:242

SOURCES := $(wildcard $(ROOT)/dv/top/*.cpp)
HEADERS := $(wildcard $(ROOT)/dv/top/*.h) $(ROOT)/sw/mo_regs.h

FILELIST := $(ROOT)/rtl/mo_tdma.f
MDIR := $(OUT)/obj
LOG := $(OUT)/log
BIN := $(MDIR)/tb_top
SHOWN_LOG := $(patsubst $(ROOT)/%,%,$(LOG))
RTL := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*/*.sv) $(ROOT)/rtl/mo_tdma.f

# The OFDMA list selects the variant itself or gets it here. An elaboration $fatal stops this build, because a
# model that refused the variant would otherwise be built and run as TDMA.
OFDMA_FILELIST := $(ROOT)/rtl/mo_ofdma.f
OFDMA_OUT := $(OUT)/ofdma
OFDMA_MDIR := $(OFDMA_OUT)/obj
OFDMA_LOG := $(OFDMA_OUT)/log
OFDMA_BIN := $(OFDMA_MDIR)/tb_top
SHOWN_OFDMA_LOG := $(patsubst $(ROOT)/%,%,$(OFDMA_LOG))
OFDMA_VARIANT := $(if $(shell grep -s -e 'GVARIANT' $(OFDMA_FILELIST)),,-GVARIANT=1)

# Coverage builds write one data file per test beside its log
COVERAGE ?=
ifneq ($(COVERAGE),)
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_SOURCES := $(ROOT)/dv/coverage/write_data.sv
COVERAGE_RUN := +verilator+coverage+file+$(LOG)/$$name.dat
endif

VERILATOR_FLAGS := --cc --exe --build --assert -O3 \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  --top-module mo_top -Mdir $(MDIR) -o tb_top -j $(JOBS) \
  -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/top -I$(ROOT)/sw"

.PHONY: build build-ofdma test clean

build: $(BIN)

build-ofdma: $(OFDMA_BIN)

$(BIN): $(SOURCES) $(HEADERS) $(RTL) $(COVERAGE_SOURCES)
	@mkdir -p $(OUT)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) $(COVERAGE_FLAGS) -f $(FILELIST) rtl/lint/verilator.vlt \
	  $(COVERAGE_SOURCES) $(SOURCES)

$(OFDMA_BIN): $(SOURCES) $(HEADERS) $(RTL) $(wildcard $(OFDMA_FILELIST)) $(COVERAGE_SOURCES)
	@mkdir -p $(OFDMA_OUT)
	@if [ ! -f $(OFDMA_FILELIST) ]; then \
	  echo "error: rtl/mo_ofdma.f does not exist, so there is no OFDMA build of mo_top to simulate"; exit 1; fi
	cd $(ROOT) && verilator $(subst $(MDIR),$(OFDMA_MDIR),$(VERILATOR_FLAGS)) -Werror-USERFATAL $(COVERAGE_FLAGS) \
	  -f $(OFDMA_FILELIST) $(OFDMA_VARIANT) rtl/lint/verilator.vlt $(COVERAGE_SOURCES) $(SOURCES)

# Tests of both builds share one pool of JOBS processes, and the longest
# start first, because the run lasts as long as its last test. LONG_TESTS is
# ordered by the CPU time of each test, longest first, and the rest follow in
# list order. The summary keeps the list order.
LONG_TESTS := \
  watchdog_under_load fixed_grants_loaded sched_stop_fixed ofdma_fixed_frames \
  calendar_handover_loaded token_conformance low_rate_tokens random_mix_4 random_mix \
  discovery_after_swap discovery_full_calendar random_mix_3 excess_redistribution \
  drift_alarm random_mix_2 fast_grant_256 ofdma_reservation_spacing mpcpdu_flood_ds_stall \
  jumbo_late_polls jumbo_late_polls_near calendar_gap_at_minimum ofdma_discovery_reservations ofdma_fast_grant_256 saturated_upstream

REPORT = \
  for entry in $(1); do \
    name=$${entry%%:*}; out=$(2)/$$name.out; \
    grep "^$$name: " $$out; \
    line=$$(grep -m1 "^\(PASS\|FAIL\) $$name" $$out); \
    case "$$line" in \
      "") line="FAIL $$name: simulation stopped without a result (see $(3)/$$name.out)" ;; \
      *"RTL assertion"*) line="$$line, last: $$(grep -o 'Assertion failed in [^:]*' $$out | tail -1 | sed 's/.* TOP\.//')" ;; \
    esac; \
    echo "$$line"; \
  done

test:
	@mkdir -p $(LOG) $(OFDMA_LOG)
	@rm -f $(LOG)/*.seconds $(OFDMA_LOG)/*.seconds
	@if $(MAKE) --no-print-directory build > $(LOG)/build.log 2>&1; then rm -f $(LOG)/build.failed; \
	  else touch $(LOG)/build.failed; fi
	@if $(MAKE) --no-print-directory build-ofdma > $(OFDMA_LOG)/build.log 2>&1; then rm -f $(OFDMA_LOG)/build.failed; \
	  else touch $(OFDMA_LOG)/build.failed; fi
	@if [ ! -f $(OFDMA_FILELIST) ]; then reason="rtl/mo_ofdma.f does not exist yet, so the OFDMA model was not built"; \
	else reason="OFDMA model of mo_top did not build (see $(SHOWN_OFDMA_LOG)/build.log)"; fi; \
	{ for entry in $(TESTS); do echo "$(BIN) $(LOG) $$entry"; done; \
	  for entry in $(OFDMA_TESTS); do echo "$(OFDMA_BIN) $(OFDMA_LOG) $$entry"; done; } \
	| awk -v long="$(LONG_TESTS)" ' \
	    BEGIN { count = split(long, order, " "); for (i = 1; i <= count; i++) rank[order[i]] = i } \
	    { name = $$3; sub(/:.*/, "", name); if (name in rank) first[rank[name]] = $$0; else rest[++others] = $$0 } \
	    END { for (i = 1; i <= count; i++) if (i in first) print first[i]; for (i = 1; i <= others; i++) print rest[i] }' \
	| xargs -P $(JOBS) -L 1 sh -c '\
	  reason=$$0; bin=$$1; log=$$2; name=$${3%%:*}; seed=$${3##*:}; out=$$log/$$name; begin=$$(date +%s); \
	  if [ -f $$log/build.failed ] || [ ! -x $$bin ]; then \
	    if [ $$log = $(LOG) ]; then \
	      echo "FAIL $$name: model of mo_top did not build (see $(SHOWN_LOG)/build.log)" > $$out.out; \
	    else echo "FAIL $$name: $$reason" > $$out.out; fi; \
	  else \
	    $$bin +test=$$name +seed=$$seed +verilator+rand+reset+2 $(COVERAGE_RUN) > $$out.out 2> $$out.err; \
	  fi; \
	  echo "$$name $$(( $$(date +%s) - begin ))" > $$out.seconds; exit 0' "$$reason"
	@$(call REPORT,$(TESTS),$(LOG),$(SHOWN_LOG))
	@$(call REPORT,$(OFDMA_TESTS),$(OFDMA_LOG),$(SHOWN_OFDMA_LOG))
	@echo "top-level test times, longest first: $$(cat $(LOG)/*.seconds $(OFDMA_LOG)/*.seconds 2>/dev/null \
	  | sort -k2 -n -r | head -n 12 | awk '{ printf "%s%s %d s", (NR > 1 ? ", " : ""), $$1, $$2 }')"

clean:
	rm -rf $(OUT)
