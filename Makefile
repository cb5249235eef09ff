# Merenguix-PTR build

include tools/tools.mk

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
TEST_DIR := $(BUILD)/test

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

# Builds
BUILDS := small large
small_TOP := mrg_small
small_LIST := rtl/small.f
large_TOP := mrg_large
large_LIST := rtl/large.f

LIB_LIST := rtl/lib.f
MACRO_LIST := rtl/macros.f
MACRO_MODELS := $(shell sed -e 's://.*::' $(MACRO_LIST))

# Lint
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
VERILATOR_LINT := --lint-only -Wall --quiet-stats $(VERILATOR_WAIVERS)
# Waived: a default arm under unique case keeps synthesis from inferring
# latches on unlisted values (case-redundant-default), and width casts that
# are identities in one build are needed in the other (useless-cast).
SLANG_LINT := -q -Wextra -Werror -Wno-case-redundant-default -Wno-useless-cast

# Library modules linted on their own, with parameters after each slash, so
# that every RAM mapping is read
LIB_LINT := \
	mrg_rst_sync \
	mrg_fifo \
	mrg_recip_rom \
	mrg_ram_1r1w \
	mrg_ram_1r1w/DEPTH=1024/WIDTH=40 \
	mrg_ram_1r1w/DEPTH=64/WIDTH=128 \
	mrg_ram_1r1w/DEPTH=16/WIDTH=300 \
	mrg_ram_1r1w/DEPTH=300/WIDTH=64 \
	mrg_ram_nr1w/READ_PORTS=5/DEPTH=64/WIDTH=48 \
	mrg_ram_nr1w/DEPTH=512/WIDTH=64

# Tests
# Each NAME in TESTS runs NAME_TOP from the file lists NAME_LISTS and the
# sources NAME_SOURCES (C model files included), with seed NAME_SEED, the
# macros NAME_DEFINES and the simulator options NAME_OPTIONS from tools.mk. A
# test passes when the simulator exits 0 and the testbench has printed a line
# that starts with TEST PASSED or TEST <name> PASSED. Unit and top-level
# tests are declared in dv/unit.mk and dv/tests.mk.
TESTS := lib lib_behavioural lib_random_start

lib_TOP := tb_mrg_lib
lib_LISTS := $(MACRO_LIST) $(LIB_LIST)
lib_SOURCES := dv/lib/tb_mrg_ram_check.sv dv/lib/tb_mrg_lib.sv
lib_SEED := 1

lib_behavioural_TOP := tb_mrg_lib
lib_behavioural_LISTS := $(LIB_LIST)
lib_behavioural_SOURCES := $(lib_SOURCES)
lib_behavioural_SEED := 2
lib_behavioural_DEFINES := MRG_RAM_BEHAVIOURAL

lib_random_start_TOP := tb_mrg_lib
lib_random_start_LISTS := $(lib_LISTS)
lib_random_start_SOURCES := $(lib_SOURCES)
lib_random_start_SEED := 3
lib_random_start_OPTIONS := $(call SIM_RANDOM_START,3,mrg_fifo)

include dv/unit.mk
include dv/tests.mk
include dv/mutants.mk
include dv/coverage.mk
include tools/synth.mk

.PHONY: all help lint test elab coverage formal mutants synth pnr versions clean
.PHONY: lint-rom lint-lib lint-tb $(addprefix lint-,$(BUILDS))
.PHONY: elab-lib $(addprefix elab-,$(BUILDS)) $(addprefix test-,$(TESTS))

all: lint test elab

help:
	@echo "Targets:"
	@echo "  lint      Verilator and slang on the library and on each build"
	@echo "  test      every test in TESTS (one test: make test TESTS=NAME)"
	@echo "  elab      synthesis lint of the library and of each build, and the check"
	@echo "            that no input port reaches an output port through logic alone"
	@echo "  all       lint, test and elab"
	@echo "  versions  tool versions"
	@echo "  clean     remove $(BUILD)/"

# Check the generated ROM against its script
lint-rom:
	@echo "lint: rtl/lib/mrg_recip_rom.sv against scripts/gen_recip_rom.py"
	@$(PYTHON) scripts/gen_recip_rom.py | diff -q - rtl/lib/mrg_recip_rom.sv >/dev/null || \
		{ echo "lint: rtl/lib/mrg_recip_rom.sv differs from its generator"; exit 1; }

# Check that every top-level test task carries the metacomment that keeps it
# out of line in the coverage model, whose build otherwise takes far longer
lint-tb:
	@echo "lint: test tasks of the top-level testbench"
	@$(PYTHON) dv/scripts/check_test_tasks.py $(wildcard dv/tb/tb_mrg_tests*.svh)

# Lint each library module
lib_top = $(firstword $(subst /, ,$(1)))
lib_params = $(wordlist 2,$(words $(subst /, ,$(1))),$(subst /, ,$(1)))

