# System join of the partitioner and the engine

SYSTEM_BINARIES = $(TB_BUILD_DIR)/lhj_tb $(TB_PAGED_BUILD_DIR)/lhj_tb $(BP_TB_BUILD_DIR)/lhj_bp_tb
SYSTEM_LOG := build/test/system.log

.PHONY: test-system

# Partition two tables in each build, join every partition pair and compare with NumPy
test-system:
	@mkdir -p build/test
	@$(MAKE) -j 3 JOBS=2 $(SYSTEM_BINARIES) || { echo "0 passed, 1 failed" | tee $(SYSTEM_LOG); exit 1; }
	@echo "test: system join on $(SYSTEM_BINARIES)"
	@$(PYTHON) dv/system/system_join.py --contiguous-binary $(TB_BUILD_DIR)/lhj_tb \
	  --paged-binary $(TB_PAGED_BUILD_DIR)/lhj_tb --engine-binary $(BP_TB_BUILD_DIR)/lhj_bp_tb \
	  --work-dir build/system --jobs $(JOBS) 2>&1 | tee $(SYSTEM_LOG)
