# Formal proofs

FORMAL_RUNNER := formal/run.py
FORMAL_TIMEOUT ?= 1800
SVA_BIND_FILES := $(shell cat formal/lhj_sva.f)

# The engine's property modules, bound into its unit and top-level benches
BP_SVA_BIND_FILES := $(shell cat formal/lhj_bp_sva.f)

# Bind the property modules into the simulation builds and the fill testbench
TB_VERILATOR_FLAGS += -f formal/lhj_sva.f
FILL_TB_VERILATOR_FLAGS += -f formal/lhj_sva.f
$(TB_BUILD_DIR)/lhj_tb $(TB_PAGED_BUILD_DIR)/lhj_tb $(SIM_BINARY) $(SIM_PAGED_BINARY) $(FILL_TB_BUILD_DIR)/lhj_fill_tb: \
  $(SVA_BIND_FILES) formal/lhj_sva.f

.PHONY: formal

formal:
	@mkdir -p build/formal
	@$(PYTHON) $(FORMAL_RUNNER) --build build/formal --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT) \
	  2>&1 | tee build/formal/formal.log
