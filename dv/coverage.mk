# Line and branch coverage

COVERAGE_DIR := $(BUILD)/cov
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_MIN := 90
VERILATOR_COVERAGE ?= verilator_coverage

# Units by file name, rtl/mrg_UNIT.sv and rtl/mrg_UNIT_*.sv; the library is
# rtl/lib/, and the package, top and build tops make up the top
COVERAGE_UNITS := ord_rx ref collar vol band oid exec expo thr dec cfg leg pos luld stp

# Runs that are measured: the top-level tests of the large build, less the
# runs of 200,000 orders, and the three unit tests that reach points that no
# top-level test reaches. On the self-trade RTL these runs reached every line,
# branch and cover point that all 212 tests together reached, once the warm-up
# and counter carry tests ran on the large build too. The small build's model
# and the other unit models were then left out to keep CI within its time.
# Every test still runs in make test.
COVERAGE_UNIT_TESTS := tb_mrg_expo tb_mrg_pos tb_mrg_stp
COVERAGE_TESTS ?= $(foreach test,$(filter top_%,$(TESTS)),$(if $(findstring _large_,$(test)),$(if \
	$(findstring _throughput_,$(test)),,$(test)))) $(filter $(COVERAGE_UNIT_TESTS),$(TESTS))

# The design and the testbench's classes are compiled at COVERAGE_OPT, and the
# cold code at COVERAGE_COLD_OPT. Cold code is what Verilator files as slow
# (constructors, initial blocks and the registration of the coverage points)
# and the test tasks, each of which is one long coroutine that runs once per
# test. coverage_cold.py moves the test tasks into the slow classes after
# Verilator has run. They are 51 of the small top-level model's 268 files and
# 58% of its lines, and one of them compiled in 3.7 CPU-seconds at -O0 where
# it took 24.6 at -O2.
#
# Verilator splits every function at 250 statements and its files at 5,000, so
# the registration of some 38,000 coverage points of the top-level testbench
# compiles as several files in parallel. The C++ build runs under this make's
# job server, so make -jN bounds the compilers of all models together.
COVERAGE_OPT ?= -O2
COVERAGE_COLD_OPT ?= -O0

# The design code of the unit and library models is compiled at
# COVERAGE_UNIT_OPT instead. Their runs take a few seconds at most, so the
# compile is nearly all of their cost. The run-time library stays at
# COVERAGE_OPT, so that every model can share it.
COVERAGE_UNIT_OPT ?= -O1
COVERAGE_VERILATE := --cc --exe --main --timing --assert --coverage-line --coverage-user \
	--x-initial unique --timescale $(SIM_TIMESCALE) -Wno-fatal -Wno-lint -Wno-style \
	--output-split-cfuncs 250 --output-split 5000 --prefix Vmodel -o model
coverage_cxx = OPT_FAST=$(1) OPT_SLOW=$(COVERAGE_COLD_OPT) OPT_GLOBAL=$(COVERAGE_OPT)
coverage_model_cxx = $(call coverage_cxx,$(if $(filter top_%,$(1)),$(COVERAGE_OPT),$(COVERAGE_UNIT_OPT)))
COVERAGE_CXX := $(call coverage_cxx,$(COVERAGE_OPT))
COVERAGE_COLD := dv/scripts/coverage_cold.py

# Files excluded whole are left out of the instrumentation by a Verilator
# control file written from the exclusion list. Each model writes its own
# copy in its recipe, because a rule of its own was a short job that let
# make start the formal runs ahead of the models.
COVERAGE_CONTROL = { echo '`verilator_config'; \
	awk '!/^[ \t]*(\#|$$$$)/ && $$$$1 !~ /:/ { printf "coverage_off -file \"%s\"\n", $$$$1 }' \
	$(COVERAGE_EXCLUSIONS); } > $(1)

# The top-level testbench keeps each test task out of line, which its own
# control file allows
COVERAGE_TB_CONTROL := dv/tb/tb_mrg.vlt

# A test's model takes its macros from NAME_COVERAGE_DEFINES where the test
# has them, and from NAME_DEFINES otherwise. Tests that share a top, file
# lists, sources and macros share one model.
coverage_defines = $(if $(filter undefined,$(origin $(1)_COVERAGE_DEFINES)),$($(1)_DEFINES),$($(1)_COVERAGE_DEFINES))

