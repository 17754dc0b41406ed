# Build-and-probe engine targets

BP_TOP := lhj_bp_top
BP_FILELIST := rtl/lhj_bp.f
BP_RTL_SOURCES := $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' $(BP_FILELIST) 2>/dev/null)

# Fragments of the engine's model and testbenches
-include dv/bp_model/bp_model.mk
-include $(wildcard dv/bp_*_tb/*.mk)
-include dv/bp_tb/bp_tb.mk

# Unit testbenches, each with its binary and list
BP_UNIT_BENCHES := rd build probe emit wr ctrl
BP_UNIT_BINARY = build/bp_$(1)_tb/lhj_bp_$(1)_tb
BP_UNIT_LIST = dv/tests/bp_$(1)_tests.txt

BP_VERILATOR_LINT := verilator --lint-only -Wall --quiet --top-module $(BP_TOP) lint/verilator.vlt -f $(BP_FILELIST)
BP_SLANG_LINT := slang -q --top $(BP_TOP) -Wpedantic -Werror --error-limit 0 -f $(BP_FILELIST)

.PHONY: lint-bp test-bp

lint-bp:
	@mkdir -p build/lint
	@echo "lint: build-and-probe engine"
	$(BP_VERILATOR_LINT) 2>&1 | tee build/lint/bp.verilator.log
	$(BP_SLANG_LINT) 2>&1 | tee build/lint/bp.slang.log
