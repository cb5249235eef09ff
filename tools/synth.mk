# Synthesis, layout and equivalence

FLOW_HOME ?= /opt/orfs/flow

SYN_DIR := $(BUILD)/syn
PNR_DIR := $(BUILD)/pnr
SYN_REPORT = $(or $(PYTHON),python3) tools/synth_report.py

# Limits in seconds; a run that reaches one fails. Layout of the reduced
# build takes well over an hour on three cores.
SYN_TIMEOUT ?= 3600
PNR_TIMEOUT ?= 14400
EQ_TIMEOUT ?= 3600

# Slow-corner cells, then the register files, whose Liberty comes last
# because the first library sets the time unit
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYN_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))
SYN_LIBS := $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
SYN_MACRO_MODELS := rtl/macros.f

# Cells that the platform keeps out of every netlist
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_SDC := syn/constraints.sdc

# Builds: the full large build, the small build for gate-level tests, the
# reduced build that is placed and routed, and the plan unit alone at the
# large build's size, whose collar arithmetic is timed on its own
SYN_BUILDS := large small pnr luld
SYN_large_TOP := mrg_large
SYN_large_LIST := rtl/large.f
SYN_small_TOP := mrg_small
SYN_small_LIST := rtl/small.f
SYN_pnr_TOP := mrg_pnr
SYN_pnr_LIST := rtl/pnr.f
SYN_pnr_UNITS := mrg_ord_rx mrg_collar mrg_leg_lane mrg_ref mrg_dec mrg_leg mrg_oid mrg_exec \
	mrg_thr mrg_expo mrg_pos mrg_vol_rx mrg_vol_merge mrg_vol_state mrg_vol_var mrg_band mrg_luld mrg_stp mrg_cfg
SYN_pnr_OPTIONS = $(addprefix inplace=,$(SYN_pnr_UNITS))
SYN_luld_TOP := mrg_luld
SYN_luld_LIST := rtl/large.f
SYN_luld_OPTIONS := param=CFG=mrg_pkg::CFG_LARGE

# Synthesize one build with the project's script
#   $(call SYNTH_RUN,top,file lists,output folder,extra words)
SYNTH_RUN = $(GATESYN) --run-record $(3)/run.json tools/synth.tcl top=$(1) out=$(3) \
	sdc=$(SYN_SDC) threads=$(SYNTH_THREADS) $(addprefix list=,$(2)) $(addprefix lib=,$(SYN_LIBS)) \
	$(foreach pattern,$(SYN_DONT_USE),'dont_use=$(pattern)') $(4)

# Run a command under a time limit and record its exit status and wall time
#   $(call RUN_TIMED,limit,status file,command,log)
RUN_TIMED = start=$$(date +%s); \
	timeout $(1) $(3) > $(4) 2>&1; \
	echo "exit $$? seconds $$(( $$(date +%s) - start ))" > $(2)

.PHONY: synth $(addprefix synth-,$(SYN_BUILDS)) pnr pnr-layout pnr-eqcheck pnr-eqcheck-rtl \
	pnr-eqcheck-layout

synth: synth-large

$(addprefix synth-,$(SYN_BUILDS)): synth-%:
	@rm -rf $(SYN_DIR)/$*
	@mkdir -p $(SYN_DIR)/$*
	@echo "synth: $(SYN_$*_TOP), log in $(SYN_DIR)/$*/synth.log"
	@$(call RUN_TIMED,$(SYN_TIMEOUT),$(SYN_DIR)/$*/status.txt, \
		$(call SYNTH_RUN,$(SYN_$*_TOP),$(SYN_$*_LIST),$(SYN_DIR)/$*,$(SYN_$*_OPTIONS)), \
		$(SYN_DIR)/$*/synth.log)
	@$(SYN_REPORT) synth $(SYN_DIR)/$* $(SYN_$*_TOP)

# Layout of the reduced build
# The netlist and constraints are put in place of the flow's own synthesis
# results, and make is told they are old, so the flow starts at floorplan.
PNR_TOP := $(SYN_pnr_TOP)
PNR_CONFIG := syn/config.mk
PNR_NETLIST := $(SYN_DIR)/pnr/$(PNR_TOP)_flat.v
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_TOP)/base
PNR_KEEP_SYNTH = -o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc

