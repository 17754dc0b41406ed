// Engine write manager tests

#pragma once

#include <vector>

#include "bp_wr_bench.h"

namespace bp_wr_tb {

struct TestCase {
  const char* name;
  void (*body)(WrBench& bench, Random& random);
};

const std::vector<TestCase>& test_cases();

}  // namespace bp_wr_tb
