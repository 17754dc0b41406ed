// Top-level harness

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "dut.h"
#include "hbm_model.h"
#include "lhj_model.h"
#include "lhj_stim.h"
#include "ports.h"
#include "protocol_checker.h"
#include "tb_common.h"

class VerilatedContext;

namespace tb {

struct Completion {
  uint16_t tag;
  uint8_t status;
  uint32_t count;
};

class Harness {
 public:
  Harness(int argc, char** argv, const std::string& test, uint64_t seed);
  ~Harness();

  const std::string test;
  const uint64_t seed;
  lhj::Rng rng;
  lhj::SparseMemory memory;
  HbmModel hbm;
  ProtocolChecker checker;
  LiteDrive lite;
  bool lite_random = true;
  // Set CONTROL.ENABLE ahead of the first submit after each reset
  bool auto_enable = true;

  // Number given by a plusarg +name+N, or fallback when absent
  uint64_t plusarg(const std::string& name, uint64_t fallback) const;

  // Test hook called every cycle with the sample, after the checker and the fabric model
  std::function<void(const PortSample&, uint64_t)> monitor;

  // Clock and reset
  void step(unsigned cycles = 1);
  void reset(unsigned cycles = 8);
  uint64_t cycle() const { return cycle_; }
  const PortSample& sample() const { return sample_; }

  // Watchdog
  void set_deadline(uint64_t cycle, const std::string& what);
  void clear_deadline() { deadline_ = 0; }

  // Register access
  void write_reg(uint32_t addr, uint32_t data, uint8_t strb = 0xF, bool immediate = false);
  uint32_t read_reg(uint32_t addr);
  void submit(const lhj::Job& job);
  void submit(const std::array<uint32_t, 16>& words);
  unsigned completions_waiting();
  Completion pop_completion();

  [[noreturn]] void fail(const std::string& what) const;

 private:

  std::vector<std::string> plusargs_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Dut> top_;
  PortSample sample_{};
  bool rst_n_ = false;
  uint64_t cycle_ = 0;
  uint64_t deadline_ = 0;
  bool enabled_ = false;
  std::string deadline_what_;
};

// Read a register and compare it under a mask
void expect_reg(Harness& h, uint32_t addr, uint32_t mask, uint32_t want, const std::string& name);

// Present AW and W together, wait for the response, and return the cycle of the later handshake
uint64_t timed_write(Harness& h, uint32_t addr, uint32_t data);

// Cycles from presenting a register write on an idle port to its last handshake
unsigned write_lag(Harness& h);

// Read a little-endian 32-bit word of the memory model
inline uint32_t read_word(const Harness& h, uint64_t addr) {
  uint32_t value = 0;
  for (unsigned b = 0; b < 4; ++b) value |= uint32_t(h.memory.read(addr + b)) << (8 * b);
  return value;
}

}  // namespace tb