pnr-layout: synth-pnr
	@rm -rf $(addprefix $(PNR_DIR)/,results logs reports objects flow.log status.txt)
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: placing and routing $(PNR_TOP), log in $(PNR_DIR)/flow.log"
	@cd $(PNR_DIR) && $(call RUN_TIMED,$(PNR_TIMEOUT),status.txt, \
		$(call PNR,$(FLOW_HOME)/Makefile,$(abspath $(PNR_CONFIG)),$(abspath $(PNR_NETLIST)),$(PNR_KEEP_SYNTH) finish), \
		flow.log)
	@$(SYN_REPORT) pnr $(PNR_DIR) $(PNR_TOP)

# Equivalence of the routed netlist with the RTL
# The reduced build is synthesized with each unit kept in place, with the
# ports of its text. Each unit of the hierarchical netlist is proved against
# the RTL of that unit at the build's configuration. The top level, which
# holds the reset synchronizer, the kill delay and the wiring, is proved
# against the RTL with every unit a box on both sides, compared at its pins.
# The routed netlist is then proved against the hierarchical netlist,
# register by register, because layout adds buffers and resizes cells but
# moves no register.
# The checker refuses inputs in its working folder, so they go one folder
# below it. The register files are boxes in the references and cells in the
# netlists, and all take their pins from the Liberty files.
EQ_DIR := $(PNR_DIR)/eqcheck
EQ_SYNTH ?= synth-pnr
EQ_HIER_NETLIST := $(SYN_DIR)/pnr/$(PNR_TOP).v
EQ_CFG := CFG=mrg_pkg::CFG_PNR
# The lane part of the multi-leg unit has no size of its own and takes no
# CFG, and a parameter that the top lacks stops the reference (SV-001).
EQ_NO_CFG_UNITS := mrg_leg_lane
EQ_THREADS ?= $(SYNTH_THREADS)
SYN_NOTHING :=
comma := ,
SYN_SPACE := $(SYN_NOTHING) $(SYN_NOTHING)
EQ_LIBERTY := [$(subst $(SYN_SPACE),$(comma)$(SYN_SPACE),$(foreach lib,$(SYN_LIBS),'$(lib)'))]

# Write a job file
#   $(call EQ_JOB,golden files,candidate files,top,commands that print further keys)
# Files are given as a quoted list, as 'in/ref.v', 'in/ref.v.boxes'.
EQ_JOB = { \
	echo "input_paths:"; \
	echo "  - [$(1)]"; \
	echo "  - [$(2)]"; \
	echo "verilog_design1_top: '$(3)'"; \
	echo "verilog_design2_top: '$(3)'"; \
	echo "liberty_files: $(EQ_LIBERTY)"; \
	echo "clock: ['clk']"; \
	echo "report_json: report.json"; \
	echo "budget_wall_s: $(EQ_TIMEOUT)"; \
	echo "threads: $(EQ_THREADS)"; \
	$(4) \
	}

# The RAM wrapper returns x on a read without enable, so an x of the
# reference may take any value, and datapath registers without reset may
# hold any value once reset is seen. Reset is held for four clocks, two more
# than the reset synchronizer needs. On the top level the control rule finds
# no partner of its own in the reference for the last flop of the reset
# synchronizer, so it is turned off there. The internal reset comes straight
# from that flop, and glitches on it are not checked.
EQ_RTL_KEYS = \
	echo "mode: replace"; \
	echo "golden_x: dont_care"; \
	echo "coarse_cells: true"; \
	echo "reset: {rst_n: 0}"; \
	echo "reset_cycles: 4"; \
	echo "unset_registers: chosen_after_reset";

EQ_TOP_KEYS = $(EQ_RTL_KEYS) echo "control_rule: off";

EQ_LAYOUT_KEYS = echo "mode: strict";

# Copy one module of a netlist, and refuse a module that was written in
# variants or not at all
#   $(call EQ_MODULE,netlist,module,output)
EQ_MODULE = \
	variants=$$(grep -c -E '^module \\?$(2)[$$(]' $(1)); \
	[ "$$variants" -eq 1 ] || { echo "eqcheck: $(1) holds $$variants modules named $(2)"; exit 1; }; \
	awk '/^module $(2)\(/ { copy = 1 } copy { print } copy && /^endmodule/ { exit }' $(1) > $(3)

EQ_UNITS := $(SYN_pnr_UNITS)
EQ_UNIT_TARGETS := $(addprefix pnr-eqcheck-unit-,$(EQ_UNITS))

