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

# Layout builds: the partitioner's two and the engine
PNR_BUILDS := $(BUILDS) bp

include dv/dv.mk
include syn/asap7.mk
include dv/fill_tb/fill.mk
include dv/meta_tb/meta.mk
include dv/model/model.mk
include tools/tools.mk
include tools/pnr.mk
include tools/unit_eq.mk
include tools/refactor_eq.mk
include formal/formal.mk
include dv/bp.mk
include tools/bp_sim.mk
include dv/coverage/coverage.mk

# Test lists and binaries
TEST_RUNNER := dv/scripts/run_tests.py
SMOKE_FILTER := ^smoke$$
FULL_BINARY := $(SIM_BINARY)
SMOKE_BINARY := $(COVERAGE_BINARY_top)

# Sum the runners' last lines, counting a run without one as a failure
TEST_SUMMARY = awk '/^[0-9]+ passed, [0-9]+ failed$$/ { passed[FILENAME] = $$1; failed[FILENAME] = $$3 } \
  END { for (i = 1; i < ARGC; i++) { name = ARGV[i]; if (!(name in passed)) failed[name] = 1; \
  total_passed += passed[name]; total_failed += failed[name] } \
  printf "%d passed, %d failed\n", total_passed, total_failed; exit (total_failed > 0) }'

VERILATOR_LINT := verilator --lint-only -Wall --quiet --top-module $(TOP) lint/verilator.vlt -f $(FILELIST)
SLANG_LINT := slang -q --top $(TOP) -Wpedantic -Werror --error-limit 0 -f $(FILELIST)

.PHONY: help lint elab test test-bp mutants synth synth-bp pnr format clean check-tools $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint         Verilator and slang on each shipped build"
	@echo "make elab         elaboration check of each shipped build by synthesis"
	@echo "make test         testbenches of both blocks on the simulator and on Verilator"
	@echo "make test-bp      the engine's model, unit and top-level tests alone"
	@echo "make coverage     line and branch coverage of rtl/ on Verilator, with cover points"
	@echo "make formal       SymbiYosys proofs of the queues, read manager, partition stage and write credits"
	@echo "make synth        synthesis of both builds and of the engine for ASAP7 at the slow corner"
	@echo "make synth-bp     synthesis of the engine alone"
	@echo "make mutants      one-line RTL faults against their tests"
	@echo "make pnr          layout of both partitioner builds and of the engine, with equivalence and netlist tests"
	@echo "make unit-equivalence  each unit synthesized alone and proved equal to its RTL"
	@echo "make format       Verible formatting of rtl/ in place"
	@echo "make check-tools  report any tool that is not installed"
	@echo "make clean        remove build/"

lint: $(addprefix lint-,$(BUILDS)) lint-bp

# Check that the encoding matches the package before linting with it
$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p build/lint
	@echo "lint: $* build ($(BUILD_NAME_$*))"
	@grep -Eq "$(BUILD_NAME_$*) *= *$(BUILD_VALUE_$*)" rtl/pkg/lhj_pkg.sv \
	  || { echo "lint: $(BUILD_NAME_$*) is no longer $(BUILD_VALUE_$*) in lhj_pkg" >&2; exit 1; }
	$(VERILATOR_LINT) "-GBUILD=$(BUILD_VALUE_$*)" 2>&1 | tee build/lint/$*.verilator.log
	$(SLANG_LINT) -G BUILD=lhj_pkg::$(BUILD_NAME_$*) 2>&1 | tee build/lint/$*.slang.log

elab: $(addprefix elab-,$(BUILDS)) elab-bp

# Model checks and list runs of make test
MODEL_SELFTEST := build/model/lhj_model_selftest
MODEL_DUMP := build/model/lhj_model_dump
FILL_BINARY := build/fill_tb/lhj_fill_tb
META_BINARY := build/meta_tb/lhj_meta_tb

