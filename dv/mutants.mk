# Mutant runs

MUTANT_DIR := $(BUILD)/mut
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_WAIVERS := dv/mutants/waivers.tsv
MUTANT_OPEN := dv/mutants/open.tsv
MUTANT_JOBS ?= $(shell nproc)
MUTANT_ROWS ?=

# Each row's tree runs make with the makefile that read this one, so a row's
# test is the same rule as in make test
MUTANT_ENV = MUTANT_MAKE='$(MAKE) --no-print-directory -f $(abspath $(firstword $(MAKEFILE_LIST)))' \
	MUTANT_TESTS='$(TESTS)' MUTANT_DIR='$(MUTANT_DIR)' MUTANT_TABLE='$(MUTANT_TABLE)' \
	MUTANT_BASE_DIR='$(TEST_DIR)' \
	MUTANT_WAIVERS='$(MUTANT_WAIVERS)' MUTANT_OPEN='$(MUTANT_OPEN)' MUTANT_JOBS='$(MUTANT_JOBS)' \
	MUTANT_CHECK_FAILED='$(SIM_CHECK_FAILED)'

.PHONY: mutants

# The runs that the rows of one unit (or of all with an empty unit) need on the
# unmodified design: the declared test of a row's name, or else every
# top_NAME_SEED. They are the test rules of make test, so a call of make that
# runs both runs each of them once.
mutant_names = $(shell awk -F'\t' -v rows='$(MUTANT_ROWS)' -v unit='$(1)' \
	'NF >= 9 && $$1 !~ /^\#/ && $$1 != "id" && (rows == "" || index(" " rows " ", " " $$1 " ")) && \
	(unit == "" || $$4 == unit) { print $$9 }' $(MUTANT_TABLE) | sort -u)
mutant_number = $(if $(1),$(if $(subst 0,,$(subst 1,,$(subst 2,,$(subst 3,,$(subst 4,,$(subst \
	5,,$(subst 6,,$(subst 7,,$(subst 8,,$(subst 9,,$(1))))))))))),,$(1)))
mutant_runs = $(or $(filter $(1),$(TESTS)),$(foreach test,$(filter top_$(1)_%,$(TESTS)),\
	$(if $(call mutant_number,$(patsubst top_$(1)_%,%,$(test))),$(test))))
mutant_base_all = $(sort $(foreach name,$(call mutant_names,$(1)),$(call mutant_runs,$(name))))
mutant_base = $(filter top_%,$(call mutant_base_all,$(1))) $(filter-out top_%,$(call mutant_base_all,$(1)))

# The build check needs SIM_BUILD and the kill check SIM_CHECK_FAILED from the tool include
mutant_check = $(if $(SIM_BUILD),,$(error $@: SIM_BUILD is not defined in tools/tools.mk)) \
	$(if $(SIM_CHECK_FAILED),,$(error $@: SIM_CHECK_FAILED is not defined in tools/tools.mk))

mutants: $(addprefix test-,$(call mutant_base,))
	$(mutant_check)
	@$(MUTANT_ENV) scripts/run_mutants.sh $(addprefix --row ,$(MUTANT_ROWS))

mutants-%:
	$(mutant_check)
	+@$(MAKE) --no-print-directory $(addprefix test-,$(call mutant_base,$*))
	@$(MUTANT_ENV) scripts/run_mutants.sh --unit $* $(addprefix --row ,$(MUTANT_ROWS))

# Read and elaborate one test without running it, so that a mutant the
# simulator refuses is not taken for one that the test caught
mutant-build-%:
	$(mutant_check)
	$(if $($*_TOP),,$(error mutant-build-$*: no test $*))
	@$(call SIM_BUILD,$($*_LISTS),$($*_SOURCES),$($*_TOP),$($*_DEFINES))
