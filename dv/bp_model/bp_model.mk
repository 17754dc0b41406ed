# Build-and-probe reference model tools

BP_MODEL_BUILD_DIR ?= build/bp_model
BP_MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror -Idv/model
BP_MODEL_SOURCES := dv/bp_model/lhj_bp_model.cpp
BP_MODEL_HEADERS := $(wildcard dv/bp_model/*.h) dv/model/lhj_selftest.h dv/model/lhj_dump.h

.PHONY: bp-model
bp-model: $(BP_MODEL_BUILD_DIR)/lhj_bp_model_selftest $(BP_MODEL_BUILD_DIR)/lhj_bp_model_dump

$(BP_MODEL_BUILD_DIR)/lhj_bp_model_selftest: dv/bp_model/lhj_bp_model_selftest.cpp $(BP_MODEL_SOURCES) $(BP_MODEL_HEADERS)
	mkdir -p $(BP_MODEL_BUILD_DIR)
	$(CXX) $(BP_MODEL_CXXFLAGS) -o $@ $< $(BP_MODEL_SOURCES)

$(BP_MODEL_BUILD_DIR)/lhj_bp_model_dump: dv/bp_model/lhj_bp_model_dump.cpp $(BP_MODEL_SOURCES) $(BP_MODEL_HEADERS)
	mkdir -p $(BP_MODEL_BUILD_DIR)
	$(CXX) $(BP_MODEL_CXXFLAGS) -o $@ $< $(BP_MODEL_SOURCES)
