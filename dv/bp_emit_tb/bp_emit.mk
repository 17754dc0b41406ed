# Emit unit testbench build

VERILATOR ?= verilator
BP_EMIT_TB_BUILD_DIR ?= build/bp_emit_tb
BP_EMIT_TB_JOBS ?= $(or $(JOBS),2)

BP_EMIT_TB_SOURCES := $(wildcard dv/bp_emit_tb/*.cpp)
BP_EMIT_TB_HEADERS := $(wildcard dv/bp_emit_tb/*.h) dv/unit/unit_main.h dv/unit/unit_bench.h
BP_EMIT_TB_RTL_SOURCES := rtl/pkg/lhj_pkg.sv rtl/pkg/lhj_bp_pkg.sv rtl/common/lhj_fifo.sv \
	rtl/units/lhj_bp_emit_pack.sv rtl/units/lhj_bp_emit.sv formal/lhj_bp_emit_props.sv

BP_EMIT_TB_VERILATOR_FLAGS := --cc --exe --build -j $(BP_EMIT_TB_JOBS) +incdir+rtl/common $(BP_EMIT_TB_RTL_SOURCES) \
	--top-module lhj_bp_emit --assert --x-assign unique --x-initial unique $(TB_OPT_FLAGS) \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/bp_emit_tb -I$(CURDIR)/dv/unit"

$(BP_EMIT_TB_BUILD_DIR)/lhj_bp_emit_tb: $(BP_EMIT_TB_SOURCES) $(BP_EMIT_TB_HEADERS) $(BP_EMIT_TB_RTL_SOURCES) \
		rtl/common/lhj_assert.svh dv/bp_emit_tb/bp_emit.mk
	mkdir -p $(BP_EMIT_TB_BUILD_DIR)/obj
	$(VERILATOR) $(BP_EMIT_TB_VERILATOR_FLAGS) --Mdir $(BP_EMIT_TB_BUILD_DIR)/obj -o lhj_bp_emit_tb $(BP_EMIT_TB_SOURCES)
	cp $(BP_EMIT_TB_BUILD_DIR)/obj/lhj_bp_emit_tb $@

.PHONY: bp_emit_tb
bp_emit_tb: $(BP_EMIT_TB_BUILD_DIR)/lhj_bp_emit_tb
