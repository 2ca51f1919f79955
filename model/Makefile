# Murphi models of registration and the DBA pipeline, checked with rumur

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
MODEL := $(ROOT)/model
BUILD := $(ROOT)/build/model

RUMUR ?= rumur
CC := cc
CFLAGS := -O2 -mcx16
TIME_LIMIT := 300
COUNTEREXAMPLE_LIMIT := 900

# Second DBA configuration: two LLIDs for the cross-LLID stalls. EPOCH_MOD and
# TAG_MOD are cut to keep it inside the time limit.
TWO_LLIDS := -e 's/^  LLID_COUNT: .*/  LLID_COUNT: 2;/' \
             -e 's/^  EPOCH_MOD: .*/  EPOCH_MOD: 2;/' \
             -e 's/^  TAG_MOD: .*/  TAG_MOD: 2;/'

# Second registration configuration: two LLIDs, so both ONUs can hold one,
# with a 1-bit epoch to keep it inside the time limit
REGISTRATION_TWO_LLIDS := -e 's/^  LLID_COUNT: .*/  LLID_COUNT: 2;/' \
                          -e 's/^  EPOCH_MOD: .*/  EPOCH_MOD: 2;/'

off = -e 's/^  $(1): true;/  $(1): false;/'

# Build one verifier: name, model, sed edits
define build
	@command -v $(RUMUR) > /dev/null || { echo "rumur not found, install the Debian package rumur"; exit 1; }
	@mkdir -p $(BUILD)
	sed -e '' $(3) $(MODEL)/$(2).m > $(BUILD)/$(1).m
	$(RUMUR) --colour off --output $(BUILD)/$(1).c $(BUILD)/$(1).m
	$(CC) $(CFLAGS) -o $(BUILD)/$(1) $(BUILD)/$(1).c -lpthread
endef

# Pass on a clean finish inside the time limit
define expect_pass
	@cd $(BUILD) && timeout $(TIME_LIMIT) ./$(1) > $(1).log 2>&1; status=$$?; \
	grep -a "states, " $(1).log | tail -n 1; \
	if [ $$status -eq 124 ]; then echo "$(1): did not finish in $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(1).log; then \
	  grep -a -A1 "error trace for\|violated\|not hit" $(1).log | head -n 4; \
	  echo "$(1): FAILED, see $(BUILD)/$(1).log"; exit 1; fi; \
	echo "$(1): no error found"
endef

# Pass when the run stops on the expected error
define expect_error
	@cd $(BUILD) && timeout $(COUNTEREXAMPLE_LIMIT) ./$(1) > $(1).log 2>&1; \
	if grep -a -q -E '$(2)' $(1).log; then echo "$(1): counterexample found"; \
	else echo "$(1): expected counterexample not found, see $(BUILD)/$(1).log"; exit 1; fi
endef

MODELS := registration registration_two_llids dba_pipeline dba_pipeline_two_llids

COUNTEREXAMPLES := registration_no_onu_timeout registration_early_epoch_reuse \
                   registration_window_before_register dba_push_without_epoch_check \
                   dba_issue_on_odd_cycles dba_credit_ignores_in_flight dba_two_sweeps \
                   dba_reuse_before_deregister dba_waiting_not_marked

.PHONY: all counterexamples alternatives clean $(MODELS) $(COUNTEREXAMPLES) registration_deregister_by_llid

all: $(MODELS)

registration:
	$(call build,$@,registration,)
	$(call expect_pass,$@)

registration_two_llids:
	$(call build,$@,registration,$(REGISTRATION_TWO_LLIDS))
	$(call expect_pass,$@)

dba_pipeline:
	$(call build,$@,dba_pipeline,)
	$(call expect_pass,$@)

dba_pipeline_two_llids:
	$(call build,$@,dba_pipeline,$(TWO_LLIDS))
	$(call expect_pass,$@)

# Each decision in the models, switched off, must give its counterexample

counterexamples: $(COUNTEREXAMPLES)

registration_no_onu_timeout:
	$(call build,$@,registration,$(call off,ONU_GATE_TIMEOUT))
	$(call expect_error,$@,every ONU can get back to registered" violated)

registration_early_epoch_reuse:
	$(call build,$@,registration,$(call off,EPOCH_REUSE_WAITS))
	$(call expect_error,$@,OLT table agrees|at most one ONU acts|does not own)

registration_window_before_register:
	$(call build,$@,registration,$(REGISTRATION_TWO_LLIDS) $(call off,WINDOW_WAITS_FOR_REGISTER))
	$(call expect_error,$@,REGISTER accept while holding an LLID)

dba_push_without_epoch_check:
	$(call build,$@,dba_pipeline,$(call off,CHECK_EPOCH_AT_PUSH))
	$(call expect_error,$@,grant issued for a stale epoch)

dba_issue_on_odd_cycles:
	$(call build,$@,dba_pipeline,$(TWO_LLIDS) $(call off,ISSUE_ON_EVEN_CYCLES))
	$(call expect_error,$@,context RAM read and write in one cycle)

dba_credit_ignores_in_flight:
	$(call build,$@,dba_pipeline,$(TWO_LLIDS) $(call off,CREDIT_COUNTS_IN_FLIGHT))
	$(call expect_error,$@,low-priority operation found no output credit)

dba_two_sweeps:
	$(call build,$@,dba_pipeline,$(TWO_LLIDS) -e 's/^  OUTPUT_DEPTH: .*/  OUTPUT_DEPTH: 2;/' $(call off,ONE_SWEEP_IN_FLIGHT))
	$(call expect_error,$@,second poll grant in the path)

dba_reuse_before_deregister:
	$(call build,$@,dba_pipeline,$(TWO_LLIDS) $(call off,REUSE_WAITS_FOR_CONTEXT))
	$(call expect_error,$@,second completion for one grant)

dba_waiting_not_marked:
	$(call build,$@,dba_pipeline,$(TWO_LLIDS) $(call off,MARK_WAITING))
	$(call expect_error,$@,pending request only with a grant in service or marked waiting)

# Alternatives that must pass as well

alternatives: registration_deregister_by_llid

registration_deregister_by_llid:
	$(call build,$@,registration,$(call off,DEREGISTER_MATCHES_EPOCH))
	$(call expect_pass,$@)

clean:
	rm -rf $(BUILD)