# Lists that run on Verilator share the coverage builds with make coverage.
# Their entries without rate run once for both targets, by the rules of
# coverage.mk, and their rate entries run here. The partitioner's top-level and
# paged lists run on the simulator, and its smoke test on the coverage build.
TEST_SHARED := fill meta
TEST_RUNS := full paged smoke $(addsuffix _rate,$(TEST_SHARED))
TEST_CHECKS := model crosscheck
TEST_BINARY_full := $(FULL_BINARY)
TEST_LIST_full := dv/tests/tests.txt
TEST_BINARY_paged := $(SIM_PAGED_BINARY)
TEST_LIST_paged := dv/tests/paged_tests.txt
TEST_BINARY_smoke := $(SMOKE_BINARY)
TEST_LIST_smoke := dv/tests/tests.txt
TEST_OPTIONS_smoke := --filter '$(SMOKE_FILTER)'
$(foreach bench,$(TEST_SHARED) $(COVERAGE_BP_BENCHES), \
  $(eval TEST_BINARY_$(bench)_rate ?= $(COVERAGE_BINARY_$(bench))) \
  $(eval TEST_LIST_$(bench)_rate := $(COVERAGE_LIST_$(bench))) \
  $(eval TEST_OPTIONS_$(bench)_rate := --only-rate))

# Build, then run every check and list side by side under one job limit
# Lists start in the order given. A list whose
# binary did not build fails each of its entries. The summary adds up the last
# line of every log, counting a log without one as a failure.
TEST_BUILD_JOBS ?= 4
TEST_BUILD_THREADS ?= 2
TEST_BINARIES = $(MODEL_SELFTEST) $(MODEL_DUMP) $(FULL_BINARY) $(SIM_PAGED_BINARY) $(SMOKE_BINARY) \
  $(foreach bench,$(TEST_SHARED),$(COVERAGE_BINARY_$(bench)))
TEST_TARGETS = $(addprefix test-run-,$(TEST_RUNS)) $(foreach bench,$(TEST_SHARED),$(COVERAGE_DIR)/runs/$(bench).pass) \
  $(addprefix test-check-,$(TEST_CHECKS))
TEST_LOGS = $(foreach name,$(TEST_RUNS) $(TEST_CHECKS),build/test/$(name).log) \
  $(foreach bench,$(TEST_SHARED),$(COVERAGE_DIR)/runs/$(bench).log)

# Start the lists with the longest entries first
TEST_FIRST = $(COVERAGE_DIR)/runs/bp_top.pass test-run-bp_top_rate test-run-full test-run-paged test-run-bp_sim \
  $(COVERAGE_DIR)/runs/bp_sweep.pass

test:
	@$(MAKE) test-lists TEST_LIST_BINARIES='$(TEST_BINARIES) $(BP_TEST_BINARIES)' \
	  TEST_LIST_TARGETS='$(TEST_FIRST) $(filter-out $(TEST_FIRST),$(BP_TEST_TARGETS) $(TEST_TARGETS))' \
	  TEST_LIST_SHARED='$(TEST_SHARED) $(BP_TEST_SHARED)' TEST_LIST_LOGS='$(TEST_LOGS) $(BP_TEST_LOGS)'

# Each step stands on a line of its own, so that make -n only prints the
# steps that do not call make
.PHONY: test-lists
test-lists:
	@mkdir -p build
	@rm -f build/test.failed
	@echo "test: building $(words $(TEST_LIST_BINARIES)) binaries"
	@$(MAKE) -k -j $(TEST_BUILD_JOBS) JOBS=$(TEST_BUILD_THREADS) $(TEST_LIST_BINARIES) || touch build/test.failed
	@rm -rf build/test $(foreach bench,$(TEST_LIST_SHARED),$(COVERAGE_DIR)/runs/$(bench).pass \
	  $(COVERAGE_DIR)/runs/$(bench).log)
	@mkdir -p build/test $(COVERAGE_DIR)/runs
	@echo "test: running $(words $(TEST_LIST_TARGETS)) lists and checks, $(JOBS) jobs at a time"
	@$(MAKE) -k -j $(JOBS) $(TEST_LIST_TARGETS) || touch build/test.failed
	@touch $(TEST_LIST_LOGS)
	@echo "test: summary of $(words $(TEST_LIST_LOGS)) logs"
	@$(TEST_SUMMARY) $(TEST_LIST_LOGS) && [ ! -e build/test.failed ]

