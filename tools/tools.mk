# Tool commands

TOOL_COMMANDS := gatesyn poppy

# Elaboration
# Without the chip rules and --no-latches the tool passes latches, loops and
# undriven or multiply driven nets. A warning fails the step too, because the
# exit code ignores warnings.
ELAB_CMD = gatesyn --no-guess --run-record build/elab/$*.run.json \
  lint --top $(TOP) --rules chip --no-latches -f $(FILELIST)

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p build/elab
	@echo "elab: $* build ($(BUILD_NAME_$*))"
	$(ELAB_CMD) -G BUILD=lhj_pkg::$(BUILD_NAME_$*) 2>&1 | tee build/elab/$*.log
	@if grep -q '^Warning' build/elab/$*.log; then echo "elab: warnings in build/elab/$*.log" >&2; exit 1; fi

# Elaboration of the build-and-probe engine
elab-bp:
	@mkdir -p build/elab
	@echo "elab: build-and-probe engine"
	gatesyn --no-guess --run-record build/elab/bp.run.json \
	  lint --top $(BP_TOP) --rules chip --no-latches -f $(BP_FILELIST) 2>&1 | tee build/elab/bp.log
	@if grep -q '^Warning' build/elab/bp.log; then echo "elab: warnings in build/elab/bp.log" >&2; exit 1; fi

# Simulator build
SIM_DIR := build/sim
SIM_BINARY := $(SIM_DIR)/lhj_tb
SIM_VERILATE := poppy verilate

$(SIM_BINARY): $(TB_SOURCES) $(TB_HEADERS) $(RTL_FILES)
	@mkdir -p $(SIM_DIR)
	@echo "sim: building $@"
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) $(TB_VERILATOR_FLAGS) -Mdir $(SIM_DIR) -o lhj_tb $(TB_SOURCES)

# Synthesis
# The script takes its settings from the environment. A constraint that the
# tool cannot apply is only a warning (SDC-002), so any SDC warning in the log
# fails the step as well.
SYNTH_TOOL := gatesyn
SYNTH_ENV = SYNTH_TOP='$(TOP)' SYNTH_FILELIST='$(FILELIST)' SYNTH_DIR='$(SYNTH_DIR)' \
  SYNTH_SDC='$(SYNTH_SDC)' SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
  SYNTH_MACROS='$(SYNTH_MACROS)' SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
  SYNTH_DEFINES='$(SYNTH_DEFINES)' SYNTH_PARAMETERS='$(SYNTH_PARAMETERS)' SYNTH_THREADS='$(JOBS)' \
  SYNTH_FLOP_ARRAY_BITS='$(SYNTH_FLOP_ARRAY_BITS)' SYNTH_MARGIN_PS='$(SYNTH_MARGIN_PS)' \
  SYNTH_BLACKBOXES='$(SYNTH_BLACKBOXES)' SYNTH_KEEP_MODULES='$(SYNTH_KEEP_MODULES)'

# A run with black boxes of RTL modules serves only an equivalence proof, so
# the guessed times at their pins (GUESS-236) are allowed there.
SYNTH_BOX_ALLOW = $(if $(strip $(SYNTH_BLACKBOXES)),--allow GUESS-236)

# One netlist target for each build and one for the engine
# The engine's top, file list, macros and constraints are set on its target in
# syn/asap7.mk.
SYNTH_NETLISTS := $(addprefix synth-netlist-,$(SYNTH_BUILDS)) synth-netlist-bp
$(foreach build,$(SYNTH_BUILDS),$(eval synth-netlist-$(build): SYNTH_BUILD := $(build)))

.PHONY: $(SYNTH_NETLISTS)

# Clear the last run's results so that none of them outlives a failed run
$(SYNTH_NETLISTS):
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/run.json $(SYNTH_DIR)/summary.txt $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/$(TOP).v
	$(SYNTH_ENV) $(SYNTH_TOOL) --no-guess $(SYNTH_BOX_ALLOW) --run-record $(SYNTH_DIR)/run.json tools/synth.tcl 2>&1 \
	  | tee $(SYNTH_DIR)/synth.log
	@if grep -q '^Warning: \[SDC-' $(SYNTH_DIR)/synth.log; then \
	  echo "synth: constraints were not applied, see $(SYNTH_DIR)/synth.log" >&2; exit 1; fi

# Simulator build of the paged testbench
SIM_PAGED_DIR := build/sim_paged
SIM_PAGED_BINARY := $(SIM_PAGED_DIR)/lhj_tb

$(SIM_PAGED_BINARY): $(TB_SOURCES) $(TB_HEADERS) $(RTL_FILES)
	@mkdir -p $(SIM_PAGED_DIR)
	@echo "sim: building $@"
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) $(TB_VERILATOR_FLAGS) $(TB_PAGED_FLAGS) -Mdir $(SIM_PAGED_DIR) -o lhj_tb $(TB_SOURCES)
