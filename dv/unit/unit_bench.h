// Unit testbench helpers

#pragma once

#include <cstdint>
#include <random>
#include <stdexcept>

namespace unit_tb {

class TestFailure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t limit) { return limit ? engine_() % limit : 0; }
  uint64_t range(uint64_t low, uint64_t high) { return low + below(high - low + 1); }
  bool chance(double probability) { return probability > 0.0 && unit() < probability; }
  double unit() { return (engine_() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  std::mt19937_64 engine_;
};

}  // namespace unit_tb
