# Line and branch coverage

COVERAGE_DIR := $(BUILD)/cov
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_MIN := 90
COVERAGE_JOBS ?= $(shell nproc)
VERILATOR_COVERAGE ?= verilator_coverage

# Units by file name, rtl/mrg_UNIT.sv and rtl/mrg_UNIT_*.sv; the library is
# rtl/lib/, and the package, top and build tops make up the top
COVERAGE_UNITS := ord_rx ref collar vol band oid exec expo thr dec cfg

# The model's code is compiled at -O2. Its cold code, which registers the
# coverage points and runs once, is compiled at -O0, because the compiler takes
# most of an hour over one function of some 30,000 lines at -O2.
COVERAGE_BUILD := --binary --timing --assert --coverage-line --coverage-user \
	--x-initial unique --timescale $(SIM_TIMESCALE) -Wno-fatal -Wno-lint -Wno-style \
	-MAKEFLAGS 'OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O0' -j $(COVERAGE_JOBS)

# Tests that share a top, file lists, sources and macros share one model
coverage_key = $(firstword $(shell echo '$($(1)_TOP)|$($(1)_LISTS)|$($(1)_SOURCES)|$($(1)_DEFINES)' | md5sum))
$(foreach test,$(TESTS),$(eval coverage_model_$(test) := $(COVERAGE_DIR)/model/$(call coverage_key,$(test))))
COVERAGE_MODELS := $(sort $(foreach test,$(TESTS),$(coverage_model_$(test))))
COVERAGE_SOURCES := $(shell find rtl dv -type f -name '*.sv*' -o -type f -name '*.[ch]' -o -type f -name '*.f')

define coverage_model_rule
$(if $($(1)_TOP),,$(error coverage: test $(1) has no $(1)_TOP))
$(2)/model.stamp: $(COVERAGE_SOURCES) $(MAKEFILE_LIST)
	@echo "coverage: building $($(1)_TOP) for $(1)"
	@rm -rf $(2) && mkdir -p $(2)
	@$(VERILATOR) $(COVERAGE_BUILD) --top-module $($(1)_TOP) --Mdir $(2) -o model \
		$(addprefix -D,$($(1)_DEFINES)) $(addprefix -f ,$($(1)_LISTS)) $($(1)_SOURCES) \
		> $(2)/build.log 2>&1 || { tail -n 30 $(2)/build.log; \
		echo "coverage: build of $($(1)_TOP) FAILED, log in $(2)/build.log"; exit 1; }
	@touch $$@
endef
$(foreach model,$(COVERAGE_MODELS),$(eval $(call coverage_model_rule,$(firstword \
	$(foreach test,$(TESTS),$(if $(filter $(model),$(coverage_model_$(test))),$(test)))),$(model))))

# Run each test with its seed and plusargs. Its other options are the
# simulator's own, and the only ones the tests use start the design from
# random register values, which the model does with random reset values.
define coverage_run_rule
$(COVERAGE_DIR)/run/$(1).dat: $(coverage_model_$(1))/model.stamp $(MAKEFILE_LIST)
	@mkdir -p $(COVERAGE_DIR)/run
	@rm -f $$@
	@echo "coverage: running $(1)$(if $(filter-out +%,$($(1)_OPTIONS)), from random register values)"
	@if $(coverage_model_$(1))/model +verilator+seed+$($(1)_SEED) \
			$(if $(filter-out +%,$($(1)_OPTIONS)),+verilator+rand+reset+2) \
			+verilator+coverage+file+$$@.part $(filter +%,$($(1)_OPTIONS)) \
			> $(COVERAGE_DIR)/run/$(1).log 2>&1 && \
			grep -Eq '^TEST ([A-Za-z0-9_]+ )?PASSED' $(COVERAGE_DIR)/run/$(1).log; then \
		mv $$@.part $$@; \
	else \
		tail -n 20 $(COVERAGE_DIR)/run/$(1).log; \
		echo "coverage: $(1) FAILED, log in $(COVERAGE_DIR)/run/$(1).log"; \
		exit 1; \
	fi
endef
$(foreach test,$(TESTS),$(eval $(call coverage_run_rule,$(test))))

