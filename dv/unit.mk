# Unit testbenches, which draw their stimulus from +SEED=N

TESTS += tb_mrg_expo

tb_mrg_expo_TOP := tb_mrg_expo
tb_mrg_expo_LISTS := dv/unit/tb_mrg_expo.f
tb_mrg_expo_SEED := 1
tb_mrg_expo_OPTIONS := +SEED=$(tb_mrg_expo_SEED)

TESTS += tb_mrg_exec_amt

tb_mrg_exec_amt_TOP := tb_mrg_exec_amt
tb_mrg_exec_amt_LISTS := dv/unit/tb_mrg_exec_amt.f
tb_mrg_exec_amt_SEED := 1
tb_mrg_exec_amt_OPTIONS := +SEED=$(tb_mrg_exec_amt_SEED)

TESTS += tb_mrg_exec tb_mrg_exec_large

tb_mrg_exec_TOP := tb_mrg_exec
tb_mrg_exec_LISTS := dv/unit/tb_mrg_exec.f
tb_mrg_exec_SEED := 1
tb_mrg_exec_OPTIONS := +SEED=$(tb_mrg_exec_SEED)

tb_mrg_exec_large_TOP := tb_mrg_exec
tb_mrg_exec_large_LISTS := $(tb_mrg_exec_LISTS)
tb_mrg_exec_large_SEED := 2
tb_mrg_exec_large_DEFINES := MRG_TB_LARGE
tb_mrg_exec_large_OPTIONS := +SEED=$(tb_mrg_exec_large_SEED)

TESTS += tb_mrg_cfg

tb_mrg_cfg_TOP := tb_mrg_cfg
tb_mrg_cfg_LISTS := dv/unit/tb_mrg_cfg.f
tb_mrg_cfg_SEED := 1
tb_mrg_cfg_OPTIONS := +SEED=$(tb_mrg_cfg_SEED)

TESTS += tb_mrg_pos

tb_mrg_pos_TOP := tb_mrg_pos
tb_mrg_pos_LISTS := dv/unit/tb_mrg_pos.f
tb_mrg_pos_SEED := 1
tb_mrg_pos_OPTIONS := +SEED=$(tb_mrg_pos_SEED)

TESTS += tb_mrg_stp tb_mrg_stp_large

tb_mrg_stp_TOP := tb_mrg_stp
tb_mrg_stp_LISTS := dv/unit/tb_mrg_stp.f
tb_mrg_stp_SEED := 1
tb_mrg_stp_OPTIONS := +SEED=$(tb_mrg_stp_SEED)

tb_mrg_stp_large_TOP := tb_mrg_stp
tb_mrg_stp_large_LISTS := $(tb_mrg_stp_LISTS)
tb_mrg_stp_large_SEED := 2
tb_mrg_stp_large_DEFINES := MRG_TB_LARGE
tb_mrg_stp_large_OPTIONS := +SEED=$(tb_mrg_stp_large_SEED)

# The unit from random register and RAM contents, which reset and the clear
# must bring to a known state
TESTS += tb_mrg_stp_random_start

tb_mrg_stp_random_start_TOP := tb_mrg_stp
tb_mrg_stp_random_start_LISTS := $(tb_mrg_stp_LISTS)
tb_mrg_stp_random_start_SEED := 3
tb_mrg_stp_random_start_OPTIONS := +SEED=$(tb_mrg_stp_random_start_SEED) \
	$(call SIM_RANDOM_START,$(tb_mrg_stp_random_start_SEED),mrg_stp)

TESTS += tb_mrg_thr

tb_mrg_thr_TOP := tb_mrg_thr
tb_mrg_thr_LISTS := dv/unit/tb_mrg_thr.f
tb_mrg_thr_SEED := 1
tb_mrg_thr_OPTIONS := +SEED=$(tb_mrg_thr_SEED)

TESTS += tb_mrg_band_sqrt tb_mrg_vol_band

tb_mrg_band_sqrt_TOP := tb_mrg_band_sqrt
tb_mrg_band_sqrt_LISTS := dv/unit/tb_mrg_band_sqrt.f
tb_mrg_band_sqrt_SEED := 1
tb_mrg_band_sqrt_OPTIONS := +SEED=$(tb_mrg_band_sqrt_SEED) +sqrt_csv=$(TEST_DIR)/sqrt.csv

tb_mrg_vol_band_TOP := tb_mrg_vol_band
tb_mrg_vol_band_LISTS := dv/unit/tb_mrg_vol_band.f
tb_mrg_vol_band_SOURCES := dv/model/mrg_model.c
tb_mrg_vol_band_SEED := 1
tb_mrg_vol_band_OPTIONS := +SEED=$(tb_mrg_vol_band_SEED) \
	+vol_csv=$(TEST_DIR)/vol_small.csv +vol_csv_large=$(TEST_DIR)/vol_large.csv \
	+vol_status_csv=$(TEST_DIR)/vol_status_small.csv +vol_status_csv_large=$(TEST_DIR)/vol_status_large.csv

# Check the logged roots and variances against double precision, and the
# model's own series with auctions
CHECKS += vol_numpy
VOL_SERIES := vol_large vol_status_small vol_status_large

