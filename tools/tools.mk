# Tool commands

# Programs
POPPY ?= poppy
GATESYN ?= gatesyn
EQCHECK ?= eqcheck
LAYPNR ?= laypnr
YOSYS ?= yosys

SIM_TIMESCALE ?= 1ns/1ps
SYNTH_THREADS ?= $(shell nproc)

# Simulate and run at once
#   $(call SIM,file lists,sources and C files,top,seed,defines,extra options)
# The simulator exits 1 on $error or a failed assertion. A run ends at its
# SIM_ERROR_LIMIT-th error, because a broken design can print millions of
# assertion failures and then outlast a mutant run's wall-clock limit.
#
# Each run builds and simulates on SIM_THREADS threads. Make already runs one
# test a core, and with the simulator's own threads beside them a test took
# about a third more CPU time (18.4 against 13.6 CPU-seconds for smoke).
SIM_ERROR_LIMIT ?= 1000
SIM_THREADS ?= 1
SIM = $(POPPY) sim --timescale $(SIM_TIMESCALE) --stop-after-errors $(SIM_ERROR_LIMIT) \
	--threads $(SIM_THREADS) --build-threads $(SIM_THREADS) \
	$(addprefix -D ,$(5)) $(addprefix -f ,$(1)) $(2) --top $(3) --seed $(4) $(6)

# Read and elaborate without running, to tell a build error from a failed run
#   $(call SIM_BUILD,file lists,sources and C files,top,defines)
SIM_BUILD = $(POPPY) sim --lint-only --timescale $(SIM_TIMESCALE) $(addprefix -D ,$(4)) \
	$(addprefix -f ,$(1)) $(2) --top $(3)

# A log line of a failed check: $error, $fatal or an assertion, with its source line
SIM_CHECK_FAILED := ^(ERROR|FATAL): [^ :]+:[0-9]+:

# Start the registers of one module from random two-state values
#   $(call SIM_RANDOM_START,seed,module), passed as the extra options of SIM
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

# Read the design as synthesis does and refuse latches, loops and bad drivers
#   $(call ELAB,top,file lists,macro models,NAME=VALUE parameters of the top)
# Macro models are read as trusted text and kept as black boxes.
ELAB = $(GATESYN) lint --top $(1) $(addprefix -G ,$(4)) --rules chip --no-latches \
	$(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(basename $(notdir $(3)))) \
	$(addprefix -f ,$(2))

# List the combinational paths from input ports to output ports
#   $(call PORT_PATHS,top,file lists,macro models,report)
# gatesyn lint refuses only an output wired straight to an input, so Yosys
# follows each input through logic up to the first register or macro.
PORT_PATHS = PORT_PATHS_TOP=$(1) PORT_PATHS_LISTS='$(2)' PORT_PATHS_MACROS='$(3)' \
	PORT_PATHS_REPORT=$(4) $(YOSYS) -q -c scripts/port_paths.tcl

# Synthesize to a netlist
#   $(call SYNTH,top,file lists,Liberty files,constraints,netlist,stage folder)
# Liberty files go cells first and macros last, because the first sets the time
# unit. Registers keep their polarity so the equivalence check can pair them.
SYNTH = $(GATESYN) --top $(1) $(addprefix --lib ,$(3)) --sdc $(4) --same-polarity \
	--threads $(SYNTH_THREADS) --stages $(6) -o $(5) $(addprefix -f ,$(2))

# Write the reference design for the equivalence check
#   $(call EQ_REF,top,file lists,macro names,reference,NAME=VALUE parameters of the top)
EQ_REF = $(GATESYN) ref --top $(1) $(addprefix -G ,$(5)) $(addprefix --blackbox ,$(3)) -o $(4) \
	$(addprefix -f ,$(2))

# Write the design as Verilog with its hierarchy, for a reference that keeps
# modules as boxes
#   $(call EQ_ELAB,top,file lists,macro names,output)
EQ_ELAB = $(GATESYN) elab --top $(1) --keep-hier --no-params $(addprefix --blackbox ,$(3)) -o $(4) \
	$(addprefix -f ,$(2))

# Prove a netlist equal to its reference
#   $(call EQ,job file)
# Only exit 0 is a pass. Exit 2 means no answer, which is a failure too.
EQ = $(EQCHECK) --config $(1)

# Place and route under the stock flow, with the router in place of OpenROAD
#   $(call PNR,flow makefile,design config,netlist,flow target)
# The flow runs with -j1 whatever the outer -j, because its makefile writes some
# files, such as 2_1_floorplan.sdc, only as a side product of a step and has no
# rule for them, so a parallel make stops on them. The proofs beside it still
# run in parallel.
PNR = $(MAKE) -j1 -f $(1) DESIGN_CONFIG=$(2) OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
	SYNTH_NETLIST_FILES=$(3) $(4)

# Print the version of each tool
TOOL_VERSIONS = for tool in $(POPPY) $(GATESYN) $(EQCHECK) $(LAYPNR); do \
	printf '%s: ' $$tool; $$tool --version | head -n 1 || exit 1; done
