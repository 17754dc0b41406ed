# Lomma-HJP make targets

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:
MAKEFLAGS += --no-print-directory

TOP := lhj_top
FILELIST := rtl/lhj.f
RTL_FILES := $(FILELIST) $(wildcard rtl/*/*.sv rtl/*/*.svh)
JOBS ?= $(shell nproc)
PYTHON ?= python3

# Shipped builds
# Verilator takes only literals for -G, so each build carries its encoding too.
BUILDS := contiguous paged
BUILD_NAME_contiguous := BUILD_CONTIGUOUS
BUILD_VALUE_contiguous := 1'b0
BUILD_NAME_paged := BUILD_PAGED
BUILD_VALUE_paged := 1'b1

include dv/dv.mk
include syn/asap7.mk
include dv/fill_tb/fill.mk
include dv/model/model.mk
include tools/tools.mk
include formal/formal.mk
include dv/coverage/coverage.mk

# Test lists and binaries
TEST_RUNNER := dv/scripts/run_tests.py
VERILATOR_BINARY := build/verilator/lhj_tb
SMOKE_FILTER := ^smoke$$
FULL_BINARY := $(SIM_BINARY)
SMOKE_BINARY := $(VERILATOR_BINARY)

# Sum the runners' last lines, counting a run without one as a failure
TEST_SUMMARY = awk '/^[0-9]+ passed, [0-9]+ failed$$/ { passed[FILENAME] = $$1; failed[FILENAME] = $$3 } \
  END { for (i = 1; i < ARGC; i++) { name = ARGV[i]; if (!(name in passed)) failed[name] = 1; \
  total_passed += passed[name]; total_failed += failed[name] } \
  printf "%d passed, %d failed\n", total_passed, total_failed; exit (total_failed > 0) }'

VERILATOR_LINT := verilator --lint-only -Wall --quiet --top-module $(TOP) lint/verilator.vlt -f $(FILELIST)
SLANG_LINT := slang -q --top $(TOP) -Wpedantic -Werror --error-limit 0 -f $(FILELIST)

.PHONY: help lint elab test mutants synth format clean check-tools $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint         Verilator and slang on each shipped build"
	@echo "make elab         elaboration check of each shipped build by synthesis"
	@echo "make test         testbench on the simulator and on Verilator"
	@echo "make coverage     line and branch coverage of rtl/ on Verilator, with cover points"
	@echo "make formal       SymbiYosys proofs of the queues, read manager, partition stage and write credits"
	@echo "make synth        synthesis of both builds for ASAP7 at the slow corner"
	@echo "make mutants      one-line RTL faults against their tests"
	@echo "make format       Verible formatting of rtl/ in place"
	@echo "make check-tools  report any tool that is not installed"
	@echo "make clean        remove build/"

lint: $(addprefix lint-,$(BUILDS))

# Check that the encoding matches the package before linting with it
$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p build/lint
	@echo "lint: $* build ($(BUILD_NAME_$*))"
	@grep -Eq "$(BUILD_NAME_$*) *= *$(BUILD_VALUE_$*)" rtl/pkg/lhj_pkg.sv \
	  || { echo "lint: $(BUILD_NAME_$*) is no longer $(BUILD_VALUE_$*) in lhj_pkg" >&2; exit 1; }
	$(VERILATOR_LINT) "-GBUILD=$(BUILD_VALUE_$*)" 2>&1 | tee build/lint/$*.verilator.log
	$(SLANG_LINT) -G BUILD=lhj_pkg::$(BUILD_NAME_$*) 2>&1 | tee build/lint/$*.slang.log

elab: $(addprefix elab-,$(BUILDS))

# Run the model checks, the unit and top-level lists, then print one combined line
MODEL_SELFTEST := build/model/lhj_model_selftest
MODEL_DUMP := build/model/lhj_model_dump
FILL_BINARY := build/fill_tb/lhj_fill_tb

test:
	@$(MAKE) $(MODEL_SELFTEST) $(MODEL_DUMP) $(FULL_BINARY) $(SIM_PAGED_BINARY) $(SMOKE_BINARY) $(FILL_BINARY) \
	  || { echo "0 passed, 1 failed"; exit 1; }
	@mkdir -p build/test
	@status=0; \
	echo "test: reference model self-test"; \
	$(MODEL_SELFTEST) 2>&1 | tee build/test/model.log || status=1; \
	echo "test: reference model against NumPy"; \
	$(PYTHON) dv/scripts/crosscheck.py --model-dump $(MODEL_DUMP) 2>&1 | tee build/test/crosscheck.log || status=1; \
	echo "test: fill unit list on $(FILL_BINARY)"; \
	$(PYTHON) $(TEST_RUNNER) --binary $(FILL_BINARY) --list dv/tests/fill_tests.txt \
	  --log-dir build/test/fill --jobs $(JOBS) 2>&1 | tee build/test/fill.log || status=1; \
	echo "test: top-level list on $(FULL_BINARY)"; \
	$(PYTHON) $(TEST_RUNNER) --binary $(FULL_BINARY) --log-dir build/test/full --jobs $(JOBS) 2>&1 \
	  | tee build/test/full.log || status=1; \
	echo "test: paged list on $(SIM_PAGED_BINARY)"; \
	$(PYTHON) $(TEST_RUNNER) --binary $(SIM_PAGED_BINARY) --list dv/tests/paged_tests.txt \
	  --log-dir build/test/paged --jobs $(JOBS) 2>&1 | tee build/test/paged.log || status=1; \
	echo "test: smoke tests on $(SMOKE_BINARY)"; \
	$(PYTHON) $(TEST_RUNNER) --binary $(SMOKE_BINARY) --filter '$(SMOKE_FILTER)' \
	  --log-dir build/test/smoke --jobs $(JOBS) 2>&1 \
	  | tee build/test/smoke.log || status=1; \
	$(TEST_SUMMARY) build/test/model.log build/test/crosscheck.log build/test/fill.log \
	  build/test/full.log build/test/paged.log build/test/smoke.log || status=1; \
	exit $$status

# Synthesis of each full-size build with the RAM macros
# The builds run one after the other to keep to JOBS threads. A failed run or
# a summary without every figure fails the target once both have run.
synth:
	@status=0; \
	for build in $(SYNTH_BUILDS); do \
	  echo "synth: synthesis of $(TOP), $$build build, into $(SYNTH_ROOT)/$$build"; \
	  $(MAKE) synth-netlist-$$build || status=1; \
	done; \
	echo "synth: summary"; \
	$(PYTHON) syn/summary.py --macros '$(SYNTH_MACROS)' $(addprefix $(SYNTH_ROOT)/,$(SYNTH_BUILDS)) || status=1; \
	exit $$status

# Apply each one-line fault of the mutant table to a copy and run its tests
mutants:
	$(PYTHON) dv/mutants/run.py --binary-target $(SIM_BINARY) --fill-binary-target $(FILL_BINARY) \
	  --paged-binary-target $(SIM_PAGED_BINARY)

format:
	verible-verilog-format --inplace $(sort $(shell find rtl -name '*.sv'))

check-tools:
	@for tool in verilator slang $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed (it does not come from Debian's packages)" >&2; exit 1; }; \
	done
	@echo "check-tools: verilator slang $(TOOL_COMMANDS) found"

clean:
	rm -rf build
