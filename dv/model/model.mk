# Reference model tools

MODEL_BUILD_DIR ?= build/model
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror
MODEL_SOURCES := dv/model/lhj_model.cpp dv/model/lhj_stim.cpp
MODEL_HEADERS := $(wildcard dv/model/*.h)

$(MODEL_BUILD_DIR)/lhj_model_selftest: dv/model/lhj_model_selftest.cpp $(MODEL_SOURCES) $(MODEL_HEADERS)
	mkdir -p $(MODEL_BUILD_DIR)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $< $(MODEL_SOURCES)

$(MODEL_BUILD_DIR)/lhj_model_dump: dv/model/lhj_model_dump.cpp $(MODEL_SOURCES) $(MODEL_HEADERS)
	mkdir -p $(MODEL_BUILD_DIR)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $< $(MODEL_SOURCES)
