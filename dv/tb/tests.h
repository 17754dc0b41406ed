// Top-level test list

#pragma once

#include <initializer_list>
#include <vector>

#include "harness.h"

namespace tb {

struct TestEntry {
  const char* name;
  const char* summary;
  void (*run)(Harness& harness);
};

const std::vector<TestEntry>& tests();

// Tests kept in other files join the list through a static instance of this
struct RegisterTests {
  explicit RegisterTests(std::initializer_list<TestEntry> entries);
};

}  // namespace tb
