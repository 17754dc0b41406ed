// Build and table unit tests

#pragma once

#include <vector>

#include "bp_build_bench.h"

namespace bp_build_tb {

struct TestCase {
  const char* name;
  void (*body)(BuildBench& bench, Random& random);
};

const std::vector<TestCase>& test_cases();

}  // namespace bp_build_tb
