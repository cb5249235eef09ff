# Mutant runs

MUTANT_DIR := $(BUILD)/mut
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_WAIVERS := dv/mutants/waivers.tsv
MUTANT_OPEN := dv/mutants/open.tsv
MUTANT_JOBS ?= $(shell nproc)
MUTANT_ROWS ?=

# A mutant's test ends at its first error, which is all that a kill needs. The
# testbench counts its later errors without printing them, so with the limit of
# make test a caught mutant ran on to the end of the test.
MUTANT_ERROR_LIMIT ?= 1

# Each row's tree runs make with the makefile that read this one, so a row's
# test is the same rule as in make test
MUTANT_ENV = MUTANT_MAKE='$(MAKE) --no-print-directory -f $(abspath $(firstword $(MAKEFILE_LIST))) \
	SIM_ERROR_LIMIT=$(MUTANT_ERROR_LIMIT)' \
	MUTANT_TESTS='$(TESTS)' MUTANT_DIR='$(MUTANT_DIR)' MUTANT_TABLE='$(MUTANT_TABLE)' \
	MUTANT_WAIVERS='$(MUTANT_WAIVERS)' MUTANT_OPEN='$(MUTANT_OPEN)' MUTANT_JOBS='$(MUTANT_JOBS)' \
	MUTANT_CHECK_FAILED='$(SIM_CHECK_FAILED)' MUTANT_BASE_FROM='$(mutant_base_from)' \
	MUTANT_BASE_SINCE='$(mutant_base_since)'

# mutant-base runs the tests that the rows use, as make test does. Named ahead
# of mutants in the same make call, it lets the runner take each test's result
# on the unmodified design from TEST_DIR instead of running the test again.
mutant_goals_before = $(if $(1),$(if $(filter mutants,$(firstword $(1))),,$(firstword $(1)) \
	$(call mutant_goals_before,$(wordlist 2,$(words $(1)),$(1)))))
mutant_base_from = $(if $(filter mutants,$(MAKECMDGOALS)),$(if $(filter mutant-base,\
	$(call mutant_goals_before,$(MAKECMDGOALS))),$(abspath $(TEST_DIR))))

# The runner takes only results written after this make call started, which
# is before any of its jobs
mutant_base_since := $(if $(mutant_base_from),$(shell date +%s%N))
MUTANT_BASE_TESTS := $(shell awk -F'\t' -v tests='$(TESTS)' ' \
	BEGIN { count = split(tests, list, " ") } \
	$$1 ~ /^(\#|id$$)/ || NF < 9 { next } \
	{ exact = 0; for (i = 1; i <= count; i++) if (list[i] == $$9) exact = 1; \
	  for (i = 1; i <= count; i++) \
	    if (exact ? list[i] == $$9 : list[i] ~ "^top_" $$9 "_[0-9]+$$") print list[i] }' \
	$(MUTANT_TABLE) | sort -u)

.PHONY: mutants mutant-base

mutant-base: $(addprefix test-,$(MUTANT_BASE_TESTS))

# The build check needs SIM_BUILD and the kill check SIM_CHECK_FAILED from the tool include
mutant_check = $(if $(SIM_BUILD),,$(error $@: SIM_BUILD is not defined in tools/tools.mk)) \
	$(if $(SIM_CHECK_FAILED),,$(error $@: SIM_CHECK_FAILED is not defined in tools/tools.mk))

mutants:
	$(mutant_check)
	@$(MUTANT_ENV) scripts/run_mutants.sh $(addprefix --row ,$(MUTANT_ROWS))

mutants-%:
	$(mutant_check)
	@$(MUTANT_ENV) scripts/run_mutants.sh --unit $* $(addprefix --row ,$(MUTANT_ROWS))

# Read and elaborate one test without running it, so that a mutant the
# simulator refuses is not taken for one that the test caught
mutant-build-%:
	$(mutant_check)
	$(if $($*_TOP),,$(error mutant-build-$*: no test $*))
	@$(call SIM_BUILD,$($*_LISTS),$($*_SOURCES),$($*_TOP),$($*_DEFINES))
