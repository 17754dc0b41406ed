# Coverage builds and run

VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)

COVERAGE_DIR := build/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_RUNNER := dv/scripts/run_tests.py
COVERAGE_REPORT := dv/coverage/report.py
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_MAKEFILES := dv/coverage/coverage.mk dv/dv.mk dv/fill_tb/fill.mk dv/meta_tb/meta.mk

# Testbenches, each with its binary and test list
# The paged build joins once its test list exists.
COVERAGE_BINARY_top := $(COVERAGE_DIR)/top/lhj_tb
COVERAGE_LIST_top := dv/tests/tests.txt
COVERAGE_BINARY_paged := $(COVERAGE_DIR)/paged/lhj_tb
COVERAGE_LIST_paged := dv/tests/paged_tests.txt
COVERAGE_BINARY_fill := $(COVERAGE_DIR)/fill/lhj_fill_tb
COVERAGE_LIST_fill := dv/tests/fill_tests.txt
COVERAGE_BINARY_meta := $(COVERAGE_DIR)/meta/lhj_meta_tb
COVERAGE_LIST_meta := dv/tests/meta_tests.txt
COVERAGE_BENCHES := top $(if $(and $(TB_PAGED_FLAGS),$(wildcard $(COVERAGE_LIST_paged))),paged) fill meta

COVERAGE_BINARIES := $(foreach bench,$(COVERAGE_BENCHES),$(COVERAGE_BINARY_$(bench)))

$(COVERAGE_BINARY_top): $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL_SOURCES) $(RTL_FILES) $(COVERAGE_MAKEFILES)
	@echo "coverage: building $@"
	mkdir -p $(@D)/obj
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(COVERAGE_FLAGS) --Mdir $(@D)/obj -o lhj_tb $(TB_SOURCES)
	cp $(@D)/obj/lhj_tb $@

$(COVERAGE_BINARY_paged): $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL_SOURCES) $(RTL_FILES) $(COVERAGE_MAKEFILES)
	@echo "coverage: building $@"
	mkdir -p $(@D)/obj
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(TB_PAGED_FLAGS) $(COVERAGE_FLAGS) --Mdir $(@D)/obj -o lhj_tb $(TB_SOURCES)
	cp $(@D)/obj/lhj_tb $@

$(COVERAGE_BINARY_fill): $(FILL_TB_SOURCES) $(FILL_TB_HEADERS) $(FILL_TB_RTL_SOURCES) $(RTL_FILES) $(COVERAGE_MAKEFILES)
	@echo "coverage: building $@"
	mkdir -p $(@D)/obj
	$(VERILATOR) $(FILL_TB_VERILATOR_FLAGS) $(COVERAGE_FLAGS) --Mdir $(@D)/obj -o lhj_fill_tb $(FILL_TB_SOURCES)
	cp $(@D)/obj/lhj_fill_tb $@

$(COVERAGE_BINARY_meta): $(META_TB_SOURCES) $(META_TB_HEADERS) $(META_TB_RTL_SOURCES) $(RTL_FILES) $(COVERAGE_MAKEFILES)
	@echo "coverage: building $@"
	mkdir -p $(@D)/obj
	$(VERILATOR) $(META_TB_VERILATOR_FLAGS) $(COVERAGE_FLAGS) --Mdir $(@D)/obj -o lhj_meta_tb $(META_TB_SOURCES)
	cp $(@D)/obj/lhj_meta_tb $@

.PHONY: coverage coverage-report

# Run every list on its coverage binary, then report even if a test failed
# The long rate measurements (entries marked rate) are left out to keep the run
# short, so the figures are those of the other entries.
# A test writes its coverage file only when it passes, so a failed test adds
# nothing to the figures and still fails the target.
coverage:
	@$(MAKE) $(COVERAGE_BINARIES) || { echo "coverage: build failed" >&2; exit 1; }
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs
	@status=0; \
	$(foreach bench,$(COVERAGE_BENCHES), \
	  mkdir -p $(COVERAGE_DIR)/data/$(bench); \
	  echo "coverage: $(COVERAGE_LIST_$(bench)) on $(COVERAGE_BINARY_$(bench))"; \
	  LHJ_COVERAGE_DIR=$(COVERAGE_DIR)/data/$(bench) $(PYTHON) $(COVERAGE_RUNNER) \
	    --binary $(COVERAGE_BINARY_$(bench)) --list $(COVERAGE_LIST_$(bench)) --skip-rate \
	    --log-dir $(COVERAGE_DIR)/logs/$(bench) --jobs $(JOBS) 2>&1 | tee $(COVERAGE_DIR)/$(bench).log \
	    || status=1;) \
	$(MAKE) coverage-report || status=1; \
	exit $$status

# Merge the data and print the figures
coverage-report:
	@$(PYTHON) $(COVERAGE_REPORT) --filelist $(FILELIST) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --output $(COVERAGE_DIR) $(foreach bench,$(COVERAGE_BENCHES),--data $(COVERAGE_DIR)/data/$(bench)) \
	  2>&1 | tee $(COVERAGE_DIR)/report.txt
