// Engine control unit tests

#pragma once

#include <vector>

#include "ctrl_bench.h"

namespace bp_ctrl_tb {

struct TestCase {
  const char* name;
  void (*body)(CtrlBench& bench, Random& random);
};

const std::vector<TestCase>& test_cases();

}  // namespace bp_ctrl_tb
