# Probe unit testbench build

VERILATOR ?= verilator
BP_PROBE_TB_BUILD_DIR ?= build/bp_probe_tb

BP_PROBE_TB_SOURCES := $(wildcard dv/bp_probe_tb/*.cpp)
BP_PROBE_TB_HEADERS := $(wildcard dv/bp_probe_tb/*.h) dv/unit/unit_main.h dv/unit/unit_bench.h
BP_PROBE_TB_RTL_SOURCES := $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' rtl/lhj_bp.f 2>/dev/null) rtl/common/lhj_assert.svh

# Compile the generated C++ at -O1, as the other unit benches do
BP_PROBE_TB_VERILATOR_FLAGS := --cc --exe --build -j $(or $(JOBS),2) -f rtl/lhj_bp.f --top-module lhj_bp_probe \
	-f formal/lhj_bp_sva.f \
	--assert --x-assign unique --x-initial unique \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
	-CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/bp_probe_tb -I$(CURDIR)/dv/unit"

$(BP_PROBE_TB_BUILD_DIR)/lhj_bp_probe_tb: $(BP_PROBE_TB_SOURCES) $(BP_PROBE_TB_HEADERS) $(BP_PROBE_TB_RTL_SOURCES) \
  rtl/lhj_bp.f $(BP_SVA_BIND_FILES) formal/lhj_bp_sva.f dv/bp_probe_tb/bp_probe.mk
	mkdir -p $(BP_PROBE_TB_BUILD_DIR)/obj
	$(VERILATOR) $(BP_PROBE_TB_VERILATOR_FLAGS) --Mdir $(BP_PROBE_TB_BUILD_DIR)/obj -o lhj_bp_probe_tb \
	  $(BP_PROBE_TB_SOURCES)
	cp $(BP_PROBE_TB_BUILD_DIR)/obj/lhj_bp_probe_tb $@

.PHONY: bp_probe_tb
bp_probe_tb: $(BP_PROBE_TB_BUILD_DIR)/lhj_bp_probe_tb
