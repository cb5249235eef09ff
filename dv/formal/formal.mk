# Formal proofs

BUILD ?= build
FORMAL_DIR := $(BUILD)/formal
SBY ?= sby

# Each run is JOB.TASK, the job file being dv/formal/mrg_fv_JOB.sby
FORMAL_RUNS := \
	dec.push \
	dec.cover \
	egress.prove \
	egress.cover \
	band.prove \
	band.cover \
	expo.bmc \
	expo.cover

formal_job = $(word 1,$(subst ., ,$(1)))
formal_task = $(word 2,$(subst ., ,$(1)))
formal_id = $(call formal_job,$(1))_$(call formal_task,$(1))

.PHONY: formal $(addprefix formal-,$(FORMAL_RUNS))

# Run one job task and record its result. Only a full pass counts, so a failed
# property, an undecided induction, a time-out or a tool error fails the run.
define formal_rule
formal-$(1):
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$(call formal_id,$(1)).status
	@echo "formal $(1): running"
	@start=$$$$(date +%s); \
	if $(SBY) -f -d $(FORMAL_DIR)/$(call formal_id,$(1)) dv/formal/mrg_fv_$(call formal_job,$(1)).sby \
			$(call formal_task,$(1)) > $(FORMAL_DIR)/$(call formal_id,$(1)).log 2>&1 && \
			grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$(call formal_id,$(1)).log; then \
		echo passed > $(FORMAL_DIR)/$(call formal_id,$(1)).status; \
		echo "formal $(1): passed in $$$$(( $$$$(date +%s) - start )) s"; \
	else \
		echo failed > $(FORMAL_DIR)/$(call formal_id,$(1)).status; \
		grep -E 'summary|DONE' $(FORMAL_DIR)/$(call formal_id,$(1)).log | tail -n 12; \
		echo "formal $(1): FAILED, log in $(FORMAL_DIR)/$(call formal_id,$(1)).log"; \
	fi
endef
$(foreach run,$(FORMAL_RUNS),$(eval $(call formal_rule,$(run))))

# Count results; a run without a result has failed
formal: $(addprefix formal-,$(FORMAL_RUNS))
	@passed=0; failed=0; \
	for run in $(foreach run,$(FORMAL_RUNS),$(call formal_id,$(run))); do \
		if [ "$$(cat $(FORMAL_DIR)/$$run.status 2>/dev/null)" = passed ]; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed" | tee $(FORMAL_DIR)/summary.txt; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
