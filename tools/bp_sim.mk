# Simulator build of the engine's testbench

BP_SIM_DIR ?= build/bp_sim
BP_SIM_BINARY := $(BP_SIM_DIR)/lhj_bp_tb

$(BP_SIM_BINARY): $(BP_TB_SOURCES) $(BP_TB_HEADERS) $(BP_TB_RTL_SOURCES) rtl/lhj_bp.f dv/bp_tb/bp_tb.mk tools/bp_sim.mk
	@mkdir -p $(BP_SIM_DIR)
	@echo "sim: building $@"
	$(SIM_VERILATE) $(BP_TB_VERILATOR_FLAGS) -Mdir $(BP_SIM_DIR) -o lhj_bp_tb $(BP_TB_SOURCES)

.PHONY: bp_sim
bp_sim: $(BP_SIM_BINARY)

# Simulator build with few table numbers
BP_SIM_SWEEP_DIR ?= build/bp_sim_sweep
BP_SIM_SWEEP_BINARY := $(BP_SIM_SWEEP_DIR)/lhj_bp_tb

$(BP_SIM_SWEEP_BINARY): $(BP_TB_SOURCES) $(BP_TB_HEADERS) $(BP_TB_RTL_SOURCES) rtl/lhj_bp.f dv/bp_tb/bp_tb.mk tools/bp_sim.mk
	@mkdir -p $(BP_SIM_SWEEP_DIR)
	@echo "sim: building $@"
	$(SIM_VERILATE) $(BP_TB_VERILATOR_FLAGS) $(BP_TB_SWEEP_FLAGS) -Mdir $(BP_SIM_SWEEP_DIR) -o lhj_bp_tb $(BP_TB_SOURCES)