# One list on one binary, with the options of its name
# A run never stops make, so that every list runs and reports.
test-run-%:
	@mkdir -p build/test
	@echo "test: $(TEST_LIST_$*) $(TEST_OPTIONS_$*) on $(TEST_BINARY_$*)"
	@$(PYTHON) $(TEST_RUNNER) --name $* --binary $(TEST_BINARY_$*) --list $(TEST_LIST_$*) $(TEST_OPTIONS_$*) \
	  --log-dir build/test/$* --jobs $(JOBS) 2>&1 | tee build/test/$*.log || true

# Model checks
test-check-model:
	@echo "test: reference model self-test"
	@$(MODEL_SELFTEST) 2>&1 | tee build/test/model.log || true

test-check-crosscheck:
	@echo "test: reference model against NumPy"
	@$(PYTHON) dv/scripts/crosscheck.py --model-dump $(MODEL_DUMP) 2>&1 | tee build/test/crosscheck.log || true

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
	$(MAKE) synth-bp || status=1; \
	exit $$status

# Synthesis of the engine with its macros
# The engine has a macro list of its own, so its summary is a table of its own.
synth-bp:
	@status=0; \
	echo "synth: synthesis of $(BP_TOP) into $(SYNTH_ROOT)/bp"; \
	$(MAKE) synth-netlist-bp || status=1; \
	echo "synth: engine summary"; \
	$(PYTHON) syn/summary.py --macros '$(BP_SYNTH_MACROS)' $(SYNTH_ROOT)/bp || status=1; \
	exit $$status

# Layout
# Both partitioner builds and the engine are laid out whole from the same
# constraints and settings, at the size that pnr/README.rst gives with its
# reason. Each layout build is synthesized by its synthesis rule with its units
# kept as modules, laid out by the stock flow, and its netlist runs one
# top-level test and the reset check. The routed netlist is then proved equal
# to the RTL unit by unit.
PNR_DIR := build/pnr
PNR_CONFIG := pnr/config.mk
PNR_PARTITION_BITS_MAX := 12
PNR_CORES ?= 4
PNR_STEPS := synth layout figures gls reset unit-equivalence
PNR_RESULTS = $(PNR_DIR)/$*/flow/results/asap7/$(PNR_TOP_$*)/base

# Top, file list, macros and synthesis parameters of each layout build
PNR_TOP_contiguous = $(TOP)
PNR_TOP_paged = $(TOP)
PNR_TOP_bp = $(BP_TOP)
PNR_FILELIST_contiguous = $(FILELIST)
PNR_FILELIST_paged = $(FILELIST)
PNR_FILELIST_bp = $(BP_FILELIST)
PNR_MACROS_contiguous = $(SYNTH_MACROS)
PNR_MACROS_paged = $(SYNTH_MACROS)
PNR_MACROS_bp = $(BP_SYNTH_MACROS)
PNR_SYNTH_PARAMETERS_contiguous = BUILD=lhj_pkg::$(BUILD_NAME_contiguous) PARTITION_BITS_MAX=$(PNR_PARTITION_BITS_MAX)
PNR_SYNTH_PARAMETERS_paged = BUILD=lhj_pkg::$(BUILD_NAME_paged) PARTITION_BITS_MAX=$(PNR_PARTITION_BITS_MAX)
PNR_SYNTH_PARAMETERS_bp =

# Netlist test of each layout build
PNR_TEST_contiguous := smoke
PNR_TEST_paged := paged_regs
PNR_TEST_bp := smoke
PNR_TEST_LIST_contiguous := dv/tests/tests.txt
PNR_TEST_LIST_paged := dv/tests/paged_tests.txt
PNR_TEST_LIST_bp := dv/tests/bp_tests.txt
PNR_GLS_SOURCES_contiguous = $(TB_SOURCES)
PNR_GLS_SOURCES_paged = $(TB_SOURCES)
PNR_GLS_SOURCES_bp = $(BP_TB_SOURCES)
PNR_GLS_CFLAGS_contiguous = $(TB_CFLAGS)
PNR_GLS_CFLAGS_paged = $(TB_CFLAGS)
PNR_GLS_CFLAGS_bp = $(BP_TB_CFLAGS)