# Name each model after the first test that uses it. The grouping stays in make
# because each test of a mutant row parses this file again, and a shell for
# each of the 151 tests took 1.2 of the 1.4 CPU-seconds of a parse.
coverage_empty :=
coverage_space := $(coverage_empty) $(coverage_empty)
coverage_signature = $(subst $(coverage_space),:,$(strip $($(1)_TOP)|$($(1)_LISTS)|$($(1)_SOURCES)|$(call coverage_defines,$(1))))
$(foreach test,$(COVERAGE_TESTS),$(eval coverage_signature_$(test) := $(call coverage_signature,$(test))))
coverage_first = $(firstword $(foreach other,$(COVERAGE_TESTS),$(if $(filter $(coverage_signature_$(1)),$(coverage_signature_$(other))),$(other))))
$(foreach test,$(COVERAGE_TESTS),$(eval coverage_model_$(test) := $(COVERAGE_DIR)/model/$(call coverage_first,$(test))))
COVERAGE_MODELS := $(sort $(foreach test,$(COVERAGE_TESTS),$(coverage_model_$(test))))
COVERAGE_SOURCES := $(shell find rtl dv -type f -name '*.sv*' -o -type f -name '*.[ch]' -o -type f -name '*.f')

# Verilator's run-time library is compiled once, in a model of an empty top
# verilated with the same options. Each model takes a copy of every run-time
# object that its own makefile would compile with exactly the same command,
# and compiles the rest itself. The runtime builds while the models are
# verilated, and each model waits for it only before its C++ compile.
COVERAGE_RUNTIME := $(COVERAGE_DIR)/runtime
COVERAGE_RUNTIME_CLASSES := verilated verilated_cov verilated_covergroup verilated_dpi \
	verilated_threads verilated_timing
COVERAGE_RUNTIME_SHARE := dv/scripts/coverage_runtime.py

$(COVERAGE_RUNTIME)/runtime.stamp: $(COVERAGE_RUNTIME_SHARE) $(MAKEFILE_LIST)
	@echo "coverage: building the Verilator run-time library"
	@rm -rf $(COVERAGE_RUNTIME) && mkdir -p $(COVERAGE_RUNTIME)
	@printf 'module mrg_cov_runtime;\n  initial begin\n    #1;\n    $$finish;\n  end\nendmodule\n' \
		> $(COVERAGE_RUNTIME)/runtime.sv
	@$(VERILATOR) $(COVERAGE_VERILATE) --top-module mrg_cov_runtime --Mdir $(COVERAGE_RUNTIME) \
		$(COVERAGE_RUNTIME)/runtime.sv > $(COVERAGE_RUNTIME)/build.log 2>&1 || \
		{ tail -n 30 $(COVERAGE_RUNTIME)/build.log; echo "coverage: Verilator on the runtime FAILED"; exit 1; }
	+@$(MAKE) --no-print-directory -C $(COVERAGE_RUNTIME) -f Vmodel.mk $(COVERAGE_CXX) \
		VM_GLOBAL_FAST='$(COVERAGE_RUNTIME_CLASSES)' $(addsuffix .o,$(COVERAGE_RUNTIME_CLASSES)) \
		>> $(COVERAGE_RUNTIME)/build.log 2>&1 || \
		{ tail -n 30 $(COVERAGE_RUNTIME)/build.log; echo "coverage: compile of the runtime FAILED"; exit 1; }
	@$(PYTHON) $(COVERAGE_RUNTIME_SHARE) record $(COVERAGE_RUNTIME) --classes '$(COVERAGE_RUNTIME_CLASSES)' \
		-- $(COVERAGE_CXX) VM_GLOBAL_FAST='$(COVERAGE_RUNTIME_CLASSES)' >> $(COVERAGE_RUNTIME)/build.log 2>&1 || \
		{ tail -n 5 $(COVERAGE_RUNTIME)/build.log; echo "coverage: recording the runtime FAILED"; exit 1; }
	@touch $@

define coverage_model_rule
$(if $($(1)_TOP),,$(error coverage: test $(1) has no $(1)_TOP))
$(2)/verilated.stamp: $(COVERAGE_SOURCES) $(COVERAGE_EXCLUSIONS) $(COVERAGE_TB_CONTROL) $(COVERAGE_COLD) $(MAKEFILE_LIST)
	@echo "coverage: building $($(1)_TOP) for $(1)"
	@rm -rf $(2) && mkdir -p $(2) && date +%s > $(2)/start
	@$(call COVERAGE_CONTROL,$(2)/coverage.vlt)
	@$(VERILATOR) $(COVERAGE_VERILATE) --top-module $($(1)_TOP) --Mdir $(2) $(2)/coverage.vlt $(COVERAGE_TB_CONTROL) \
		$(addprefix -D,$(call coverage_defines,$(1))) $(addprefix -f ,$($(1)_LISTS)) $($(1)_SOURCES) \
		> $(2)/build.log 2>&1 || { tail -n 30 $(2)/build.log; \
		echo "coverage: Verilator on $($(1)_TOP) FAILED, log in $(2)/build.log"; exit 1; }
	@$(PYTHON) $(COVERAGE_COLD) $(2) >> $(2)/build.log 2>&1 || { tail -n 5 $(2)/build.log; \
		echo "coverage: sorting the classes of $($(1)_TOP) FAILED, log in $(2)/build.log"; exit 1; }
	@touch $$@

