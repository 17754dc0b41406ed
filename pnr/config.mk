# Lomma-HJP layout settings

# The make rule sets PNR_NETLIST to the synthesized netlist of one build,
# PNR_BUILD to its name, PNR_TOP to its top module and PNR_SOURCE_DIR to the
# top of the repository.
export PLATFORM = asap7

# Design of each build
PNR_BUILDS = contiguous paged bp
PNR_TOP_contiguous = lhj_top
PNR_TOP_paged = lhj_top
PNR_TOP_bp = lhj_bp_top
ifeq ($(filter $(PNR_BUILD),$(PNR_BUILDS)),)
  $(error PNR_BUILD must be one of $(PNR_BUILDS))
endif
PNR_TOP ?= $(PNR_TOP_$(PNR_BUILD))
ifneq ($(PNR_TOP),$(PNR_TOP_$(PNR_BUILD)))
  $(error the $(PNR_BUILD) build lays out $(PNR_TOP_$(PNR_BUILD)), not $(PNR_TOP))
endif
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SOURCE_DIR)/syn/$(PNR_TOP).sdc

# Units
# The netlist keeps each unit of lhj_top as a module, and the layout keeps
# that hierarchy, so that the routed netlist of each unit can be proved alone.
export OPENROAD_HIERARCHICAL = 1

# SRAM macros
# The lists are those that synthesis reads for each top (SYNTH_MACROS and
# BP_SYNTH_MACROS of syn/asap7.mk).
PNR_MACROS_contiguous = fakeram_256x64 fakeram7_64x256 fakeregfile_128x64
PNR_MACROS_paged = $(PNR_MACROS_contiguous)
PNR_MACROS_bp = $(PNR_MACROS_contiguous) fakeram7_2048x39 fakeram7_256x256 fakeram_256x128
PNR_MACROS = $(PNR_MACROS_$(PNR_BUILD))
export ADDITIONAL_LEFS = $(foreach macro,$(filter-out fakeregfile_128x64,$(PNR_MACROS)),$(PLATFORM_DIR)/lef/$(macro).lef) \
  $(PNR_REGFILE_LEF)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Register file abstract
# The platform's fakeregfile_128x64 leaves M4 open between its pins and its
# M4 supply stripes, which end 0.048 um inside the pin edge, level with half
# of the pins. The router puts pin access shapes in that gap that break the
# spacing to the stripe ends, so the layout reads a copy of the LEF whose M4
# obstruction starts at the pin edge, as those of the other two macros do.
# The copy only takes routing room away. It is written into the flow folder,
# and rewritten only when it changes.
PNR_REGFILE_LEF = $(WORK_HOME)/fakeregfile_128x64.lef
PNR_REGFILE_OBS := $(shell mkdir -p $(WORK_HOME) && \
  sed -e '/^  OBS/,/^  END/s/RECT 0\.1 0 8\.260 33\.600/RECT 0 0 8.360 33.600/' \
  $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef > $(PNR_REGFILE_LEF).new && \
  { cmp -s $(PNR_REGFILE_LEF).new $(PNR_REGFILE_LEF) || cp $(PNR_REGFILE_LEF).new $(PNR_REGFILE_LEF); } && \
  grep -c 'RECT 0 0 8.360 33.600' $(PNR_REGFILE_LEF))
ifneq ($(PNR_REGFILE_OBS),4)
  $(error the M4 obstruction of the register file LEF was not widened)
endif
export GDS_ALLOW_EMPTY = fake.*

# Timing corners
# The macros have one timing view, which serves both corners.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The macro columns and their channels set the core width, and the paged
# build has 18 more macros than the contiguous one, so each build has its own
# utilization. The make rule sets PNR_BUILD. In the engine the core height
# must hold a node store column of four blocks with the descriptor ring on
# top. At 40 % the ring needs a column of its own, and the core is then too
# narrow for the channels.
PNR_UTILIZATION_contiguous = 34
PNR_UTILIZATION_paged = 30
PNR_UTILIZATION_bp = 34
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

# Floorplan timing and the logic behind unit outputs
export PRE_FLOORPLAN_TCL = $(PNR_SOURCE_DIR)/pnr/floorplan_pre.tcl

# Reset pin timing from the clock tree on
export PRE_CTS_TCL = $(PNR_SOURCE_DIR)/pnr/cts_pre.tcl

# Timing repair
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
