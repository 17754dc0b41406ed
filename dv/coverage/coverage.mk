# Coverage builds and run

VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)

COVERAGE_DIR := build/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_RUNNER := dv/scripts/run_tests.py
COVERAGE_REPORT := dv/coverage/report.py
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_BP_EXCLUSIONS := dv/coverage/bp_exclusions.txt
COVERAGE_BP_KNOWN_MISSES := dv/coverage/bp_known_misses.txt
COVERAGE_MAKEFILES := dv/coverage/coverage.mk dv/dv.mk dv/fill_tb/fill.mk dv/meta_tb/meta.mk

# Partitioner benches, each with its binary and test list
COVERAGE_BINARY_top := $(COVERAGE_DIR)/top/lhj_tb
COVERAGE_LIST_top := dv/tests/tests.txt
COVERAGE_BINARY_paged := $(COVERAGE_DIR)/paged/lhj_tb
COVERAGE_LIST_paged := dv/tests/paged_tests.txt
COVERAGE_BINARY_fill := $(COVERAGE_DIR)/fill/lhj_fill_tb
COVERAGE_LIST_fill := dv/tests/fill_tests.txt
COVERAGE_BINARY_meta := $(COVERAGE_DIR)/meta/lhj_meta_tb
COVERAGE_LIST_meta := dv/tests/meta_tests.txt
COVERAGE_BENCHES := top paged fill meta

# Engine benches
# A unit bench of BP_UNIT_BENCHES (rd gives bp_rd) joins with its build folder
# variable BP_RD_TB_BUILD_DIR, its binary lhj_bp_rd_tb and its list
# dv/tests/bp_rd_tests.txt. The top-level bench has two builds, bp_top and
# bp_sweep, each with its own list.
COVERAGE_BP_BENCHES := $(addprefix bp_,$(BP_UNIT_BENCHES)) bp_top bp_sweep
$(foreach unit,$(BP_UNIT_BENCHES), \
  $(eval COVERAGE_BINARY_bp_$(unit) := $(COVERAGE_DIR)/bp_$(unit)/lhj_bp_$(unit)_tb) \
  $(eval COVERAGE_LIST_bp_$(unit) := dv/tests/bp_$(unit)_tests.txt) \
  $(eval COVERAGE_FOLDER_bp_$(unit) := BP_$(shell echo $(unit) | tr a-z A-Z)_TB_BUILD_DIR))
COVERAGE_BINARY_bp_top := $(COVERAGE_DIR)/bp_top/lhj_bp_tb
COVERAGE_LIST_bp_top := dv/tests/bp_tests.txt
COVERAGE_FOLDER_bp_top := BP_TB_BUILD_DIR
COVERAGE_BINARY_bp_sweep := $(COVERAGE_DIR)/bp_sweep/lhj_bp_tb
COVERAGE_LIST_bp_sweep := dv/tests/bp_sweep_tests.txt
COVERAGE_FOLDER_bp_sweep := BP_TB_SWEEP_BUILD_DIR

COVERAGE_BINARIES := $(foreach bench,$(COVERAGE_BENCHES) $(COVERAGE_BP_BENCHES),$(COVERAGE_BINARY_$(bench)))
COVERAGE_STAMPS := $(foreach bench,$(COVERAGE_BENCHES) $(COVERAGE_BP_BENCHES),$(COVERAGE_DIR)/runs/$(bench).pass)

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

# Build an engine bench by its own rule in a second make, which checks the
# binary against its sources. That make is told not to define these rules
# again, because the moved build folder makes its own rule name the same file.
.PHONY: coverage-force
ifndef COVERAGE_INNER
define COVERAGE_BP_BUILD_RULE
$(COVERAGE_BINARY_$(1)): coverage-force
	@$$(MAKE) COVERAGE_INNER=1 $(COVERAGE_FOLDER_$(1))=$(COVERAGE_DIR)/$(1) \
	  VERILATOR='$(VERILATOR) $(COVERAGE_FLAGS)' $$@
endef
$(foreach bench,$(COVERAGE_BP_BENCHES),$(eval $(call COVERAGE_BP_BUILD_RULE,$(bench))))
endif

# Run one list on its coverage binary, without the entries marked rate
# A test writes its coverage file only when it passes. The stamp is written
# only when the whole list passes, and is newer than the binary and the list,
# so a later make coverage reuses a run that make test made and reruns a list
# that failed. The runner takes extra job slots from make's jobserver, so lists
# started side by side keep to one job limit.
define COVERAGE_RUN_RULE
$(COVERAGE_DIR)/runs/$(1).pass: $(COVERAGE_BINARY_$(1)) $(COVERAGE_LIST_$(1)) $(COVERAGE_RUNNER)
	@rm -rf $(COVERAGE_DIR)/data/$(1) $(COVERAGE_DIR)/logs/$(1)
	@mkdir -p $(COVERAGE_DIR)/data/$(1) $(COVERAGE_DIR)/runs
	@echo "coverage: $(COVERAGE_LIST_$(1)) on $(COVERAGE_BINARY_$(1))"
	@LHJ_COVERAGE_DIR=$(COVERAGE_DIR)/data/$(1) $(PYTHON) $(COVERAGE_RUNNER) --name $(1) \
	  --binary $(COVERAGE_BINARY_$(1)) --list $(COVERAGE_LIST_$(1)) --skip-rate \
	  --log-dir $(COVERAGE_DIR)/logs/$(1) --jobs $(JOBS) 2>&1 | tee $(COVERAGE_DIR)/runs/$(1).log
	@touch $$@
endef
$(foreach bench,$(COVERAGE_BENCHES) $(COVERAGE_BP_BENCHES),$(eval $(call COVERAGE_RUN_RULE,$(bench))))

.PHONY: coverage coverage-build coverage-report coverage-report-bp

# Build the benches a few at a time, each with a few compile jobs
COVERAGE_BUILD_JOBS ?= 4
COVERAGE_BUILD_THREADS ?= 2

coverage-build:
	@$(MAKE) -j $(COVERAGE_BUILD_JOBS) JOBS=$(COVERAGE_BUILD_THREADS) $(COVERAGE_BINARIES) \
	  || { echo "coverage: build failed" >&2; exit 1; }

# Build every bench, run every list side by side, then report both blocks
# even if a test failed
coverage:
	@$(MAKE) coverage-build
	@status=0; \
	$(MAKE) -k -j $(JOBS) $(COVERAGE_STAMPS) || status=1; \
	$(MAKE) coverage-report || status=1; \
	$(MAKE) coverage-report-bp || status=1; \
	exit $$status

# Merge the data and print the figures of each block
coverage-report:
	@$(PYTHON) $(COVERAGE_REPORT) --filelist $(FILELIST) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --output $(COVERAGE_DIR) $(foreach bench,$(COVERAGE_BENCHES),--data $(COVERAGE_DIR)/data/$(bench)) \
	  2>&1 | tee $(COVERAGE_DIR)/report.txt

coverage-report-bp:
	@mkdir -p $(COVERAGE_DIR)/bp
	@$(PYTHON) $(COVERAGE_REPORT) --filelist $(BP_FILELIST) --exclusions $(COVERAGE_BP_EXCLUSIONS) \
	  --known-misses $(COVERAGE_BP_KNOWN_MISSES) --output $(COVERAGE_DIR)/bp \
	  $(foreach bench,$(COVERAGE_BP_BENCHES),--data $(COVERAGE_DIR)/data/$(bench)) \
	  2>&1 | tee $(COVERAGE_DIR)/bp/report.txt