# Report
#
# Method: every run's points are merged by verilator_coverage, keyed by source
# file, line, column and kind after the instance and module names are dropped,
# so a line counts once however many instances and testbenches reach it. Only
# points in rtl/ are kept, less the exclusions, and verilator_coverage's own
# summary gives the figures per unit and in total: line is its line points
# (statement blocks, and some if and else arms, which it also files as lines),
# branch is its branch points (each arm of an if, case or ?:).
COVERAGE_SPLIT := \
	function unit(file, name) { \
		if (file ~ /^rtl\/lib\//) return "lib"; \
		name = file; sub(/^rtl\/mrg_/, "", name); sub(/\.sv$$/, "", name); \
		for (i = 1; i <= count; i++) \
			if (name == units[i] || index(name, units[i] "_") == 1) return units[i]; \
		return "top"; \
	} \
	BEGIN { count = split(unit_list, units, " "); FS = "\001" } \
	FILENAME == exclusions { \
		if ($$0 ~ /^[ \t]*(\#|$$)/) next; \
		split($$0, words, /[ \t]+/); \
		where = words[1]; reason = $$0; sub(/^[^ \t]+[ \t]*/, "", reason); \
		if (reason == "") { print "coverage: exclusion " where " has no reason" > "/dev/stderr"; bad = 1 } \
		file = where; first = 1; last = 1e9; \
		if (where ~ /:/) { \
			file = substr(where, 1, index(where, ":") - 1); range = substr(where, index(where, ":") + 1); \
			first = range + 0; last = (range ~ /-/) ? substr(range, index(range, "-") + 1) + 0 : first; \
		} \
		excluded++; ex_file[excluded] = file; ex_first[excluded] = first; ex_last[excluded] = last; \
		next; \
	} \
	/^C / { \
		file = ""; line = 0; \
		for (f = 1; f <= NF; f++) { \
			if (substr($$f, 1, 2) == "f\002") file = substr($$f, 3); \
			if (substr($$f, 1, 2) == "l\002") line = substr($$f, 3) + 0; \
		} \
		if (file !~ /^rtl\//) next; \
		for (e = 1; e <= excluded; e++) \
			if (file == ex_file[e] && line >= ex_first[e] && line <= ex_last[e]) { dropped++; next } \
		print > (dir "/unit_" unit(file) ".dat"); print > (dir "/total.dat"); \
	} \
	END { print "coverage: " excluded + 0 " exclusions drop " dropped + 0 " point records"; exit bad }

coverage_runs = $(foreach test,$(TESTS),$(COVERAGE_DIR)/run/$(test).dat)

coverage: $(coverage_runs)
	@echo "coverage: merging $(words $(TESTS)) runs"
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(coverage_runs)
	@test -f $(COVERAGE_EXCLUSIONS) || { echo "coverage: $(COVERAGE_EXCLUSIONS) is missing"; exit 1; }
	@rm -rf $(COVERAGE_DIR)/report && mkdir -p $(COVERAGE_DIR)/report
	@sed -e "s/\x01page\x02\(v_[a-z]*\)\/[^\x01']*/\x01page\x02\1/" -e "s/\x01h\x02[^\x01']*//" \
		$(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/report/plain.dat
	@awk -v dir=$(COVERAGE_DIR)/report -v exclusions=$(COVERAGE_EXCLUSIONS) \
		-v unit_list='$(COVERAGE_UNITS)' '$(COVERAGE_SPLIT)' \
		$(COVERAGE_EXCLUSIONS) $(COVERAGE_DIR)/report/plain.dat
	@cd $(COVERAGE_DIR)/report && failed=0 && \
	printf '%-8s %-24s %-24s\n' unit line branch | tee summary.txt && \
	for unit in $(COVERAGE_UNITS) lib top total; do \
		data=unit_$$unit.dat; [ $$unit = total ] && data=total.dat; \
		if [ ! -f $$data ]; then \
			echo "coverage: no points in unit $$unit" | tee -a summary.txt; failed=1; continue; \
		fi; \
		{ echo '# SystemC::Coverage-3'; cat $$data; } > $$unit.in.dat && \
		$(VERILATOR_COVERAGE) --write $$unit.merged.dat $$unit.in.dat && \
		$(VERILATOR_COVERAGE) --report summary $$unit.merged.dat > $$unit.txt 2>&1 || failed=1; \
		line=$$(sed -n 's/^ *line *: *//p' $$unit.txt); \
		branch=$$(sed -n 's/^ *branch *: *//p' $$unit.txt); \
		if [ -z "$$line" ] || [ -z "$$branch" ]; then \
			echo "coverage: summary of unit $$unit has no line or branch figure" | tee -a summary.txt; \
			failed=1; continue; \
		fi; \
		printf '%-8s %-24s %-24s\n' $$unit "$$line" "$$branch" | tee -a summary.txt; \
	done && \
	for kind in line branch; do \
		set -- $$(sed -n "s/^ *$$kind *: *[0-9.]*% *( *\([0-9]*\)\/ *\([0-9]*\)).*/\1 \2/p" total.txt); \
		if [ $$# -ne 2 ] || [ $$(( $$1 * 100 )) -lt $$(( $(COVERAGE_MIN) * $$2 )) ]; then \
			echo "coverage: $$kind coverage of rtl/ is below $(COVERAGE_MIN)%" | tee -a summary.txt; \
			failed=1; \
		fi; \
	done && \
	echo "coverage: summary in $(COVERAGE_DIR)/report/summary.txt" && \
	[ $$failed -eq 0 ]
