// Metadata unit tests

#pragma once

#include <vector>

#include "meta_bench.h"

namespace meta_tb {

struct TestCase {
  const char* name;
  void (*body)(MetaBench& bench, Random& random);
};

const std::vector<TestCase>& test_cases();

}  // namespace meta_tb
