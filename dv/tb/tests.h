// Top-level test list

#pragma once

#include <vector>

#include "harness.h"

namespace tb {

struct TestEntry {
  const char* name;
  const char* summary;
  void (*run)(Harness& harness);
};

const std::vector<TestEntry>& tests();

}  // namespace tb
