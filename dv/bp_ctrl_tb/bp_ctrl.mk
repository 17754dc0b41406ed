# Engine control unit testbench build

VERILATOR ?= verilator
BP_CTRL_TB_BUILD_DIR ?= build/bp_ctrl_tb
BP_CTRL_TB_BINARY := $(BP_CTRL_TB_BUILD_DIR)/lhj_bp_ctrl_tb

# The bench elaborates the control unit alone, with three table numbers so that
# short tests reach the wrap, and binds the sequencer's properties
BP_CTRL_TB_SOURCES := $(wildcard dv/bp_ctrl_tb/*.cpp)
BP_CTRL_TB_HEADERS := $(wildcard dv/bp_ctrl_tb/*.h) dv/unit/unit_main.h dv/unit/unit_bench.h sw/lhj_bp_regs.h
BP_CTRL_TB_RTL_SOURCES := rtl/pkg/lhj_pkg.sv rtl/pkg/lhj_bp_pkg.sv rtl/common/lhj_ram_1p.sv \
	rtl/common/lhj_ram_1r1w.sv rtl/common/lhj_axil_port.sv rtl/common/lhj_regs_core.sv rtl/units/lhj_ctrl_ring.sv \
	rtl/units/lhj_bp_ctrl_regs.sv rtl/units/lhj_bp_ctrl_cpl.sv rtl/units/lhj_bp_ctrl_check.sv \
	rtl/units/lhj_bp_ctrl_seq.sv rtl/units/lhj_bp_ctrl.sv formal/lhj_bp_ctrl_seq_props.sv

BP_CTRL_TB_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) +incdir+rtl/common $(BP_CTRL_TB_RTL_SOURCES) \
	--top-module lhj_bp_ctrl -GTABLE_NUMBERS=3 --assert --x-assign unique --x-initial unique $(TB_OPT_FLAGS) \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/bp_ctrl_tb -I$(CURDIR)/dv/unit -I$(CURDIR)/sw"

$(BP_CTRL_TB_BINARY): $(BP_CTRL_TB_SOURCES) $(BP_CTRL_TB_HEADERS) $(BP_CTRL_TB_RTL_SOURCES) \
		rtl/common/lhj_assert.svh dv/bp_ctrl_tb/bp_ctrl.mk
	mkdir -p $(BP_CTRL_TB_BUILD_DIR)/obj
	$(VERILATOR) $(BP_CTRL_TB_VERILATOR_FLAGS) --Mdir $(BP_CTRL_TB_BUILD_DIR)/obj -o lhj_bp_ctrl_tb \
	  $(BP_CTRL_TB_SOURCES)
	cp $(BP_CTRL_TB_BUILD_DIR)/obj/lhj_bp_ctrl_tb $@

.PHONY: bp_ctrl_tb test-bp-ctrl
bp_ctrl_tb: $(BP_CTRL_TB_BINARY)

test-bp-ctrl: $(BP_CTRL_TB_BINARY)
	@mkdir -p $(BP_CTRL_TB_BUILD_DIR)
	$(PYTHON) dv/scripts/run_tests.py --binary $(BP_CTRL_TB_BINARY) --list dv/tests/bp_ctrl_tests.txt \
	  --log-dir $(BP_CTRL_TB_BUILD_DIR)/logs --jobs $(JOBS)
