# Lomma-HJP layout settings

# The make rule sets PNR_NETLIST to the synthesized netlist of one build,
# PNR_BUILD to its name and PNR_SOURCE_DIR to the top of the repository.
export PLATFORM = asap7
export DESIGN_NAME = lhj_top
export DESIGN_NICKNAME = lhj_top

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SOURCE_DIR)/syn/lhj_top.sdc

# SRAM macros
PNR_MACROS = fakeram_256x64 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Timing corners
# The macros have one timing view, which serves both corners.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The macro columns and their channels set the core width, and the paged
# build has 82 more register files than the contiguous one, so each build has
# its own utilization. The make rule sets PNR_BUILD.
PNR_UTILIZATION_contiguous = 35
PNR_UTILIZATION_paged = 30
export CORE_UTILIZATION = $(PNR_UTILIZATION_$(PNR_BUILD))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Macros
# The macros are placed by pnr/macro_place.tcl, which leaves nothing for the
# automatic placer, and the supply check runs once the grid is built.
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)/pnr/macro_place.tcl
export POST_PDN_TCL = $(PNR_SOURCE_DIR)/pnr/pdn_check.tcl

# Floorplan timing
export PRE_FLOORPLAN_TCL = $(PNR_SOURCE_DIR)/pnr/floorplan_pre.tcl

# Timing repair
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
