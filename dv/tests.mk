# Top-level tests

# Simulator call, from the tool settings unless the including makefile has one
ifndef SIM
include tools/tools.mk
endif

BUILD ?= build
TEST_DIR ?= $(BUILD)/test

# Runs as NAME.SEED; a name ending in _large runs on the large build
TB_TESTS := \
	smoke.1 \
	reasons.1 \
	cancel_replace.1 \
	reports.1 \
	band_live.1 \
	malformed.1 \
	backpressure.1 \
	backpressure.2 \
	kill.1 \
	throttle.1 \
	exposure.1 \
	busy.1 \
	tick_change.1 \
	sweep.1 \
	same_cycle.1 \
	fill_in_pipeline.1 \
	md_corners.1 \
	warmup.1 \
	cfg_commits.1 \
	cfg_commits.2 \
	counters.1 md_commit_edge.1 release_position.1 \
	reset.1 \
	reset.2 \
	first_cycle.1 \
	random.1 \
	random.2 \
	random.3 \
	random.4 \
	random.5 \
	table_full_random.1 \
	counters_carry.1 \
	smoke_large.1 \
	reasons_large.1 \
	cancel_replace_large.1 \
	reports_large.1 \
	band_live_large.1 \
	malformed_large.1 \
	backpressure_large.1 \
	kill_large.1 \
	throttle_large.1 \
	exposure_large.1 \
	busy_large.1 \
	tick_change_large.1 \
	sweep_large.1 \
	same_cycle_large.1 \
	fill_in_pipeline_large.1 \
	md_corners_large.1 \
	cfg_commits_large.1 \
	reset_large.1 \
	random_large.1 \
	throughput_large.1 \
	same_id_large.1 \
	target_race_large.1 \
	throttle_lanes_large.1 \
	md_lanes_large.1 \
	report_lanes_large.1 \
	commits_rate_large.1 \
	reset_lanes_large.1 \
	warmup_large.1 \
	counters_carry_large.1 \
	legs_registers.1 \
	legs_band.1 \
	legs_reasons.1 \
	legs_release.1 \
	legs_reports.1 \
	legs_sequence.1 \
	legs_timeout_backpressure.1 \
	legs_pacing.1 \
	legs_next_latency.1 \
	legs_free_list.1 \
	legs_kill.1 \
	legs_reset.1 \
	legs_throttle.1 \
	legs_random.1 \
	legs_random.2 \
	legs_leg_checks.1 \
	legs_release_limits.1 \
	legs_group_replace.1 \
	legs_report_commit.1 \
	legs_report_race.1 \
	legs_sequence_four.1 \
	legs_timeout_paused.1 \
	legs_kill_middle.1 \
	legs_rate.1 \
	legs_timeout_exact.1 \
	legs_group_full.1 \
	legs_reset_records.1 \
	legs_registers_large.1 \
	legs_band_large.1 \
	legs_reasons_large.1 \
	legs_release_large.1 \
	legs_reports_large.1 \
	legs_sequence_large.1 \
	legs_timeout_backpressure_large.1 \
	legs_pacing_large.1 \
	legs_next_latency_large.1 \
	legs_free_list_large.1 \
	legs_kill_large.1 \
	legs_reset_large.1 \
	legs_throttle_large.1 \
	legs_random_large.1 \
	legs_leg_checks_large.1 \
	legs_release_limits_large.1 \
	legs_group_replace_large.1 \
	legs_report_commit_large.1 \
	legs_report_race_large.1 \
	legs_sequence_four_large.1 \
	legs_timeout_paused_large.1 \
	legs_kill_middle_large.1 \
	legs_rate_large.1 \
	legs_timeout_exact_large.1 \
	legs_group_full_large.1 \
	legs_reset_records_large.1 \
	legs_lanes_large.1 \
	legs_throughput_large.1 \
	legs_init.1 \
	legs_init_large.1 \
	legs_stray.1 \
	legs_stray_large.1 \
	pos_venues.1 \
	pos_venues_large.1 \
	pos_groups.1 \
	pos_groups_large.1 \
	pos_lanes_large.1 \
	pos_race.1 \
	pos_race_large.1 \
	pos_limit_lowered.1 \
	pos_limit_lowered_large.1 \
	pos_review.1 \
	pos_review_large.1 \
	pos_saturation.1 \
	pos_saturation_large.1 \
	pos_reset.1 \
	pos_reset_large.1 \
	pos_read.1 \
	pos_read_large.1 \
	pos_outside.1 \
	pos_outside_large.1 \
	pos_random.1 \
	pos_random.2 \
	pos_random_large.1 \
	pos_throughput_large.1 \
	luld_edges.1 \
	luld_edges_large.1 \
	luld_race.1 \
	luld_race_large.1 \
	luld_states.1 \
	luld_states_large.1 \
	luld_band.1 \
	luld_band_large.1 \
	luld_reset.1 \
	luld_reset_large.1 \
	luld_gap.1 \
	luld_gap_large.1 \
	luld_class.1 \
	luld_class_large.1 \
	luld_malformed.1 \
	luld_malformed_large.1 \
	luld_random.1 \
	luld_random.2 \
	luld_random_large.1 \
	luld_throughput_large.1 \
	stp_cross.1 \
	stp_cross_large.1 \
	stp_replace.1 \
	stp_replace_large.1 \
	stp_same_price.1 \
	stp_same_price_large.1 \
	stp_removal.1 \
	stp_removal_large.1 \
	stp_levels.1 \
	stp_levels_large.1 \
	stp_groups.1 \
	stp_groups_large.1 \
	stp_distance.1 \
	stp_distance_large.1 \
	stp_race.1 \
	stp_race_large.1 \
	stp_move.1 \
	stp_move_large.1 \
	stp_reset.1 \
	stp_reset_large.1 \
	stp_read.1 \
	stp_read_large.1 \
	stp_lanes_large.1 \
	stp_random.1 \
	stp_random.2 \
	stp_random_large.1 \
	stp_stress.1 \
	stp_stress.2 \
	stp_stress_large.1 \
	stp_throughput_large.1

