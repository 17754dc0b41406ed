// Fill unit tests

#pragma once

#include <string>
#include <vector>

#include "fill_bench.h"

namespace fill_tb {

struct TestCase {
  const char* name;
  void (*body)(FillBench& bench, Random& random);
};

const std::vector<TestCase>& test_cases();

}  // namespace fill_tb
