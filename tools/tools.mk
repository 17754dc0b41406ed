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

# Simulator build
SIM_DIR := build/sim
SIM_BINARY := $(SIM_DIR)/lhj_tb
SIM_VERILATE := poppy verilate

$(SIM_BINARY): $(TB_SOURCES) $(RTL_FILES)
	@mkdir -p $(SIM_DIR)
	@echo "sim: building $@"
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) $(TB_VERILATOR_FLAGS) -Mdir $(SIM_DIR) -o lhj_tb $(TB_SOURCES)
