// Register writes on chosen cycles

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bp_bench.h"

namespace bp {

struct TimedWrite {
  uint32_t addr = 0;
  uint32_t data = 0;
  uint64_t present = 0;
  uint64_t handshake = 0;
  bool aw_done = false;
  bool w_done = false;
  bool b_done = false;
};

struct TimedRead {
  uint32_t addr = 0;
  uint64_t present = 0;
  uint64_t handshake = 0;
  uint32_t data = 0;
  bool ar_done = false;
  bool r_done = false;
};

// Presents queued AXI4-Lite writes with AW and W together from their planned
// cycle, and queued reads on AR from theirs, keeps BREADY and RREADY high, and
// records the handshake of each. The test steps the clock through step(), so it
// must not call write_reg or read_reg while writes or reads are queued.
class WriteTimer {
 public:
  explicit WriteTimer(tb::Harness& h) : h_(h) {}

  size_t plan(uint32_t addr, uint32_t data, uint64_t present);
  size_t plan_read(uint32_t addr, uint64_t present);
  void step();
  void step_until(uint64_t cycle);
  // Step until every queued write has its response and every queued read its data
  void finish(unsigned limit = 200);
  bool idle() const { return current_ >= writes_.size(); }
  const TimedWrite& write(size_t index) const { return writes_.at(index); }
  const TimedRead& read(size_t index) const { return reads_.at(index); }

  // Called after every step with the sample of the cycle just run
  std::function<void(const tb::PortSample&, uint64_t)> each_cycle;

 private:
  tb::Harness& h_;
  std::vector<TimedWrite> writes_;
  std::vector<TimedRead> reads_;
  size_t current_ = 0;
  size_t current_read_ = 0;
};

// Write one register so that its handshake falls in cycle at, and fail if the port refuses it then
uint64_t write_at(tb::Harness& h, uint32_t addr, uint32_t data, uint64_t at, unsigned lag);

// Read one register so that its AR handshake falls in cycle at, and fail if the port refuses it then
uint32_t read_at(tb::Harness& h, uint32_t addr, uint64_t at, unsigned lag);

// Cycles from presenting a write on an idle port to its handshake
unsigned lite_lag(tb::Harness& h);

// Cycles from presenting a read on an idle port to its AR handshake
unsigned read_lag(tb::Harness& h);

// Reset the block, keep the engine disabled and wait for the sweep; returns the first cycle after the reset
uint64_t restart(tb::Harness& h);

// Rounds and phases of one job, told from the addresses of its reads
class PhaseWatch {
 public:
  enum class Phase { Before, Build, Probe };

  explicit PhaseWatch(const Plan& plan) : plan_(plan) {}
  void observe(const tb::PortSample& s, uint64_t cycle);

  // Beats the probe phase of a round reads, from the model's deferred lists
  uint64_t probe_beats(unsigned round, const lhj_bp::Outcome& expected) const;
  // Count the bytes the job has written to the output range and to each overflow region
  void count_writes(const tb::Harness& h);
  // Deferred-list writes without their response, by AWID
  uint32_t deferred_open = 0;
  uint64_t output_written = 0;
  uint64_t region_written[2] = {0, 0};

  Phase phase = Phase::Before;
  // Round of the current phase, from 0
  int round = -1;
  uint64_t phase_start = 0;
  uint64_t reads_in_phase = 0;
  uint64_t beats_in_phase = 0;
  uint64_t aws = 0;
  uint64_t first_ar = 0;
  bool saw_ar = false;
  uint64_t last_activity = 0;

 private:
  const Plan& plan_;
  size_t counted_ = 0;
};

}  // namespace bp