# Extra plusargs of a test, by name; NAME_large takes those of NAME unless it has its own
TB_ARGS_backpressure := +ORDERS=10000
TB_ARGS_cfg_commits := +ORDERS=10000
TB_ARGS_random := +ORDERS=20000
TB_ARGS_random_large := +ORDERS=20000
TB_ARGS_throughput_large := +ORDERS=200000
TB_ARGS_legs_random := +ORDERS=10000
TB_ARGS_legs_throughput_large := +ORDERS=40000
TB_ARGS_legs_rate := +ORDERS=20000
TB_ARGS_pos_random := +ORDERS=20000
TB_ARGS_pos_throughput_large := +ORDERS=200000
TB_ARGS_luld_random := +ORDERS=10000
TB_ARGS_luld_random_large := +ORDERS=10000
TB_ARGS_luld_throughput_large := +ORDERS=200000
TB_ARGS_stp_random := +ORDERS=10000
TB_ARGS_stp_random_large := +ORDERS=10000
TB_ARGS_stp_stress := +ORDERS=20000
TB_ARGS_stp_throughput_large := +ORDERS=200000

TB_TOP := tb_mrg
TB_MODEL := dv/model/mrg_model.c
# The ordering, band and exposure checkers of dv/formal are bound into every run
TB_LISTS_small := rtl/macros.f rtl/small.f dv/tb/tb.f dv/formal/sva.f
TB_LISTS_large := rtl/macros.f rtl/large.f dv/tb/tb.f dv/formal/sva.f
# The large build runs with every RAM in flops. Its 17,008 register-file
# instances made its models the slowest part of the test and coverage builds,
# and the small build still runs every test on the macro tiling.
TB_DEFINES_small :=
TB_DEFINES_large := MRG_TB_LARGE MRG_RAM_BEHAVIOURAL

tb_name = $(word 1,$(subst ., ,$(1)))
tb_seed = $(word 2,$(subst ., ,$(1)))
tb_build = $(if $(filter %_large,$(call tb_name,$(1))),large,small)
tb_id = top_$(call tb_name,$(1))_$(call tb_seed,$(1))
tb_base = $(patsubst %_large,%,$(call tb_name,$(1)))
tb_args = $(if $(filter undefined,$(origin TB_ARGS_$(call tb_name,$(1)))),$(TB_ARGS_$(call tb_base,$(1))),$(TB_ARGS_$(call tb_name,$(1))))
tb_options = +TEST=$(call tb_name,$(1)) +SEED=$(call tb_seed,$(1)) $(call tb_args,$(1))

# Declare each run as a test of the Makefile, named top_NAME_SEED
define tb_declare
TESTS += $(call tb_id,$(1))
$(call tb_id,$(1))_TOP := $(TB_TOP)
$(call tb_id,$(1))_LISTS := $(TB_LISTS_$(call tb_build,$(1)))
$(call tb_id,$(1))_SOURCES := $(TB_MODEL)
$(call tb_id,$(1))_SEED := $(call tb_seed,$(1))
$(call tb_id,$(1))_DEFINES := $(TB_DEFINES_$(call tb_build,$(1)))
$(call tb_id,$(1))_OPTIONS := $(call tb_options,$(1))
endef
$(foreach test,$(TB_TESTS),$(eval $(call tb_declare,$(test))))

# The random test again with every register of the design started from random values
TESTS += top_random_start_6
top_random_start_6_TOP := $(TB_TOP)
top_random_start_6_LISTS := $(TB_LISTS_small)
top_random_start_6_SOURCES := $(TB_MODEL)
top_random_start_6_SEED := 6
top_random_start_6_OPTIONS := $(call SIM_RANDOM_START,6,mrg_small) +TEST=random +SEED=6 +ORDERS=5000

# Run one test: $(call TB_RUN,NAME.SEED)
TB_RUN = $(call SIM,$(TB_LISTS_$(call tb_build,$(1))),$(TB_MODEL),$(TB_TOP),$(call tb_seed,$(1)),$(TB_DEFINES_$(call tb_build,$(1))),$(call tb_options,$(1)))

TB_TARGETS := $(addprefix tb-,$(TB_TESTS))

.PHONY: tb $(TB_TARGETS)

# One test on its own: log and status land in TEST_DIR as tb-NAME.SEED
$(TB_TARGETS): tb-%:
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/tb-$*.status
	@echo "test $*: running"
	@if $(call TB_RUN,$*) > $(TEST_DIR)/tb-$*.log 2>&1 && \
			grep -q '^TEST $(call tb_name,$*) PASSED' $(TEST_DIR)/tb-$*.log; then \
		echo passed > $(TEST_DIR)/tb-$*.status; \
		echo "test $*: passed"; \
	else \
		echo failed > $(TEST_DIR)/tb-$*.status; \
		grep -h -m 20 -e 'ERROR' -e '^TEST ' -e 'Errors of kind' $(TEST_DIR)/tb-$*.log || true; \
		echo "test $*: FAILED, log in $(TEST_DIR)/tb-$*.log"; \
	fi

# Every top-level test, then the count; a test without a status has failed
tb: $(TB_TARGETS)
	@passed=0; failed=0; \
	for test in $(TB_TESTS); do \
		if [ "$$(cat $(TEST_DIR)/tb-$$test.status 2>/dev/null)" = passed ]; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	echo "top-level tests: $$passed passed, $$failed failed" | tee $(TEST_DIR)/tb-summary.txt; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
