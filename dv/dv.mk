# Top-level testbench build

VERILATOR ?= verilator
TB_MODEL_DIR ?= dv/model
TB_BUILD_DIR ?= build/verilator

# The partitioner's side of the system join in dv/system runs on this bench too
TB_SOURCES := $(wildcard dv/tb/*.cpp) dv/system/system_partition.cpp $(TB_MODEL_DIR)/lhj_model.cpp $(TB_MODEL_DIR)/lhj_stim.cpp
TB_HEADERS := $(wildcard dv/tb/*.h) $(wildcard $(TB_MODEL_DIR)/*.h) dv/system/system_files.h sw/lhj_regs.h
TB_INCLUDES := -I$(CURDIR)/dv/tb -I$(CURDIR)/$(TB_MODEL_DIR) -I$(CURDIR)/sw
TB_CFLAGS := -std=c++17 $(TB_INCLUDES)

# Compile the generated C++ at -O1. At -O2 one generated file took thirty
# times as long to compile for about 7% faster simulation.
TB_OPT_FLAGS := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
TB_RTL_SOURCES := $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' rtl/lhj.f 2>/dev/null)

TB_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) --top-module lhj_top -f rtl/lhj.f \
	--assert --x-assign unique --x-initial unique -O3 $(TB_OPT_FLAGS) \
	-CFLAGS "$(TB_CFLAGS)"

$(TB_BUILD_DIR)/lhj_tb: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL_SOURCES) rtl/lhj.f
	mkdir -p $(TB_BUILD_DIR)/obj
	$(VERILATOR) $(TB_VERILATOR_FLAGS) --Mdir $(TB_BUILD_DIR)/obj -o lhj_tb $(TB_SOURCES)
	cp $(TB_BUILD_DIR)/obj/lhj_tb $@

# Paged build of the testbench
# The build parameter goes to the simulator as a literal, because -G takes no
# package names. TB_PAGED_FLAGS serves any simulator that takes Verilator's flags.
TB_PAGED_BUILD_DIR ?= build/verilator_paged
TB_PAGED_FLAGS := "-GBUILD=$(or $(BUILD_VALUE_paged),1'b1)"

$(TB_PAGED_BUILD_DIR)/lhj_tb: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL_SOURCES) rtl/lhj.f
	mkdir -p $(TB_PAGED_BUILD_DIR)/obj
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(TB_PAGED_FLAGS) --Mdir $(TB_PAGED_BUILD_DIR)/obj -o lhj_tb $(TB_SOURCES)
	cp $(TB_PAGED_BUILD_DIR)/obj/lhj_tb $@