define lint_lib_one
@echo "lint: $(subst /, ,$(1))"
@$(VERILATOR) $(VERILATOR_LINT) --top-module $(call lib_top,$(1)) \
	$(addprefix -G,$(call lib_params,$(1))) -f $(MACRO_LIST) -f $(LIB_LIST)
@$(SLANG) $(SLANG_LINT) --top $(call lib_top,$(1)) \
	$(addprefix -G,$(call lib_params,$(1))) -f $(MACRO_LIST) -f $(LIB_LIST)

endef

lint-lib:
	$(foreach config,$(LIB_LINT),$(call lint_lib_one,$(config)))

# Lint a build
$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $($*_TOP) with Verilator"
	@$(VERILATOR) $(VERILATOR_LINT) --top-module $($*_TOP) -f $(MACRO_LIST) -f $($*_LIST)
	@echo "lint: $($*_TOP) with slang"
	@$(SLANG) $(SLANG_LINT) --top $($*_TOP) -f $(MACRO_LIST) -f $($*_LIST)

lint: lint-rom lint-tb lint-lib $(addprefix lint-,$(BUILDS))

# Run one test and record its result and its seconds, which the mutant runner
# reads when it runs in the same make call
define test_rule
test-$(1):
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/$(1).status $(TEST_DIR)/$(1).seconds
	@echo "test $(1): running"
	@start=$$$$(date +%s); \
	if $$(call SIM,$$($(1)_LISTS),$$($(1)_SOURCES),$$($(1)_TOP),$$($(1)_SEED),$$($(1)_DEFINES),$$($(1)_OPTIONS)) \
			> $(TEST_DIR)/$(1).log 2>&1 && grep -Eq '^TEST ([A-Za-z0-9_]+ )?PASSED' $(TEST_DIR)/$(1).log; then \
		echo $$$$(( $$$$(date +%s) - start )) > $(TEST_DIR)/$(1).seconds; \
		echo passed > $(TEST_DIR)/$(1).status; \
		echo "test $(1): passed"; \
	else \
		echo $$$$(( $$$$(date +%s) - start )) > $(TEST_DIR)/$(1).seconds; \
		echo failed > $(TEST_DIR)/$(1).status; \
		tail -n 20 $(TEST_DIR)/$(1).log; \
		echo "test $(1): FAILED, log in $(TEST_DIR)/$(1).log"; \
	fi
endef
$(foreach test,$(TESTS),$(eval $(call test_rule,$(test))))

# Checks that read what the tests wrote; each NAME in CHECKS has a rule
# check-NAME that writes passed or failed into $(TEST_DIR)/NAME.status
CHECKS ?=

# Count results; a test without a result has failed
test: $(addprefix test-,$(TESTS)) $(addprefix check-,$(CHECKS))
	@passed=0; failed=0; \
	for test in $(TESTS) $(CHECKS); do \
		if [ "$$(cat $(TEST_DIR)/$$test.status 2>/dev/null)" = passed ]; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	echo "$$passed passed, $$failed failed" | tee $(TEST_DIR)/summary.txt; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# Synthesis lint
define elab_lib_one
@echo "elab: $(subst /, ,$(1))"
@$(call ELAB,$(call lib_top,$(1)),$(LIB_LIST),$(MACRO_MODELS),$(call lib_params,$(1))) \
	> $(BUILD)/elab/lib.log 2>&1 || { cat $(BUILD)/elab/lib.log; echo "elab: FAILED"; exit 1; }

endef

elab-lib:
	@mkdir -p $(BUILD)/elab
	$(foreach config,$(LIB_LINT),$(call elab_lib_one,$(config)))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $($*_TOP)"
	@$(call ELAB,$($*_TOP),$($*_LIST),$(MACRO_MODELS)) > $(BUILD)/elab/$*.log 2>&1 || \
		{ cat $(BUILD)/elab/$*.log; echo "elab: $($*_TOP) FAILED"; exit 1; }
	@echo "elab: $($*_TOP) paths from input to output ports"
	@rm -f $(BUILD)/elab/$*-paths.txt
	@$(call PORT_PATHS,$($*_TOP),$($*_LIST),$(MACRO_MODELS),$(BUILD)/elab/$*-paths.txt) \
		> $(BUILD)/elab/$*-paths.log 2>&1 || \
		{ cat $(BUILD)/elab/$*-paths.log; echo "elab: $($*_TOP) FAILED"; exit 1; }
	@$(PYTHON) scripts/check_port_paths.py $(BUILD)/elab/$*-paths.txt || \
		{ echo "elab: $($*_TOP) FAILED"; exit 1; }

elab: elab-lib $(addprefix elab-,$(BUILDS))

include dv/formal/formal.mk

# The longest formal run, which formal.mk lists first. CI names it ahead of its
# other goals, because behind the coverage models it started last of all.
.PHONY: formal-first
formal-first: formal-$(firstword $(FORMAL_RUNS))

versions:
	@$(TOOL_VERSIONS)
	@$(VERILATOR) --version
	@$(SLANG) --version
	@$(YOSYS) --version

clean:
	rm -rf $(BUILD)
