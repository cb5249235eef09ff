# Synthesis, layout and equivalence

FLOW_HOME ?= /opt/orfs/flow

SYN_DIR := build/syn
PNR_DIR := build/pnr
SYN_REPORT = $(or $(PYTHON),python3) tools/synth_report.py

# Limits in seconds; a run that reaches one fails
SYN_TIMEOUT ?= 3600
PNR_TIMEOUT ?= 3600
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

# Builds: the full large build, the small build for gate-level tests, and
# the reduced build that is placed and routed
SYN_BUILDS := large small pnr
SYN_large_TOP := mrg_large
SYN_large_LIST := rtl/large.f
SYN_small_TOP := mrg_small
SYN_small_LIST := rtl/small.f
SYN_pnr_TOP := mrg_pnr
SYN_pnr_LIST := rtl/pnr.f
SYN_pnr_OPTIONS = stages=$(SYN_DIR)/pnr/stages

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
PNR_NETLIST := $(SYN_DIR)/pnr/$(PNR_TOP).v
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

# Equivalence of the routed netlist with the RTL, in two proofs: the RTL
# against the synthesized netlist, guided by the stage files of synthesis,
# and that netlist against the routed one, register by register
# The checker refuses inputs in its working folder, so they go one folder
# below it. The register files are boxes in the reference and cells in the
# netlists, and all take their pins from the Liberty files, which the stage
# files need too.
EQ_DIR := $(PNR_DIR)/eqcheck
SYN_NOTHING :=
comma := ,
SYN_SPACE := $(SYN_NOTHING) $(SYN_NOTHING)
EQ_LIBERTY := [$(subst $(SYN_SPACE),$(comma)$(SYN_SPACE),$(foreach lib,$(SYN_LIBS),'$(lib)'))]

# Write a job file
#   $(call EQ_JOB,golden,candidate,commands that print further keys)
EQ_JOB = { \
	echo "input_paths:"; \
	echo "  - ['$(1)']"; \
	echo "  - ['$(2)']"; \
	echo "verilog_design1_top: '$(PNR_TOP)'"; \
	echo "verilog_design2_top: '$(PNR_TOP)'"; \
	echo "liberty_files: $(EQ_LIBERTY)"; \
	echo "clock: ['clk']"; \
	echo "report_json: report.json"; \
	echo "budget_wall_s: $(EQ_TIMEOUT)"; \
	$(3) \
	}

# The RAM wrapper returns x on a read without enable, so an x of the
# reference may take any value, and datapath registers without reset may
# hold any value once reset is seen. Reset is held for four clocks, two more
# than the reset synchronizer needs. The control rule finds no partner of
# its own in the reference for the last flop of the reset synchronizer, and
# then drops the stage files and runs out of time, so it is turned off. The
# internal reset comes straight from that flop, and glitches on it are not
# checked.
EQ_RTL_KEYS = \
	echo "mode: replace"; \
	echo "golden_x: dont_care"; \
	echo "coarse_cells: true"; \
	echo "reset: {rst_n: 0}"; \
	echo "reset_cycles: 4"; \
	echo "unset_registers: chosen_after_reset"; \
	echo "control_rule: off"; \
	echo "hints: ['in/stages']";

EQ_LAYOUT_KEYS = echo "mode: strict";

pnr-eqcheck-rtl: synth-pnr
	@rm -rf $(EQ_DIR)/rtl
	@mkdir -p $(EQ_DIR)/rtl/in
	@echo "eqcheck: writing the reference of $(PNR_TOP)"
	@$(call EQ_REF,$(PNR_TOP),$(SYN_MACRO_MODELS) $(SYN_pnr_LIST),$(SYN_MACROS),$(EQ_DIR)/rtl/in/ref.v) \
		> $(EQ_DIR)/rtl/ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/rtl/ref.log; echo "eqcheck: reference FAILED"; exit 1; }
	@cp $(PNR_NETLIST) $(EQ_DIR)/rtl/in/syn.v
	@cp -r $(SYN_DIR)/pnr/stages $(EQ_DIR)/rtl/in/stages
	@$(call EQ_JOB,in/ref.v,in/syn.v,$(EQ_RTL_KEYS)) > $(EQ_DIR)/rtl/job.yaml
	@echo "eqcheck: proving the netlist of $(PNR_TOP) against its RTL, log in $(EQ_DIR)/rtl/eqcheck.log"
	@cd $(EQ_DIR)/rtl && $(call RUN_TIMED,$$(( $(EQ_TIMEOUT) + 300 )),status.txt,$(call EQ,job.yaml),eqcheck.log)
	@$(SYN_REPORT) eq $(EQ_DIR)/rtl

pnr-eqcheck-layout: pnr-layout
	@rm -rf $(EQ_DIR)/layout
	@mkdir -p $(EQ_DIR)/layout/in
	@cp $(PNR_NETLIST) $(EQ_DIR)/layout/in/syn.v
	@cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/layout/in/routed.v
	@$(call EQ_JOB,in/syn.v,in/routed.v,$(EQ_LAYOUT_KEYS)) > $(EQ_DIR)/layout/job.yaml
	@echo "eqcheck: proving the routed $(PNR_TOP) against its netlist, log in $(EQ_DIR)/layout/eqcheck.log"
	@cd $(EQ_DIR)/layout && $(call RUN_TIMED,$$(( $(EQ_TIMEOUT) + 300 )),status.txt,$(call EQ,job.yaml),eqcheck.log)
	@$(SYN_REPORT) eq $(EQ_DIR)/layout

pnr-eqcheck: pnr-eqcheck-layout pnr-eqcheck-rtl

pnr: pnr-eqcheck

# Gate-level simulation of a synthesized netlist with the kit's cell models
#   $(call GATE_SIM,netlist,file lists,sources and C files,top,seed,defines,extra options)
# The file lists hold the testbench and the macro models, not the RTL of the
# design. make synth-small writes GATE_NETLIST_small.
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_NETLIST_small := $(SYN_DIR)/small/mrg_small.v
GATE_SIM = $(POPPY) sim --timescale $(SIM_TIMESCALE) -nospecify $(addprefix -D ,$(6)) \
	$(addprefix -v ,$(GATE_CELL_MODELS)) $(addprefix -f ,$(2)) $(1) $(3) --top $(4) --seed $(5) $(7)
