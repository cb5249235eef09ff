# Formal proofs

BUILD ?= build
FORMAL_DIR := $(BUILD)/formal
SBY ?= sby

# Each run is JOB.TASK, the job file being dv/formal/mrg_fv_JOB.sby. The longest runs
# come first, so that a parallel make starts them first. A bounded check that is too
# long for CI runs here at a lower depth, as a task named with _ci, and at its full
# depth in FORMAL_SIGNOFF.
FORMAL_RUNS := \
	dec.groups \
	dec.push \
	expo.groups_cover \
	expo.lifecycle_cover \
	expo.groups_invariants \
	expo.bmc_ci \
	share.cover \
	egress.prove \
	expo.cover \
	expo.groups_ci \
	band.prove \
	share.bmc_ci \
	dec.cover \
	expo.invariants \
	dec.group_cover \
	dec.cover4 \
	band.cover \
	egress.cover

# Self-trade level and reference count checks
FORMAL_RUNS += \
	stp.groups_ci \
	stp.bmc \
	stp.groups_cover \
	stp.level_bmc \
	stp.cover \
	stp.level_cover \
	stp.level_warm \
	stp.level_warm_cover

# Bounded checks at their full depth, run by make formal-signoff outside CI
FORMAL_SIGNOFF := \
	expo.bmc \
	expo.groups \
	share.bmc \
	stp.groups

# Runs kept out of make formal because they do not pass or take too long, see
# dv/formal/README.rst
FORMAL_TRIALS := expo.prove oid.prove expo.lifecycle dec.group_prove share.deep share.groups \
	share.groups_cover
FORMAL_TRIALS += stp.level_prove

# Runs of dv/formal/mrg_fv_check.sby, each of which must fail with the given result
FORMAL_CHECKS := \
	check.undecided \
	check.unreached \
	check.timeout \
	check.error

formal_expect_undecided := UNKNOWN
formal_expect_unreached := FAIL
formal_expect_timeout := TIMEOUT
formal_expect_error := ERROR

formal_job = $(word 1,$(subst ., ,$(1)))
formal_task = $(word 2,$(subst ., ,$(1)))
formal_id = $(call formal_job,$(1))_$(call formal_task,$(1))
formal_log = $(FORMAL_DIR)/$(call formal_id,$(1)).log
formal_status = $(FORMAL_DIR)/$(call formal_id,$(1)).status

# Shell test that is true only on a full pass. A failed property, an unreached cover, an
# undecided induction, a time-out or a tool error each leave another result.
formal_sby = $(SBY) -f -d $(FORMAL_DIR)/$(call formal_id,$(1)) \
	dv/formal/mrg_fv_$(call formal_job,$(1)).sby $(call formal_task,$(1)) \
	> $(call formal_log,$(1)) 2>&1 && grep -q 'DONE (PASS, rc=0)' $(call formal_log,$(1))

.PHONY: formal formal-check formal-signoff
.PHONY: $(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_SIGNOFF) $(FORMAL_TRIALS) $(FORMAL_CHECKS))

# Run one job task, record its result and stop on anything but a pass
define formal_rule
formal-$(1):
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(call formal_status,$(1))
	@echo "formal $(1): running"
	@start=$$$$(date +%s); \
	if $(call formal_sby,$(1)); then \
		echo passed > $(call formal_status,$(1)); \
		echo "formal $(1): passed in $$$$(( $$$$(date +%s) - start )) s"; \
	else \
		echo failed > $(call formal_status,$(1)); \
		grep -E 'summary|DONE' $(call formal_log,$(1)) | tail -n 12; \
		echo "formal $(1): FAILED after $$$$(( $$$$(date +%s) - start )) s, log in $(call formal_log,$(1))"; \
		exit 1; \
	fi
endef
$(foreach run,$(FORMAL_RUNS) $(FORMAL_SIGNOFF) $(FORMAL_TRIALS),$(eval $(call formal_rule,$(run))))

# Run one task that must fail, which shows that the test above rejects that result
define formal_check_rule
formal-$(1):
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(call formal_status,$(1))
	@if $(call formal_sby,$(1)); then \
		echo failed > $(call formal_status,$(1)); \
		echo "formal $(1): FAILED, the run passed but must not"; \
		exit 1; \
	elif grep -q 'DONE ($(formal_expect_$(call formal_task,$(1))), ' $(call formal_log,$(1)); then \
		echo passed > $(call formal_status,$(1)); \
		echo "formal $(1): rejected with $(formal_expect_$(call formal_task,$(1))) as expected"; \
	else \
		echo failed > $(call formal_status,$(1)); \
		grep -E 'DONE' $(call formal_log,$(1)); \
		echo "formal $(1): FAILED, expected $(formal_expect_$(call formal_task,$(1))), log in $(call formal_log,$(1))"; \
		exit 1; \
	fi
endef
$(foreach run,$(FORMAL_CHECKS),$(eval $(call formal_check_rule,$(run))))

formal-check: $(addprefix formal-,$(FORMAL_CHECKS))

# Count the results of a list of runs into a summary file; a run without a result has failed
define formal_count
	@passed=0; failed=0; \
	for run in $(foreach run,$(1),$(call formal_id,$(run))); do \
		if [ "$$(cat $(FORMAL_DIR)/$$run.status 2>/dev/null)" = passed ]; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	echo "$(2): $$passed passed, $$failed failed" | tee $(FORMAL_DIR)/$(3); \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
endef

formal: $(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_CHECKS))
	$(call formal_count,$(FORMAL_RUNS) $(FORMAL_CHECKS),formal,summary.txt)

# Sign-off runs the full-depth bounded checks, which are too long for CI
formal-signoff: $(addprefix formal-,$(FORMAL_SIGNOFF))
	$(call formal_count,$(FORMAL_SIGNOFF),formal-signoff,signoff.txt)
