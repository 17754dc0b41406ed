// Engine testbench helpers

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "bp_checker.h"
#include "bp_stim.h"
#include "harness.h"
#include "lhj_bp_model.h"

namespace bp {

// Register offsets
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegVersion = 0x004;
constexpr uint32_t kRegBuildInfo = 0x008;
constexpr uint32_t kRegControl = 0x00C;
constexpr uint32_t kRegStatus = 0x010;
constexpr uint32_t kRegEvents = 0x014;
constexpr uint32_t kRegIrqEnable = 0x018;
constexpr uint32_t kRegRingCount = 0x020;
constexpr uint32_t kRegCplCount = 0x024;
constexpr uint32_t kRegDesc0 = 0x040;
constexpr uint32_t kRegSubmit = 0x080;
constexpr uint32_t kRegCplHeadLo = 0x090;
constexpr uint32_t kRegCplHeadRounds = 0x094;
constexpr uint32_t kRegCplPop = 0x098;
constexpr uint32_t kRegCplCountLo = 0x0A0;
constexpr uint32_t kRegCplCountHi = 0x0A4;

constexpr uint32_t kIdValue = 0x4C484A42;
constexpr uint32_t kVersionValue = 0x00010000;
constexpr uint32_t kControlEnable = 1u << 0;
constexpr uint32_t kControlAbort = 1u << 1;
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusSweeping = 1u << 1;
constexpr uint32_t kEventCompletion = 1u << 0;
constexpr uint32_t kEventError = 1u << 1;
constexpr uint32_t kEventDropped = 1u << 2;

// Cycles that the head table sweep after a reset may take
constexpr unsigned kSweepLimit = 4000;

// Output capacity of a plan
enum class Output { Ample, Exact, Partial, Zero };

struct Plan {
  lhj_bp::Job job;
  Side build, probe;
  Output output = Output::Ample;
  // Partial: whole records that fit, before the fraction of one more
  uint64_t partial_records = 0;
  // Overflow area of 2 * region whenever N > C
  bool overflow = true;
  uint64_t guard_bytes = 256;
  // Expect this status instead of the model's, for jobs that end on an injected error
  int forced_status = -1;
  // Rounds that such a job may report, from 1 to the model's when left negative
  int rounds_low = -1, rounds_high = -1;
  std::vector<GuardBand> guards;
  // Called once after the submit, before the wait for the completion
  std::function<void(tb::Harness&, JobChecker&)> after_submit;
};

// A job with the given tuple codes and sides of the given keys
Plan make_plan(tb::Harness& h, uint32_t build_count, uint32_t probe_count, unsigned build_code,
               unsigned probe_code, bool key64);

// Pairs that the join of two sides gives, counted independently of the model
uint64_t join_count(const std::vector<Bytes>& build, const std::vector<Bytes>& probe, bool key64);

// Place the sides, output, overflow and guards in memory
void place(tb::Harness& h, Plan& plan);

// Take the job's source fields from sides already in memory
void set_sources(Plan& plan);

// Place the output range and the overflow area from arena, each with a guard band after it
void place_areas(tb::Harness& h, Plan& plan, Arena& arena);
void add_guard(tb::Harness& h, Plan& plan, uint64_t addr);

// Descriptor words, and completion records read through the registers
void submit(tb::Harness& h, const lhj_bp::Job& job);
void submit_words(tb::Harness& h, const std::array<uint32_t, 16>& words);
// A descriptor that fails validation on its bucket bits, so it touches no memory
std::array<uint32_t, 16> invalid_descriptor(uint16_t tag, bool irq);
unsigned completions_waiting(tb::Harness& h);
Completion pop_completion(tb::Harness& h);
Completion wait_completion(tb::Harness& h, uint64_t timeout, const std::string& what);

// Enable the engine and wait for the sweep after reset to end
void start_engine(tb::Harness& h);

// Checker rules of the engine's ports
void apply_rules(tb::Harness& h);

// Fabric settings
void fixed_fabric(tb::Harness& h);
void busy_fabric(tb::Harness& h);

struct RunResult {
  Completion completion;
  lhj_bp::Outcome expected;
  uint64_t build_cycles = 0;
  uint64_t probe_cycles = 0;
  uint64_t submit_cycle = 0;
  uint64_t end_cycle = 0;
};

// Run one placed job and check it against the model
RunResult run_plan(tb::Harness& h, Plan& plan);

// Cycles a job may take before the watchdog fires
uint64_t job_budget(const Plan& plan, uint64_t count);

}  // namespace bp
