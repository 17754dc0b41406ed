// Emit unit tests

#pragma once

#include <vector>

#include "bp_emit_bench.h"

namespace bp_emit_tb {

struct TestCase {
  const char* name;
  void (*body)(EmitBench& bench, Random& random);
};

const std::vector<TestCase>& test_cases();

}  // namespace bp_emit_tb
