# Engine testbench build

BP_TB_BUILD_DIR ?= build/bp_tb
BP_TB_MODEL_DIR := dv/bp_model

# The engine's bench shares the harness, fabric model, checker and main of dv/tb
BP_TB_SHARED := dv/tb/harness.cpp dv/tb/hbm_model.cpp dv/tb/protocol_checker.cpp dv/tb/main.cpp \
	dv/tb/test_registry.cpp $(TB_MODEL_DIR)/lhj_model.cpp $(TB_MODEL_DIR)/lhj_stim.cpp
BP_TB_SOURCES := $(wildcard dv/bp_tb/*.cpp) dv/system/system_join.cpp $(BP_TB_MODEL_DIR)/lhj_bp_model.cpp \
	$(BP_TB_SHARED)
BP_TB_HEADERS := $(wildcard dv/bp_tb/*.h) $(wildcard $(BP_TB_MODEL_DIR)/*.h) $(wildcard dv/tb/*.h) \
	$(wildcard $(TB_MODEL_DIR)/*.h) dv/system/system_files.h
BP_TB_RTL_SOURCES := $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' rtl/lhj_bp.f 2>/dev/null) rtl/common/lhj_assert.svh \
	$(BP_SVA_BIND_FILES) formal/lhj_bp_sva.f
BP_TB_CFLAGS := -std=c++17 -I$(CURDIR)/dv/bp_tb -I$(CURDIR)/dv/tb -I$(CURDIR)/$(BP_TB_MODEL_DIR) \
	-I$(CURDIR)/$(TB_MODEL_DIR) -I$(CURDIR)/sw

BP_TB_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --top-module lhj_bp_top -f rtl/lhj_bp.f -f formal/lhj_bp_sva.f \
	--assert --x-assign unique --x-initial unique -O3 $(TB_OPT_FLAGS) -CFLAGS "$(BP_TB_CFLAGS)"

$(BP_TB_BUILD_DIR)/lhj_bp_tb: $(BP_TB_SOURCES) $(BP_TB_HEADERS) $(BP_TB_RTL_SOURCES) rtl/lhj_bp.f dv/bp_tb/bp_tb.mk
	mkdir -p $(BP_TB_BUILD_DIR)/obj
	$(VERILATOR) $(BP_TB_VERILATOR_FLAGS) --Mdir $(BP_TB_BUILD_DIR)/obj -o lhj_bp_tb $(BP_TB_SOURCES)
	cp $(BP_TB_BUILD_DIR)/obj/lhj_bp_tb $@

.PHONY: bp_tb
bp_tb: $(BP_TB_BUILD_DIR)/lhj_bp_tb

# Bench with few table numbers
# With TABLE_NUMBERS at 3 the head table is swept between rounds and jobs every
# few rounds, so the sweep meets running jobs. dv/tests/bp_sweep_tests.txt runs on it.
BP_TB_SWEEP_BUILD_DIR ?= build/bp_tb_sweep
BP_TB_SWEEP_FLAGS := -GTABLE_NUMBERS=3

$(BP_TB_SWEEP_BUILD_DIR)/lhj_bp_tb: $(BP_TB_SOURCES) $(BP_TB_HEADERS) $(BP_TB_RTL_SOURCES) rtl/lhj_bp.f dv/bp_tb/bp_tb.mk
	mkdir -p $(BP_TB_SWEEP_BUILD_DIR)/obj
	$(VERILATOR) $(BP_TB_VERILATOR_FLAGS) $(BP_TB_SWEEP_FLAGS) --Mdir $(BP_TB_SWEEP_BUILD_DIR)/obj -o lhj_bp_tb $(BP_TB_SOURCES)
	cp $(BP_TB_SWEEP_BUILD_DIR)/obj/lhj_bp_tb $@