# Packages read ahead of the netlist by the reset check
PNR_RESET_PACKAGES_contiguous := rtl/pkg/lhj_pkg.sv
PNR_RESET_PACKAGES_paged := rtl/pkg/lhj_pkg.sv
PNR_RESET_PACKAGES_bp := rtl/pkg/lhj_pkg.sv rtl/pkg/lhj_bp_pkg.sv

# Defines of the reset check, which choose its top and write ID width
PNR_RESET_DEFINES_contiguous :=
PNR_RESET_DEFINES_paged :=
PNR_RESET_DEFINES_bp := LHJ_RESET_ENGINE

.PHONY: $(addprefix pnr-,$(PNR_BUILDS)) $(foreach step,$(PNR_STEPS),$(addprefix pnr-$(step)-,$(PNR_BUILDS)))

pnr:
	@status=0; \
	for build in $(PNR_BUILDS); do $(MAKE) pnr-$$build || status=1; done; \
	$(PYTHON) pnr/figures.py $(addprefix $(PNR_DIR)/,$(PNR_BUILDS)) || status=1; \
	exit $$status

# Run the steps of one build in order, timing each
# A step that fails does not stop the later ones, so that every check reports,
# but the build fails.
$(addprefix pnr-,$(PNR_BUILDS)): pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/times.txt
	@status=0; \
	for step in $(PNR_STEPS); do \
	  echo "pnr: $* build, step $$step"; \
	  start=$$(date +%s); \
	  if $(MAKE) pnr-$$step-$*; then result=pass; else result=FAIL; status=1; fi; \
	  echo "$$step $$result $$(( $$(date +%s) - start )) s" >> $(PNR_DIR)/$*/times.txt; \
	done; \
	echo "pnr: $* build, step results and times"; \
	cat $(PNR_DIR)/$*/times.txt; \
	exit $$status

# Synthesize at the layout size
$(addprefix pnr-synth-,$(PNR_BUILDS)): pnr-synth-%:
	@$(MAKE) synth-netlist-$* SYNTH_DIR=$(PNR_DIR)/$*/synth SYNTH_KEEP_MODULES='$(call PNR_UNIT_EQ_BOXES,$*)' \
	  SYNTH_PARAMETERS='$(PNR_SYNTH_PARAMETERS_$*)'
	@cat $(PNR_DIR)/$*/synth/summary.txt

# Place and route
# PNR_LAYOUT_STEP stops the flow after an earlier step of its own, such as cts.
# Once the flow has finished, the databases of its earlier stages are removed,
# because they take about 20 GB a build and no later step reads them.
# PNR_KEEP_STAGES=1 keeps them.
PNR_LAYOUT_STEP ?= finish
PNR_KEEP_STAGES ?= 0

$(addprefix pnr-layout-,$(PNR_BUILDS)): pnr-layout-%:
	@rm -rf $(PNR_DIR)/$*/flow
	@mkdir -p $(PNR_DIR)/$*/flow
	$(PNR_FLOW) $(PNR_LAYOUT_STEP) > $(PNR_DIR)/$*/flow/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/$*/flow/flow.log >&2; exit 1; }
	@if [ "$(PNR_KEEP_STAGES)" != 1 ] && [ -f $(PNR_RESULTS)/6_final.odb ]; then \
	  find $(PNR_RESULTS) -name '*.odb' ! -name 6_final.odb -delete; \
	  echo "pnr: databases of the earlier stages removed from $(PNR_RESULTS)"; fi

# Read the layout reports
$(addprefix pnr-figures-,$(PNR_BUILDS)): pnr-figures-%:
	@$(PYTHON) pnr/figures.py $(PNR_DIR)/$*

