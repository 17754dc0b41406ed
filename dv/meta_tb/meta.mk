# Metadata unit testbench build

VERILATOR ?= verilator
META_TB_BUILD_DIR ?= build/meta_tb

# The bench elaborates only the two metadata units, their FIFO and the properties bound into them
META_TB_SOURCES := $(wildcard dv/meta_tb/*.cpp)
META_TB_HEADERS := $(wildcard dv/meta_tb/*.h) dv/unit/unit_main.h dv/unit/unit_bench.h
META_TB_RTL_SOURCES := rtl/pkg/lhj_pkg.sv rtl/common/lhj_fifo.sv rtl/units/lhj_meta.sv \
	rtl/units/lhj_meta_page.sv dv/meta_tb/lhj_meta_tb_top.sv formal/lhj_fifo_props.sv \
	formal/lhj_meta_page_props.sv

META_TB_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) +incdir+rtl/common $(META_TB_RTL_SOURCES) \
	--top-module lhj_meta_tb_top --assert --x-assign unique --x-initial unique $(TB_OPT_FLAGS) \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/meta_tb -I$(CURDIR)/dv/unit"

$(META_TB_BUILD_DIR)/lhj_meta_tb: $(META_TB_SOURCES) $(META_TB_HEADERS) $(META_TB_RTL_SOURCES) \
		rtl/common/lhj_assert.svh dv/meta_tb/meta.mk
	mkdir -p $(META_TB_BUILD_DIR)/obj
	$(VERILATOR) $(META_TB_VERILATOR_FLAGS) --Mdir $(META_TB_BUILD_DIR)/obj -o lhj_meta_tb $(META_TB_SOURCES)
	cp $(META_TB_BUILD_DIR)/obj/lhj_meta_tb $@

.PHONY: meta_tb
meta_tb: $(META_TB_BUILD_DIR)/lhj_meta_tb
