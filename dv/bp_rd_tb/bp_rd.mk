# Engine read manager unit testbench build

VERILATOR ?= verilator
BP_RD_TB_BUILD_DIR ?= build/bp_rd_tb

# The bench reuses the partitioner's memory model and its sparse memory.
BP_RD_TB_SOURCES := $(wildcard dv/bp_rd_tb/*.cpp) dv/tb/hbm_model.cpp dv/model/lhj_model.cpp dv/model/lhj_stim.cpp
BP_RD_TB_HEADERS := $(wildcard dv/bp_rd_tb/*.h) dv/tb/hbm_model.h dv/tb/ports.h dv/tb/tb_common.h \
	$(wildcard dv/model/*.h) dv/unit/unit_main.h dv/unit/unit_bench.h
BP_RD_TB_RTL_SOURCES := rtl/pkg/lhj_pkg.sv rtl/pkg/lhj_bp_pkg.sv rtl/common/lhj_fifo.sv rtl/common/lhj_ram_1r1w.sv \
	rtl/units/lhj_rd_rotate.sv rtl/units/lhj_rd_walk.sv rtl/units/lhj_rd.sv rtl/units/lhj_bp_rd.sv
BP_RD_TB_INCLUDES := -I$(CURDIR)/dv/bp_rd_tb -I$(CURDIR)/dv/unit -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model

BP_RD_TB_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) +incdir+rtl/common --top-module lhj_bp_rd \
	--assert --x-assign unique --x-initial unique $(TB_OPT_FLAGS) \
	-CFLAGS "-std=c++17 -O1 $(BP_RD_TB_INCLUDES)"

$(BP_RD_TB_BUILD_DIR)/lhj_bp_rd_tb: $(BP_RD_TB_SOURCES) $(BP_RD_TB_HEADERS) $(BP_RD_TB_RTL_SOURCES) \
  rtl/common/lhj_assert.svh dv/bp_rd_tb/bp_rd.mk
	mkdir -p $(BP_RD_TB_BUILD_DIR)/obj
	$(VERILATOR) $(BP_RD_TB_VERILATOR_FLAGS) --Mdir $(BP_RD_TB_BUILD_DIR)/obj -o lhj_bp_rd_tb \
	  $(BP_RD_TB_RTL_SOURCES) $(BP_RD_TB_SOURCES)
	cp $(BP_RD_TB_BUILD_DIR)/obj/lhj_bp_rd_tb $@

.PHONY: bp_rd_tb
bp_rd_tb: $(BP_RD_TB_BUILD_DIR)/lhj_bp_rd_tb
