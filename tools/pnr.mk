# Layout, equivalence and gate-level simulation commands

TOOL_COMMANDS += laypnr eqcheck

# Layout
# The stock flow runs with the router in place of openroad, and takes the
# synthesized netlist in place of its own synthesis. The router's own repair
# on extracted wires runs after detailed routing. The units are kept as
# modules, and every step keeps their ports as they are, so that the routed
# netlist of each unit can be proved alone.
PNR_ROUTER = $(shell command -v laypnr)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$*/flow OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
  PNR_NETLIST=$(CURDIR)/$(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v PNR_BUILD=$* PNR_TOP=$(PNR_TOP_$*) \
  PNR_SOURCE_DIR=$(CURDIR) \
  POST_SYNTH_TCL=$(CURDIR)/tools/keep_modules.tcl POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/route_repair.tcl \
  POST_FINAL_REPORT_TCL=$(CURDIR)/pnr/final_report.tcl

# Equivalence reference
# The reference is written from the RTL at the layout size, with the macros as
# black boxes, so that the checker compares them at their pins.
PNR_REF_CMD = gatesyn --no-guess ref --top $(TOP) $(addprefix --blackbox ,$(SYNTH_MACROS)) \
  --findings $(PNR_DIR)/$*/eq/in/findings.txt -o $(PNR_DIR)/$*/eq/in/ref.v \
  $(addprefix -D ,$(SYNTH_DEFINES)) -G BUILD=lhj_pkg::$(BUILD_NAME_$*) \
  -G PARTITION_BITS_MAX=$(PNR_PARTITION_BITS_MAX) -f $(FILELIST) $(SYNTH_MODELS)

# Equivalence job
# The checker refuses inputs in its own folder, so they lie one folder below.
# The macros come from their Liberty files rather than the boxes file, because
# the synthesis stages name them too and the ladder of stages is left out
# where they are undefined. Only exit code 0 is a pass, because a fault can
# also end without an answer.
PNR_EQ_BUDGET_S := 3600
PNR_COMMA := ,
PNR_EQ_LIBS = $(subst ' ','$(PNR_COMMA) ',$(patsubst %,'%',$(SYNTH_CELL_LIBS) \
  $(foreach macro,$(or $(1),$(SYNTH_MACROS)),$(ASAP7_LIB_DIR)/$(macro).lib)))

# Write a job from the files read beside each design, the top, the budget and
# the macros, which are the partitioner's unless given. Every equivalence job
# of the project is written by this one command.
EQ_JOB = printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v'$(1)]" \
  "  - ['in/netlist.v'$(1)]" \
  "verilog_design1_top: '$(2)'" \
  "verilog_design2_top: '$(2)'" \
  "liberty_files: [$(call PNR_EQ_LIBS,$(4))]" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['clk_i']" \
  "hints: ['in/stages']" \
  "report_json: 'report.json'" \
  "budget_wall_s: $(3)" \
  "threads: $(JOBS)"
PNR_EQ_JOB = $(call EQ_JOB,,$(TOP),$(PNR_EQ_BUDGET_S))
PNR_EQ_CMD = cd $(PNR_DIR)/$*/eq && eqcheck --config job.yaml 2>&1 | tee eq.log

# Gate-level simulation
# The platform's cell models and the macro models stand in for the libraries.
PNR_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
PNR_GLS_VERILATE = poppy verilate --cc --exe --build -j $(JOBS) --top-module $(PNR_TOP_$*) \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -O1 \
  -CFLAGS "$(PNR_GLS_CFLAGS_$*)"

# Four-state simulation of the netlist from unknown values
PNR_RESET_SIM = poppy sim -nospecify --timescale 1ns/1ps --top lhj_reset_tb \
  $(addprefix +define+,$(PNR_RESET_DEFINES_$*))
