// Model self-test runner

#ifndef LHJ_SELFTEST_H
#define LHJ_SELFTEST_H

#include <cstdio>
#include <functional>
#include <string>
#include <utility>
#include <vector>

namespace lhj_selftest {

// Failed checks of one case
struct Context {
  std::vector<std::string> failures;
  void check(bool condition, const std::string& what) {
    if (!condition) failures.push_back(what);
  }
};

using Case = std::pair<const char*, std::function<void(Context&)>>;

// Run every case, print its outcome and the summary line, and give the exit code
inline int run(const std::vector<Case>& cases) {
  unsigned passed = 0, failed = 0;
  for (const auto& test : cases) {
    Context context;
    test.second(context);
    if (context.failures.empty()) {
      ++passed;
      std::printf("pass %s\n", test.first);
    } else {
      ++failed;
      std::printf("FAIL %s\n", test.first);
      for (const std::string& what : context.failures) std::printf("  failed check: %s\n", what.c_str());
    }
    std::fflush(stdout);
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

}  // namespace lhj_selftest

#endif