# Prove the routed netlist of a partitioner build equal to the RTL as one
$(addprefix pnr-equivalence-,$(BUILDS)): pnr-equivalence-%:
	@rm -rf $(PNR_DIR)/$*/eq
	@mkdir -p $(PNR_DIR)/$*/eq/in
	@echo "pnr: writing the reference of the $* build"
	$(PNR_REF_CMD) 2>&1 | tee $(PNR_DIR)/$*/eq/ref.log
	@cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/$*/eq/in/netlist.v
	@cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/stages
	@$(PNR_EQ_JOB) > $(PNR_DIR)/$*/eq/job.yaml
	@echo "pnr: proving the routed netlist of the $* build"
	$(PNR_EQ_CMD)

# Run one top-level test on the synthesized netlist
$(addprefix pnr-gls-,$(PNR_BUILDS)): pnr-gls-%:
	@rm -rf $(PNR_DIR)/$*/gls
	@mkdir -p $(PNR_DIR)/$*/gls
	@echo "pnr: building the testbench on the $* netlist"
	$(PNR_GLS_VERILATE) -Mdir $(PNR_DIR)/$*/gls/obj -o lhj_tb $(PNR_CELL_MODELS) $(SYNTH_MODELS) \
	  $(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v $(PNR_GLS_SOURCES_$*) > $(PNR_DIR)/$*/gls/build.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/$*/gls/build.log >&2; exit 1; }
	$(PYTHON) $(TEST_RUNNER) --binary $(PNR_DIR)/$*/gls/obj/lhj_tb --list $(PNR_TEST_LIST_$*) \
	  --filter '^$(PNR_TEST_$*)$$' --timeout 3600 --log-dir $(PNR_DIR)/$*/gls/logs --jobs $(JOBS) 2>&1 \
	  | tee $(PNR_DIR)/$*/gls/tests.log

# Start the netlist from unknown values and check the control outputs through reset
$(addprefix pnr-reset-,$(PNR_BUILDS)): pnr-reset-%:
	@mkdir -p $(PNR_DIR)/$*/reset
	@echo "pnr: reset check of the $* netlist"
	$(PNR_RESET_SIM) $(PNR_RESET_PACKAGES_$*) $(PNR_CELL_MODELS) $(SYNTH_MODELS) \
	  $(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v pnr/lhj_reset_tb.sv 2>&1 | tee $(PNR_DIR)/$*/reset/reset.log
	@echo "pnr: the same check with the reset left unknown must fail"
	@if $(PNR_RESET_SIM) $(PNR_RESET_PACKAGES_$*) $(PNR_CELL_MODELS) $(SYNTH_MODELS) \
	  $(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v pnr/lhj_reset_tb.sv +skip_reset > $(PNR_DIR)/$*/reset/withheld.log 2>&1; then \
	  echo "pnr: the reset check passed with the reset unknown, so it cannot fail" >&2; exit 1; fi
	@grep -c 'is unknown' $(PNR_DIR)/$*/reset/withheld.log | sed 's/^/pnr: unknown outputs seen with the reset unknown: /'

# Apply each one-line fault of the mutant table to a copy and run its tests
# Engine rows run only for the units listed here, which join once their own
# unit tests pass (bp_table goes with bp_build). MUTANT_FILTER passes a row
# filter of run.py, such as --ids M03,M10 or --block engine.
BP_MUTANT_UNITS ?= bp_rd,bp_build,bp_table,bp_probe,bp_emit,bp_wr,bp_ctrl
MUTANT_FILTER ?=

mutants:
	$(PYTHON) dv/mutants/run.py --binary-target $(SIM_BINARY) --fill-binary-target $(FILL_BINARY) \
	  --paged-binary-target $(SIM_PAGED_BINARY) --engine-units '$(BP_MUTANT_UNITS)' --engine-jobs $(JOBS) \
	  $(MUTANT_FILTER)

format:
	verible-verilog-format --inplace $(sort $(shell find rtl -name '*.sv'))

check-tools:
	@for tool in verilator slang $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed (it does not come from Debian's packages)" >&2; exit 1; }; \
	done
	@echo "check-tools: verilator slang $(TOOL_COMMANDS) found"

clean:
	rm -rf build