.PHONY: pnr-eqcheck-top $(EQ_UNIT_TARGETS)

$(EQ_UNIT_TARGETS): pnr-eqcheck-unit-%: $(EQ_SYNTH)
	@rm -rf $(EQ_DIR)/unit/$*
	@mkdir -p $(EQ_DIR)/unit/$*/in
	@$(call EQ_REF,$*,$(SYN_MACRO_MODELS) $(SYN_pnr_LIST),$(SYN_MACROS),$(EQ_DIR)/unit/$*/in/ref.v,$(if $(filter $*,$(EQ_NO_CFG_UNITS)),,$(EQ_CFG))) \
		> $(EQ_DIR)/unit/$*/ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/unit/$*/ref.log; echo "eqcheck: reference of $* FAILED"; exit 1; }
	@$(call EQ_MODULE,$(EQ_HIER_NETLIST),$*,$(EQ_DIR)/unit/$*/in/syn.v)
	@$(call EQ_JOB,'in/ref.v','in/syn.v',$*,$(EQ_RTL_KEYS)) > $(EQ_DIR)/unit/$*/job.yaml
	@echo "eqcheck: proving $* of $(PNR_TOP) against its RTL, log in $(EQ_DIR)/unit/$*/eqcheck.log"
	@cd $(EQ_DIR)/unit/$* && $(call RUN_TIMED,$$(( $(EQ_TIMEOUT) + 300 )),status.txt,$(call EQ,job.yaml),eqcheck.log)
	@$(SYN_REPORT) eq $(EQ_DIR)/unit/$*

# The units are boxes in both designs. The reference is written from the
# design as elaborated with its hierarchy, because a box cannot take the type
# parameters of the units.
pnr-eqcheck-top: $(EQ_SYNTH)
	@rm -rf $(EQ_DIR)/top
	@mkdir -p $(EQ_DIR)/top/in
	@$(call EQ_ELAB,$(PNR_TOP),$(SYN_MACRO_MODELS) $(SYN_pnr_LIST),$(SYN_MACROS),$(EQ_DIR)/top/elaborated.v) \
		> $(EQ_DIR)/top/elab.log 2>&1 || { tail -n 20 $(EQ_DIR)/top/elab.log; echo "eqcheck: elaboration FAILED"; exit 1; }
	@$(call EQ_REF,$(PNR_TOP),,$(EQ_UNITS),$(EQ_DIR)/top/in/ref.v) $(EQ_DIR)/top/elaborated.v \
		> $(EQ_DIR)/top/ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/top/ref.log; echo "eqcheck: reference FAILED"; exit 1; }
	@$(call EQ_MODULE,$(EQ_HIER_NETLIST),$(PNR_TOP),$(EQ_DIR)/top/in/syn.v)
	@$(call EQ_JOB,'in/ref.v'$(comma) 'in/ref.v.boxes','in/syn.v'$(comma) 'in/ref.v.boxes',$(PNR_TOP),$(EQ_TOP_KEYS)) \
		> $(EQ_DIR)/top/job.yaml
	@echo "eqcheck: proving the top level of $(PNR_TOP) against its RTL, log in $(EQ_DIR)/top/eqcheck.log"
	@cd $(EQ_DIR)/top && $(call RUN_TIMED,$$(( $(EQ_TIMEOUT) + 300 )),status.txt,$(call EQ,job.yaml),eqcheck.log)
	@$(SYN_REPORT) eq $(EQ_DIR)/top

pnr-eqcheck-rtl: $(EQ_UNIT_TARGETS) pnr-eqcheck-top

pnr-eqcheck-layout: pnr-layout
	@rm -rf $(EQ_DIR)/layout
	@mkdir -p $(EQ_DIR)/layout/in
	@cp $(EQ_HIER_NETLIST) $(EQ_DIR)/layout/in/syn.v
	@cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/layout/in/routed.v
	@$(call EQ_JOB,'in/syn.v','in/routed.v',$(PNR_TOP),$(EQ_LAYOUT_KEYS)) > $(EQ_DIR)/layout/job.yaml
	@echo "eqcheck: proving the routed $(PNR_TOP) against its netlist, log in $(EQ_DIR)/layout/eqcheck.log"
	@cd $(EQ_DIR)/layout && $(call RUN_TIMED,$$(( $(EQ_TIMEOUT) + 300 )),status.txt,$(call EQ,job.yaml),eqcheck.log)
	@$(SYN_REPORT) eq $(EQ_DIR)/layout