check-vol_numpy: test-tb_mrg_band_sqrt test-tb_mrg_vol_band
	@echo "check vol_numpy: running"
	@rm -f $(TEST_DIR)/vol_auction.csv $(TEST_DIR)/test_model_vol
	@failed=0; \
	$(PYTHON) dv/scripts/check_vol.py --sqrt $(TEST_DIR)/sqrt.csv --vol $(TEST_DIR)/vol_small.csv \
		> $(TEST_DIR)/vol_numpy.log 2>&1 || failed=1; \
	for series in $(VOL_SERIES); do \
		echo "check vol_numpy: $$series"; \
		$(PYTHON) dv/scripts/check_vol.py --vol $(TEST_DIR)/$$series.csv >> $(TEST_DIR)/vol_numpy.log 2>&1 || failed=1; \
	done; \
	echo "check vol_numpy: model auction series"; \
	{ $(CC) -std=c11 -O2 -Wall -Wextra -Werror -o $(TEST_DIR)/test_model_vol dv/model/test_model.c && \
		$(TEST_DIR)/test_model_vol --vol-csv $(TEST_DIR)/vol_auction.csv && \
		$(PYTHON) dv/scripts/check_vol.py --vol $(TEST_DIR)/vol_auction.csv; } >> $(TEST_DIR)/vol_numpy.log 2>&1 || failed=1; \
	if [ $$failed -eq 0 ]; then \
		echo passed > $(TEST_DIR)/vol_numpy.status; echo "check vol_numpy: passed"; \
	else \
		echo failed > $(TEST_DIR)/vol_numpy.status; cat $(TEST_DIR)/vol_numpy.log; \
		echo "check vol_numpy: FAILED"; \
	fi

TESTS += tb_mrg_oid

tb_mrg_oid_TOP := tb_mrg_oid
tb_mrg_oid_LISTS := dv/unit/tb_mrg_oid.f
tb_mrg_oid_SEED := 1
tb_mrg_oid_OPTIONS := +SEED=$(tb_mrg_oid_SEED)

TESTS += tb_mrg_leg

tb_mrg_leg_TOP := tb_mrg_leg
tb_mrg_leg_LISTS := dv/unit/tb_mrg_leg.f
tb_mrg_leg_SEED := 1
tb_mrg_leg_OPTIONS := +SEED=$(tb_mrg_leg_SEED)

TESTS += tb_mrg_leg_large

tb_mrg_leg_large_TOP := tb_mrg_leg
tb_mrg_leg_large_LISTS := $(tb_mrg_leg_LISTS)
tb_mrg_leg_large_SEED := 2
tb_mrg_leg_large_DEFINES := MRG_TB_LARGE
tb_mrg_leg_large_OPTIONS := +SEED=$(tb_mrg_leg_large_SEED)

# Its coverage model keeps every RAM in flops, as the large top-level tests do.
# With the register-file models Verilator wrote 738,669 lines of C++ for it,
# and the model took three times as long to build. The library tests and the
# small build still cover the macro tiling.
tb_mrg_leg_large_COVERAGE_DEFINES := MRG_TB_LARGE MRG_RAM_BEHAVIOURAL

# Run the reference model's own directed test
CHECKS += model

check-model:
	@mkdir -p $(TEST_DIR)
	@echo "check model: running"
	@if $(CC) -std=c11 -O2 -Wall -Wextra -Werror -o $(TEST_DIR)/test_model dv/model/test_model.c \
			> $(TEST_DIR)/model.log 2>&1 && $(TEST_DIR)/test_model >> $(TEST_DIR)/model.log 2>&1 && \
		grep -Eq '^[0-9]+ passed, 0 failed' $(TEST_DIR)/model.log; then \
		echo passed > $(TEST_DIR)/model.status; echo "check model: passed"; \
	else \
		echo failed > $(TEST_DIR)/model.status; tail -n 20 $(TEST_DIR)/model.log; \
		echo "check model: FAILED"; \
	fi

TESTS += tb_mrg_leg_lane

tb_mrg_leg_lane_TOP := tb_mrg_leg_lane
tb_mrg_leg_lane_LISTS := dv/unit/tb_mrg_leg_lane.f
tb_mrg_leg_lane_SEED := 1
tb_mrg_leg_lane_OPTIONS := +SEED=$(tb_mrg_leg_lane_SEED)

TESTS += tb_mrg_ref tb_mrg_ref_large

tb_mrg_ref_TOP := tb_mrg_ref
tb_mrg_ref_LISTS := dv/unit/tb_mrg_ref.f
tb_mrg_ref_SEED := 1
tb_mrg_ref_OPTIONS := +SEED=$(tb_mrg_ref_SEED)

tb_mrg_ref_large_TOP := tb_mrg_ref
tb_mrg_ref_large_LISTS := $(tb_mrg_ref_LISTS)
tb_mrg_ref_large_SEED := 2
tb_mrg_ref_large_DEFINES := MRG_TB_LARGE
tb_mrg_ref_large_OPTIONS := +SEED=$(tb_mrg_ref_large_SEED)

# Multi-leg smoke of the whole block, with a directed bench of its own
TESTS += tb_mrg_leg_top

tb_mrg_leg_top_TOP := tb_mrg_leg_top
tb_mrg_leg_top_LISTS := dv/unit/tb_mrg_leg_top.f
tb_mrg_leg_top_SEED := 1

TESTS += tb_mrg_luld tb_mrg_luld_large

tb_mrg_luld_TOP := tb_mrg_luld
tb_mrg_luld_LISTS := dv/unit/tb_mrg_luld.f
tb_mrg_luld_SEED := 1
tb_mrg_luld_OPTIONS := +SEED=$(tb_mrg_luld_SEED)

tb_mrg_luld_large_TOP := tb_mrg_luld
tb_mrg_luld_large_LISTS := $(tb_mrg_luld_LISTS)
tb_mrg_luld_large_SEED := 2
tb_mrg_luld_large_DEFINES := MRG_TB_LARGE
tb_mrg_luld_large_OPTIONS := +SEED=$(tb_mrg_luld_large_SEED)
