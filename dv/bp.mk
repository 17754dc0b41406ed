# Build-and-probe engine targets

BP_TOP := lhj_bp_top
BP_FILELIST := rtl/lhj_bp.f
BP_RTL_SOURCES := $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' $(BP_FILELIST) 2>/dev/null)

# Fragments of the engine's model and testbenches
-include dv/bp_model/bp_model.mk
-include $(wildcard dv/bp_*_tb/*.mk)
-include dv/bp_tb/bp_tb.mk
include dv/system/system.mk

# Unit testbenches, each with its binary build/bp_<unit>_tb/lhj_bp_<unit>_tb and
# its list dv/tests/bp_<unit>_tests.txt
BP_UNIT_BENCHES := rd build probe emit wr ctrl

BP_VERILATOR_LINT := verilator --lint-only -Wall --quiet --top-module $(BP_TOP) lint/verilator.vlt -f $(BP_FILELIST)
BP_SLANG_LINT := slang -q --top $(BP_TOP) -Wpedantic -Werror --error-limit 0 -f $(BP_FILELIST)

.PHONY: lint-bp test-bp

lint-bp:
	@mkdir -p build/lint
	@echo "lint: build-and-probe engine"
	$(BP_VERILATOR_LINT) 2>&1 | tee build/lint/bp.verilator.log
	$(BP_SLANG_LINT) 2>&1 | tee build/lint/bp.slang.log

# Engine test binaries and lists
# The unit, top-level and sweep lists run on the coverage builds and share
# their runs with make coverage, as the Makefile describes. The rate entries of
# the top-level list run on the plain build, because the coverage counters slow
# the long measurements down, and those of the unit lists, which take seconds,
# run on the coverage builds without writing data. The random jobs and the rate
# measurements take several times as long on the simulator as on Verilator, so
# the simulator runs every other entry of the top-level list.
BP_MODEL_SELFTEST := build/bp_model/lhj_bp_model_selftest
BP_MODEL_DUMP := build/bp_model/lhj_bp_model_dump
BP_SIM_FILTER := ^(?!random$$)
BP_TEST_SHARED = $(COVERAGE_BP_BENCHES)
BP_TEST_RUNS = bp_sim bp_random $(addsuffix _rate,$(BP_TEST_SHARED))
BP_TEST_CHECKS := bp_model bp_crosscheck system
TEST_BINARY_bp_top_rate := $(BP_TB_BUILD_DIR)/lhj_bp_tb
TEST_BINARY_bp_sim = $(BP_SIM_BINARY)
TEST_LIST_bp_sim := dv/tests/bp_tests.txt
TEST_OPTIONS_bp_sim := --skip-rate --filter '$(BP_SIM_FILTER)'
TEST_BINARY_bp_random := $(BP_TB_BUILD_DIR)/lhj_bp_tb
TEST_LIST_bp_random := dv/tests/bp_random_tests.txt

BP_TEST_BINARIES = $(BP_MODEL_SELFTEST) $(BP_MODEL_DUMP) $(BP_SIM_BINARY) $(TEST_BINARY_bp_top_rate) \
  $(foreach bench,$(BP_TEST_SHARED),$(COVERAGE_BINARY_$(bench))) $(SYSTEM_BINARIES)
BP_TEST_TARGETS = $(COVERAGE_DIR)/runs/bp_top.pass test-run-bp_top_rate test-run-bp_sim test-run-bp_random \
  $(foreach bench,$(filter-out bp_top,$(BP_TEST_SHARED)),$(COVERAGE_DIR)/runs/$(bench).pass) \
  $(addprefix test-run-,$(filter-out bp_top_rate bp_sim bp_random,$(BP_TEST_RUNS))) \
  $(addprefix test-check-,$(BP_TEST_CHECKS))
BP_TEST_LOGS = $(foreach name,$(BP_TEST_RUNS) $(BP_TEST_CHECKS),build/test/$(name).log) \
  $(foreach bench,$(BP_TEST_SHARED),$(COVERAGE_DIR)/runs/$(bench).log)

# Run the engine's model checks and lists alone
test-bp:
	@$(MAKE) test-lists TEST_LIST_BINARIES='$(BP_TEST_BINARIES)' TEST_LIST_TARGETS='$(BP_TEST_TARGETS)' \
	  TEST_LIST_SHARED='$(BP_TEST_SHARED)' TEST_LIST_LOGS='$(BP_TEST_LOGS)'

test-check-bp_model:
	@echo "test: engine reference model self-test"
	@$(BP_MODEL_SELFTEST) 2>&1 | tee build/test/bp_model.log || true

test-check-bp_crosscheck:
	@echo "test: engine reference model against NumPy"
	@$(PYTHON) dv/scripts/bp_crosscheck.py --model-dump $(BP_MODEL_DUMP) --build-dir build/bp_model 2>&1 \
	  | tee build/test/bp_crosscheck.log || true