pnr-eqcheck: pnr-eqcheck-layout pnr-eqcheck-rtl

# The sign-off run: layout and proofs of the reduced build, then the
# gate-level test and the start from x on the small build's netlist
pnr: pnr-eqcheck gl-test gl-xstart

# Gate-level simulation of a synthesized netlist with the kit's cell models
#   $(call GATE_SIM,netlist,file lists,sources and C files,top,seed,defines,extra options)
# The file lists hold the testbench and the macro models, not the RTL of the
# design. make synth-small writes GATE_NETLIST_small.
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_NETLIST_small := $(SYN_DIR)/small/mrg_small.v
GATE_SIM = $(POPPY) sim --timescale $(SIM_TIMESCALE) -nospecify $(addprefix -D ,$(6)) \
	$(addprefix -v ,$(GATE_CELL_MODELS)) $(addprefix -f ,$(2)) $(1) $(3) --top $(4) --seed $(5) $(7)

# Gate-level tests
# gl-test runs one top-level test on the small build's netlist, scored by the
# C model. gl-xstart starts a netlist from x, four-state, and needs every
# control output known from the first clock edge in reset, every ingress
# ready after initialization and the status register to read initialization
# done; it takes the small build, or the layout build with GL_BUILD=pnr. Both
# synthesize first; give GL_SYNTH= to take the netlist of an earlier run.
GL_DIR := $(BUILD)/gl
GL_BUILD ?= small
GL_SYNTH ?= synth-$(GL_BUILD)
GL_NETLIST_small := $(GATE_NETLIST_small)
GL_NETLIST_pnr := $(SYN_DIR)/pnr/mrg_pnr_flat.v
GL_NETLIST := $(GL_NETLIST_$(GL_BUILD))
GL_DEFINES_pnr := MRG_TB_PNR
GL_TEST ?= smoke
GL_SEED ?= 1
GL_ARGS ?=

# Run one gate-level simulation and look for its pass line
#   $(call GL_RUN,name,file lists,sources,top,options,pass line,defines)
GL_RUN = \
	rm -f $(GL_DIR)/$(1).status; \
	test -s $(GL_NETLIST) || { echo "gl: $(GL_NETLIST) is missing, run make $(GL_SYNTH)"; exit 1; }; \
	test -n "$(GATE_CELL_MODELS)" || { echo "gl: no cell models in $(GATE_CELL_DIR)"; exit 1; }; \
	echo "gl: $(1) on $(GL_NETLIST), log in $(GL_DIR)/$(1).log"; \
	start=$$(date +%s); \
	if timeout $(GL_TIMEOUT) $(call GATE_SIM,$(GL_NETLIST),$(2),$(3),$(4),$(GL_SEED),$(7),$(5)) \
			> $(GL_DIR)/$(1).log 2>&1 && grep -q '^$(6)' $(GL_DIR)/$(1).log; then \
		echo "passed $$(( $$(date +%s) - start )) s" > $(GL_DIR)/$(1).status; \
		echo "gl: $(1) passed in $$(( $$(date +%s) - start )) s"; \
	else \
		echo "failed $$(( $$(date +%s) - start )) s" > $(GL_DIR)/$(1).status; \
		grep -h -m 20 -i -e 'error' -e '^TEST ' $(GL_DIR)/$(1).log; \
		echo "gl: $(1) FAILED, log in $(GL_DIR)/$(1).log"; exit 1; \
	fi

GL_TIMEOUT ?= 3600

.PHONY: gl-test gl-xstart

gl-test: $(GL_SYNTH)
	@[ "$(GL_BUILD)" = small ] || { echo "gl: the top-level testbench takes the small build only"; exit 1; }
	@mkdir -p $(GL_DIR)
	@$(call GL_RUN,test,rtl/macros.f dv/tb/tb.f,dv/model/mrg_model.c,tb_mrg, \
		+TEST=$(GL_TEST) +SEED=$(GL_SEED) $(GL_ARGS),TEST $(GL_TEST) PASSED,MRG_TB_GATE)

gl-xstart: $(GL_SYNTH)
	@mkdir -p $(GL_DIR)
	@$(call GL_RUN,xstart_$(GL_BUILD),rtl/macros.f,dv/tb/tb_mrg_xstart.sv,tb_mrg_xstart,,TEST xstart PASSED,$(GL_DEFINES_$(GL_BUILD)))
