# Fill unit testbench build

VERILATOR ?= verilator
FILL_TB_BUILD_DIR ?= build/fill_tb

FILL_TB_SOURCES := $(wildcard dv/fill_tb/*.cpp)
FILL_TB_HEADERS := $(wildcard dv/fill_tb/*.h) dv/unit/unit_main.h dv/unit/unit_bench.h
FILL_TB_RTL_SOURCES := $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' rtl/lhj.f 2>/dev/null) rtl/common/lhj_assert.svh

FILL_TB_VERILATOR_FLAGS := --cc --exe --build -j $(JOBS) -f rtl/lhj.f --top-module lhj_fill \
	--assert --x-assign unique --x-initial unique $(TB_OPT_FLAGS) \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/fill_tb -I$(CURDIR)/dv/unit"

$(FILL_TB_BUILD_DIR)/lhj_fill_tb: $(FILL_TB_SOURCES) $(FILL_TB_HEADERS) $(FILL_TB_RTL_SOURCES) rtl/lhj.f dv/fill_tb/fill.mk
	mkdir -p $(FILL_TB_BUILD_DIR)/obj
	$(VERILATOR) $(FILL_TB_VERILATOR_FLAGS) --Mdir $(FILL_TB_BUILD_DIR)/obj -o lhj_fill_tb $(FILL_TB_SOURCES)
	cp $(FILL_TB_BUILD_DIR)/obj/lhj_fill_tb $@

.PHONY: fill_tb
fill_tb: $(FILL_TB_BUILD_DIR)/lhj_fill_tb
