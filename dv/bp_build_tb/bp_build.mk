# Build and table unit testbench build

VERILATOR ?= verilator
BP_BUILD_TB_BUILD_DIR ?= build/bp_build_tb

# The bench elaborates the build unit and the table with the RAM wrappers, and
# binds the head bank's properties
BP_BUILD_TB_SOURCES := $(wildcard dv/bp_build_tb/*.cpp)
BP_BUILD_TB_HEADERS := $(wildcard dv/bp_build_tb/*.h) dv/unit/unit_main.h dv/unit/unit_bench.h
BP_BUILD_TB_RTL_SOURCES := rtl/pkg/lhj_pkg.sv rtl/pkg/lhj_bp_pkg.sv rtl/common/lhj_mwq.sv \
	rtl/common/lhj_ram_1p.sv rtl/units/lhj_bp_build_pkg.sv rtl/units/lhj_bp_build_bank.sv \
	rtl/units/lhj_bp_build_links.sv rtl/units/lhj_bp_build.sv rtl/units/lhj_bp_table.sv \
	formal/lhj_bp_build_bank_props.sv dv/bp_build_tb/lhj_bp_build_tb_top.sv

BP_BUILD_TB_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) +incdir+rtl/common $(BP_BUILD_TB_RTL_SOURCES) \
	--top-module lhj_bp_build_tb_top --assert --x-assign unique --x-initial unique $(TB_OPT_FLAGS) \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/bp_build_tb -I$(CURDIR)/dv/unit"

$(BP_BUILD_TB_BUILD_DIR)/lhj_bp_build_tb: $(BP_BUILD_TB_SOURCES) $(BP_BUILD_TB_HEADERS) $(BP_BUILD_TB_RTL_SOURCES) \
		rtl/common/lhj_assert.svh dv/bp_build_tb/bp_build.mk
	mkdir -p $(BP_BUILD_TB_BUILD_DIR)/obj
	$(VERILATOR) $(BP_BUILD_TB_VERILATOR_FLAGS) --Mdir $(BP_BUILD_TB_BUILD_DIR)/obj -o lhj_bp_build_tb \
	  $(BP_BUILD_TB_SOURCES)
	cp $(BP_BUILD_TB_BUILD_DIR)/obj/lhj_bp_build_tb $@

.PHONY: bp_build_tb
bp_build_tb: $(BP_BUILD_TB_BUILD_DIR)/lhj_bp_build_tb

# The same bench on the macro models, which checks the mapping of the three
# arrays onto the ASAP7 macros in simulation
BP_BUILD_TB_MACROS_BUILD_DIR ?= build/bp_build_tb_macros
BP_BUILD_TB_MACRO_MODELS := syn/models/fakeram7_2048x39.sv syn/models/fakeram7_256x256.sv \
	syn/models/fakeram_256x128.sv syn/models/fakeram_256x64.sv syn/models/fakeram7_64x256.sv

$(BP_BUILD_TB_MACROS_BUILD_DIR)/lhj_bp_build_tb: $(BP_BUILD_TB_SOURCES) $(BP_BUILD_TB_HEADERS) \
		$(BP_BUILD_TB_RTL_SOURCES) $(BP_BUILD_TB_MACRO_MODELS) rtl/common/lhj_assert.svh dv/bp_build_tb/bp_build.mk
	mkdir -p $(BP_BUILD_TB_MACROS_BUILD_DIR)/obj
	$(VERILATOR) $(BP_BUILD_TB_VERILATOR_FLAGS) +define+LHJ_ASAP7_MACROS $(BP_BUILD_TB_MACRO_MODELS) \
	  --Mdir $(BP_BUILD_TB_MACROS_BUILD_DIR)/obj -o lhj_bp_build_tb $(BP_BUILD_TB_SOURCES)
	cp $(BP_BUILD_TB_MACROS_BUILD_DIR)/obj/lhj_bp_build_tb $@

.PHONY: bp_build_tb_macros
bp_build_tb_macros: $(BP_BUILD_TB_MACROS_BUILD_DIR)/lhj_bp_build_tb
