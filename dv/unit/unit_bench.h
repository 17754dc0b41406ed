// Unit testbench helpers

#pragma once

#include <cstdint>
#include <random>
#include <stdexcept>
#include <string>
#include <utility>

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

// Cycle budget of one wait
// A wait that ends only on a sign of progress can spin for ever on a design
// that keeps moving without finishing, so every wait also has a budget set by
// its work.
class Watchdog {
 public:
  Watchdog(std::string what, uint64_t start, uint64_t budget)
      : what_(std::move(what)), start_(start), budget_(budget) {}

  bool expired(uint64_t now) const { return now - start_ > budget_; }
  uint64_t budget() const { return budget_; }
  void set_budget(uint64_t budget) { budget_ = budget; }

  std::string message(uint64_t now) const {
    return "watchdog: " + what_ + " not done within " + std::to_string(budget_) + " cycles (started at cycle " +
           std::to_string(start_) + ", now cycle " + std::to_string(now) + ")";
  }

 private:
  std::string what_;
  uint64_t start_;
  uint64_t budget_;
};

}  // namespace unit_tb
