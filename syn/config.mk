# Merenguix-PTR layout settings, reduced-size build

export PLATFORM = asap7
export DESIGN_NAME ?= mrg_pnr
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Netlist from the synthesis step and the shared constraints
export SYNTH_NETLIST_FILES ?= $(DESIGN_DIR)/../build/syn/pnr/$(DESIGN_NAME).v
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# Register files of the RAM wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The register files have a single Liberty corner, so both corners read it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# Global routing overflowed on a few edges at a density of 0.55 once the
# volatility unit was kept as four modules, so cells are spread more.
export PLACE_DENSITY ?= 0.50
# Halos of 5 um leave channels of 10 um between register files. With 2 um,
# global routing overflowed on the nets of the open-order table, whose
# macros were packed in tight columns.
export MACRO_PLACE_HALO = 5 5

# Setup is repaired to 40 ps and hold to 10 ps, so that routing and the
# changes after the last repair leave no path short at either corner. Hold
# repair keeps the setup margin, which matters on the input ports: their hold
# buffers at the fast corner cost three times as much at the slow one.
export SETUP_SLACK_MARGIN = 40
export HOLD_SLACK_MARGIN = 10

# Hooks
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/signoff.tcl
