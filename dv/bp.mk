# Build-and-probe engine targets

BP_TOP := lhj_bp_top
BP_FILELIST := rtl/lhj_bp.f
BP_RTL_SOURCES := $(shell sed -n 's/^\([^+#].*\.sv\)$$/\1/p' $(BP_FILELIST) 2>/dev/null)

# Fragments of the engine's model and testbenches
-include dv/bp_model/bp_model.mk
-include $(wildcard dv/bp_*_tb/*.mk)
-include dv/bp_tb/bp_tb.mk
include dv/system/system.mk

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

# Engine test binaries and lists
BP_MODEL_SELFTEST := build/bp_model/lhj_bp_model_selftest
BP_MODEL_DUMP := build/bp_model/lhj_bp_model_dump
BP_TEST_BINARIES = $(BP_MODEL_SELFTEST) $(BP_MODEL_DUMP) $(foreach unit,$(BP_UNIT_BENCHES),$(call BP_UNIT_BINARY,$(unit))) \
  $(BP_SIM_BINARY) $(BP_TB_BUILD_DIR)/lhj_bp_tb $(BP_TB_SWEEP_BUILD_DIR)/lhj_bp_tb

# The random jobs and the rate measurements take several times as long on the
# simulator as on Verilator, so they run on Verilator only, and the simulator
# runs every other entry of the top-level list.
BP_SIM_FILTER := ^(?!random$$)
BP_TEST_BUILD_JOBS := 4

# Run the engine's model checks, unit lists and top-level lists, one log each
# Every log ends with the runner's summary line, which the test target adds up.
test-bp:
	@$(MAKE) -j $(BP_TEST_BUILD_JOBS) JOBS=2 $(BP_TEST_BINARIES) || { echo "0 passed, 1 failed"; exit 1; }
	@mkdir -p build/test
	@status=0; \
	echo "test: engine reference model self-test"; \
	$(BP_MODEL_SELFTEST) 2>&1 | tee build/test/bp_model.log || status=1; \
	echo "test: engine reference model against NumPy"; \
	$(PYTHON) dv/scripts/bp_crosscheck.py --model-dump $(BP_MODEL_DUMP) --build-dir build/bp_model 2>&1 \
	  | tee build/test/bp_crosscheck.log || status=1; \
	for unit in $(BP_UNIT_BENCHES); do \
	  echo "test: engine $$unit unit list"; \
	  $(PYTHON) $(TEST_RUNNER) --binary build/bp_$${unit}_tb/lhj_bp_$${unit}_tb --list dv/tests/bp_$${unit}_tests.txt \
	    --log-dir build/test/bp_$$unit --jobs $(JOBS) 2>&1 | tee build/test/bp_$$unit.log || status=1; \
	done; \
	echo "test: engine top-level list on $(BP_TB_BUILD_DIR)/lhj_bp_tb"; \
	$(PYTHON) $(TEST_RUNNER) --binary $(BP_TB_BUILD_DIR)/lhj_bp_tb --list dv/tests/bp_tests.txt \
	  --log-dir build/test/bp_top --jobs $(JOBS) 2>&1 | tee build/test/bp_top.log || status=1; \
	echo "test: engine sweep list on $(BP_TB_SWEEP_BUILD_DIR)/lhj_bp_tb"; \
	$(PYTHON) $(TEST_RUNNER) --binary $(BP_TB_SWEEP_BUILD_DIR)/lhj_bp_tb --list dv/tests/bp_sweep_tests.txt \
	  --log-dir build/test/bp_sweep --jobs $(JOBS) 2>&1 | tee build/test/bp_sweep.log || status=1; \
	echo "test: engine random regression on $(BP_TB_BUILD_DIR)/lhj_bp_tb"; \
	$(PYTHON) $(TEST_RUNNER) --binary $(BP_TB_BUILD_DIR)/lhj_bp_tb --list dv/tests/bp_random_tests.txt \
	  --log-dir build/test/bp_random --jobs $(JOBS) 2>&1 | tee build/test/bp_random.log || status=1; \
	echo "test: engine top-level list without random jobs and rates on $(BP_SIM_BINARY)"; \
	$(PYTHON) $(TEST_RUNNER) --binary $(BP_SIM_BINARY) --list dv/tests/bp_tests.txt --skip-rate \
	  --filter '$(BP_SIM_FILTER)' --log-dir build/test/bp_sim --jobs $(JOBS) 2>&1 | tee build/test/bp_sim.log || status=1; \
	$(MAKE) test-system || status=1; \
	exit $$status

BP_TEST_LOGS := build/test/bp_model.log build/test/bp_crosscheck.log \
  $(foreach unit,$(BP_UNIT_BENCHES),build/test/bp_$(unit).log) \
  build/test/bp_top.log build/test/bp_sweep.log build/test/bp_random.log build/test/bp_sim.log $(SYSTEM_LOG)
