# Engine write manager unit testbench build

VERILATOR ?= verilator
JOBS ?= 2
BP_WR_TB_BUILD_DIR ?= build/bp_wr_tb

# The bench reuses the top-level memory model, which needs the reference model's memory and generator
BP_WR_TB_SOURCES := $(wildcard dv/bp_wr_tb/*.cpp) dv/tb/hbm_model.cpp dv/model/lhj_model.cpp dv/model/lhj_stim.cpp
BP_WR_TB_HEADERS := $(wildcard dv/bp_wr_tb/*.h) dv/tb/hbm_model.h dv/tb/ports.h dv/tb/tb_common.h \
	dv/model/lhj_model.h dv/model/lhj_stim.h dv/unit/unit_main.h dv/unit/unit_bench.h
BP_WR_TB_RTL_SOURCES := $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' rtl/lhj_bp.f 2>/dev/null) rtl/common/lhj_assert.svh

BP_WR_TB_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) -f rtl/lhj_bp.f --top-module lhj_bp_wr -f formal/lhj_bp_sva.f \
	--assert --x-assign unique --x-initial unique $(TB_OPT_FLAGS) \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/bp_wr_tb -I$(CURDIR)/dv/unit -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model"

$(BP_WR_TB_BUILD_DIR)/lhj_bp_wr_tb: $(BP_WR_TB_SOURCES) $(BP_WR_TB_HEADERS) $(BP_WR_TB_RTL_SOURCES) rtl/lhj_bp.f \
		$(BP_SVA_BIND_FILES) formal/lhj_bp_sva.f dv/bp_wr_tb/bp_wr.mk
	mkdir -p $(BP_WR_TB_BUILD_DIR)/obj
	$(VERILATOR) $(BP_WR_TB_VERILATOR_FLAGS) --Mdir $(BP_WR_TB_BUILD_DIR)/obj -o lhj_bp_wr_tb $(BP_WR_TB_SOURCES)
	cp $(BP_WR_TB_BUILD_DIR)/obj/lhj_bp_wr_tb $@

.PHONY: bp_wr_tb
bp_wr_tb: $(BP_WR_TB_BUILD_DIR)/lhj_bp_wr_tb
