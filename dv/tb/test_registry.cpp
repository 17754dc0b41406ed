// Test registry

#include "tests.h"

namespace tb {

namespace {

std::vector<TestEntry>& added_tests() {
  static std::vector<TestEntry> list;
  return list;
}

}  // namespace

RegisterTests::RegisterTests(std::initializer_list<TestEntry> entries) {
  added_tests().insert(added_tests().end(), entries.begin(), entries.end());
}

const std::vector<TestEntry>& tests() { return added_tests(); }

}  // namespace tb
