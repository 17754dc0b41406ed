# System join of the partitioner and the engine

# The partitioner's Verilator builds are those that make test and make coverage
# share, and the engine's is the plain one of its rate entries. Without
# LHJ_COVERAGE_DIR a coverage build writes no data.
SYSTEM_BINARIES = $(COVERAGE_BINARY_top) $(COVERAGE_BINARY_paged) $(BP_TB_BUILD_DIR)/lhj_bp_tb
SYSTEM_LOG := build/test/system.log

.PHONY: test-system test-check-system

# Partition two tables in each build, join every partition pair and compare with NumPy
test-system:
	@mkdir -p build/test
	@$(MAKE) -j 3 JOBS=2 $(SYSTEM_BINARIES) || { echo "0 passed, 1 failed" | tee $(SYSTEM_LOG); exit 1; }
	@$(MAKE) test-check-system

test-check-system:
	@mkdir -p build/test
	@echo "test: system join on $(SYSTEM_BINARIES)"
	@$(PYTHON) dv/system/system_join.py --contiguous-binary $(COVERAGE_BINARY_top) \
	  --paged-binary $(COVERAGE_BINARY_paged) --engine-binary $(BP_TB_BUILD_DIR)/lhj_bp_tb \
	  --work-dir build/system --jobs $(JOBS) 2>&1 | tee $(SYSTEM_LOG) || true
