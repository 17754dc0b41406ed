# ASAP7 synthesis settings

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# Slow corner (SS, 0.63 V, 100 C), regular threshold voltage
SYNTH_CELL_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Macros, read after the cells because their times are in nanoseconds
SYNTH_MACROS := fakeram_256x64 fakeram7_64x256 fakeregfile_128x64
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

SYNTH_LEFS = \
	$(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
	$(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(foreach macro,$(SYNTH_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

# Cells kept out of the netlist, as in the platform's own flow
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Largest array built from flip-flops
SYNTH_FLOP_ARRAY_BITS := 4096

# Design
# Each shipped build is synthesized whole at full size into its own folder.
# SYNTH_BUILD is set by the rule of each build.
SYNTH_BUILDS := $(BUILDS)
SYNTH_DEFINES := LHJ_ASAP7_MACROS
SYNTH_PARAMETERS = BUILD=lhj_pkg::$(BUILD_NAME_$(SYNTH_BUILD)) PARTITION_BITS_MAX=12
SYNTH_SDC := syn/lhj_top.sdc
SYNTH_ROOT := build/synth
SYNTH_DIR = $(SYNTH_ROOT)/$(SYNTH_BUILD)

# Register groups with less setup slack than this are listed in margins.rpt
SYNTH_MARGIN_PS := 250
SYNTH_MODELS := $(wildcard syn/models/*.sv)

# Build-and-probe engine
# The engine is synthesized whole into its own folder with the partitioner's
# macros and three more. Only its own rule sees the longer list, so the
# partitioner builds read the same libraries as before.
BP_SYNTH_MACROS := $(SYNTH_MACROS) fakeram7_2048x39 fakeram7_256x256 fakeram_256x128
BP_SYNTH_SDC := syn/lhj_bp_top.sdc

synth-netlist-bp: SYNTH_BUILD := bp
synth-netlist-bp: TOP = $(BP_TOP)
synth-netlist-bp: FILELIST = $(BP_FILELIST)
synth-netlist-bp: SYNTH_MACROS := $(BP_SYNTH_MACROS)
synth-netlist-bp: SYNTH_SDC := $(BP_SYNTH_SDC)
synth-netlist-bp: SYNTH_PARAMETERS :=
