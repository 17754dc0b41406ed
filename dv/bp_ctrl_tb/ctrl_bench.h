// Engine control unit bench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "unit_bench.h"

class VerilatedContext;
class Vlhj_bp_ctrl;

namespace bp_ctrl_tb {

using unit_tb::Random;
using unit_tb::TestFailure;

// The bench is built with this many table numbers, so that tests reach the wrap
constexpr unsigned kTableNumbers = 3;

// Encodings of bp_phase_e
enum Phase : unsigned {
  kSweep = 0,
  kIdle = 1,
  kFetch = 2,
  kValidate = 3,
  kBuild = 4,
  kProbe = 5,
  kSettle = 6,
  kFinish = 7,
  kAbort = 8,
  kPost = 9,
};

const char* phase_name(unsigned phase);

// Read command of one phase, as bp_read_t carries it
struct ReadCommand {
  uint64_t addr = 0;
  uint32_t tuples = 0;
  unsigned size = 0;
  bool chain = false;
  bool resume = false;
  bool build = false;
  bool operator==(const ReadCommand& other) const;
  std::string text() const;
};

// Round settings, as bp_round_t carries them
struct RoundSettings {
  uint32_t round = 0;
  uint32_t table_number = 0;
  uint64_t defer_addr = 0;
  bool last_round = false;
  bool operator==(const RoundSettings& other) const;
  std::string text() const;
};

// Something the bench saw at the unit's outputs
enum EventKind : unsigned {
  kPhaseEnter,  // phase_o changed, start pulse or not
  kSweepStart,
  kClose,
  kAbortRise,
};

struct Descriptor;

struct Event {
  EventKind kind = kPhaseEnter;
  uint64_t cycle = 0;
  unsigned phase = kIdle;
  bool start = false;
  ReadCommand read;
  RoundSettings round;
  unsigned stream = 0;
  std::shared_ptr<Descriptor> job;  // job_o at the start of a build phase
};

// How the other units answer, and what the probe phases report
struct Script {
  unsigned sweep_cycles = 24;
  unsigned build_cycles = 12;
  unsigned probe_cycles = 12;
  unsigned close_cycles = 3;
  unsigned drain_cycles = 4;
  unsigned abort_idle_cycles = 6;
  std::vector<uint32_t> deferred;  // deferred count of each round, zero past the end
  std::vector<uint64_t> results;   // results found in each round's probe
};

// Error inputs
enum ErrorKind : unsigned { kReadError, kChainError, kWriteError };

// Descriptor fields, packed into words by words()
struct Descriptor {
  uint64_t build_addr = 0x10000;
  uint64_t probe_addr = 0x200000;
  uint32_t build_count = 100;
  uint32_t probe_count = 100;
  unsigned build_size = 0;
  unsigned probe_size = 0;
  bool key_64 = false;
  bool hash_mode = false;
  bool build_chain = false;
  bool probe_chain = false;
  unsigned bits = 10;
  unsigned shift = 0;
  uint64_t hash_const = 0x9E3779B97F4A7C15ull;
  uint64_t out_addr = 0x1000000;
  uint64_t capacity = 1ull << 20;
  uint64_t ovf_addr = 0x4000000;
  uint64_t ovf_length = 1ull << 24;
  uint16_t tag = 1;
  bool irq = false;
  std::array<uint32_t, 16> words() const;
  std::string differences(const Descriptor& other) const;
};

// A completion record as the registers show it
struct Completion {
  uint16_t tag = 0;
  unsigned status = 0;
  uint32_t rounds = 0;
  uint64_t count = 0;
  std::string text() const;
};

class CtrlBench {
 public:
  CtrlBench(VerilatedContext* context, uint64_t seed);
  ~CtrlBench();

  void reset();
  void idle_cycles(unsigned count);
  void tick();
  uint64_t cycle() const { return cycle_; }
  Random& random() { return random_; }

  // AXI4-Lite accesses; write returns the cycle of its handshake
  uint64_t write(uint32_t addr, uint32_t data, unsigned strb = 0xF);
  uint32_t read(uint32_t addr);

  // Present a write so that its handshake falls exactly in the given cycle
  uint64_t write_at(uint64_t cycle, uint32_t addr, uint32_t data);

  // Jobs
  uint64_t submit(const Descriptor& descriptor);
  Completion pop_completion();
  unsigned cpl_count() { return read(0x024) & 0x7F; }
  unsigned ring_count() { return read(0x020) & 0x7F; }
  void enable(bool on);
  bool wait_phase(unsigned phase, uint64_t limit = 20000);
  void wait_cpl_count(unsigned count, uint64_t limit = 200000);
  void wait_idle(uint64_t limit = 200000);

  // Inputs driven from a cycle on
  void pulse_error(ErrorKind kind, uint64_t cycle);
  void hold_done(bool hold) { hold_done_ = hold; }

  // Observation
  Script script;
  std::vector<Event> events;
  std::function<void(const Event&)> on_event;
  unsigned phase() const;
  bool abort_out() const;
  bool irq() const;
  uint64_t post_cycles() const { return posts_; }

 private:
  struct Pending {
    uint64_t cycle;
    unsigned what;
  };
  enum PendingKind : unsigned {
    kSweepDone,
    kBuildDone,
    kProbeDone,
    kCloseDone,
    kWriteIdle,
    kUnitsIdle,
    kRead,
    kChain,
    kWriteErr,
  };

  void drive_units();
  void observe();
  void schedule(uint64_t cycle, unsigned what);
  ReadCommand read_command() const;
  RoundSettings round_settings() const;
  Descriptor job_fields() const;

  std::unique_ptr<Vlhj_bp_ctrl> top_;
  Random random_;
  uint64_t cycle_ = 0;
  std::vector<Pending> pending_;
  unsigned last_phase_ = kSweep;
  bool last_abort_ = false;
  bool hold_done_ = false;
  bool wr_idle_ = true;
  bool closing_ = false;
  bool units_idle_ = true;
  uint32_t probe_round_ = 0;
  uint64_t result_count_ = 0;
  uint32_t deferred_count_ = 0;
  uint64_t posts_ = 0;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool b_fire_ = false;
  bool ar_fire_ = false;
  bool r_fire_ = false;
  uint32_t rdata_ = 0;
};

}  // namespace bp_ctrl_tb
