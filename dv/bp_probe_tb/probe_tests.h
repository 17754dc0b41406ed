// Probe unit tests

#pragma once

#include <vector>

#include "probe_bench.h"

namespace bp_probe_tb {

struct TestCase {
  const char* name;
  void (*body)(ProbeBench& bench, Random& random);
};

const std::vector<TestCase>& test_cases();

}  // namespace bp_probe_tb