$(2)/model.stamp: $(COVERAGE_RUNTIME)/runtime.stamp $(2)/verilated.stamp
	@$(PYTHON) $(COVERAGE_RUNTIME_SHARE) take $(COVERAGE_RUNTIME) --model $(2) -- $(call coverage_model_cxx,$(1)) \
		>> $(2)/build.log 2>&1 || { tail -n 5 $(2)/build.log; \
		echo "coverage: taking the runtime into $($(1)_TOP) FAILED, log in $(2)/build.log"; exit 1; }
	+@$(MAKE) --no-print-directory -C $(2) -f Vmodel.mk $(call coverage_model_cxx,$(1)) >> $(2)/build.log 2>&1 || \
		{ tail -n 30 $(2)/build.log; \
		echo "coverage: compile of $($(1)_TOP) FAILED, log in $(2)/build.log"; exit 1; }
	@echo "coverage: built $($(1)_TOP) for $(1) in $$$$(( $$$$(date +%s) - $$$$(cat $(2)/start) )) s"
	@touch $$@
endef
$(foreach model,$(COVERAGE_MODELS),$(eval $(call coverage_model_rule,$(firstword \
	$(foreach test,$(COVERAGE_TESTS),$(if $(filter $(model),$(coverage_model_$(test))),$(test)))),$(model))))

# Run each test with its seed and plusargs. Its other options are the
# simulator's own, and the only ones the tests use start the design from
# random register values, which the model does with random reset values.
# Files that a test writes into TEST_DIR go beside the run instead, so that
# a coverage run never overwrites what make test is checking.
coverage_args = $(subst $(TEST_DIR)/,$(COVERAGE_DIR)/run/$(1)-,$(filter +%,$($(1)_OPTIONS)))

define coverage_run_rule
$(COVERAGE_DIR)/run/$(1).dat: $(coverage_model_$(1))/model.stamp $(MAKEFILE_LIST)
	@mkdir -p $(COVERAGE_DIR)/run
	@rm -f $$@
	@echo "coverage: running $(1)$(if $(filter-out +%,$($(1)_OPTIONS)), from random register values)"
	@start=$$$$(date +%s); \
	if $(coverage_model_$(1))/model +verilator+seed+$($(1)_SEED) \
			$(if $(filter-out +%,$($(1)_OPTIONS)),+verilator+rand+reset+2) \
			+verilator+coverage+file+$$@.part $(call coverage_args,$(1)) \
			> $(COVERAGE_DIR)/run/$(1).log 2>&1 && \
			grep -Eq '^TEST ([A-Za-z0-9_]+ )?PASSED' $(COVERAGE_DIR)/run/$(1).log; then \
		mv $$@.part $$@; \
		echo "coverage: $(1) passed in $$$$(( $$$$(date +%s) - start )) s"; \
	else \
		tail -n 20 $(COVERAGE_DIR)/run/$(1).log; \
		echo "coverage: $(1) FAILED, log in $(COVERAGE_DIR)/run/$(1).log"; \
		exit 1; \
	fi
endef
$(foreach test,$(COVERAGE_TESTS),$(eval $(call coverage_run_rule,$(test))))

# Report
#
# Every run's points are merged by verilator_coverage. The report keeps the line
# and branch points of rtl/, less the exclusions, and merges them again keyed
# by source file, line, column and kind without the instance and module names,
# so a line counts once however many instances and testbenches reach it.
# verilator_coverage's own summary then gives the figures per unit and in
# total: line is its line points (statement blocks, and some if and else arms,
# which it also files as lines), branch is its branch points (each arm of an
# if, case or ?:). Every unit and the total must reach COVERAGE_MIN in both.
# The report then lists every cover point of the testbenches with its count,
# and fails when there is none or when one was never hit.
# Top-level runs are listed first, so that make starts their large models first
coverage_runs = $(foreach test,$(filter top_%,$(COVERAGE_TESTS)) $(filter-out top_%,$(COVERAGE_TESTS)),\
	$(COVERAGE_DIR)/run/$(test).dat)

# A parallel make starts the jobs of all its goals in one pass and starts a
# run whose model was still building only after that pass, behind every test
# and formal run of the same call. The runs therefore go through a make of
# their own, which starts each as soon as its model is built.
.PHONY: coverage-report

coverage:
	+@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-report

coverage-report: $(coverage_runs)
	@echo "coverage: merging $(words $(COVERAGE_TESTS)) runs"
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(coverage_runs)
	@rm -rf $(COVERAGE_DIR)/report
	@$(PYTHON) dv/scripts/coverage_report.py --merged $(COVERAGE_DIR)/merged.dat \
		--exclusions $(COVERAGE_EXCLUSIONS) --units '$(COVERAGE_UNITS)' --minimum $(COVERAGE_MIN) \
		--out $(COVERAGE_DIR)/report --tool $(VERILATOR_COVERAGE)
