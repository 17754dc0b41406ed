// Emit unit bench

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "unit_bench.h"

class VerilatedContext;
class Vlhj_bp_emit;

namespace bp_emit_tb {

using unit_tb::Random;
using unit_tb::TestFailure;

constexpr unsigned kPorts = 2;
constexpr unsigned kContexts = 64;
constexpr unsigned kLineBytes = 64;
constexpr unsigned kStreams = 2;
constexpr unsigned kResult = 0;
constexpr unsigned kDeferred = 1;

using Bytes = std::vector<uint8_t>;

// Token mix of the probe tuples of one round
struct Mix {
  double defer_chance = 0.2;
  unsigned match_min = 0;
  unsigned match_max = 3;
  double retire_chance = 0.3;
};

// Gaps on the token ports and backpressure on the line port
struct Traffic {
  double token_idle = 0.1;
  double alloc_idle = 0.1;
  double ready_drop = 0.2;
  double stall_chance = 0.002;
  unsigned stall_max = 200;
};

struct JobSpec {
  unsigned build_bytes = 8;
  unsigned probe_bytes = 8;
  uint64_t capacity = ~uint64_t(0);
  unsigned rounds = 2;
  unsigned probes = 400;
  Mix mix;
  Traffic traffic;
  std::string label;
};

struct JobResult {
  uint64_t matches = 0;
  uint64_t written = 0;
  uint64_t deferred = 0;
  uint64_t first_take = 0;
  uint64_t last_take = 0;
  uint64_t lines = 0;
  double records_per_cycle() const {
    return last_take > first_take ? double(matches) / double(last_take - first_take + 1) : 0.0;
  }
};

class EmitBench {
 public:
  EmitBench(VerilatedContext* context, uint64_t seed);
  ~EmitBench();

  void reset(unsigned cycles = 8);
  void idle_cycles(unsigned cycles);
  JobResult run_job(const JobSpec& spec);
  void abort_job(const JobSpec& spec, double fraction);
  void reset_job(const JobSpec& spec, double fraction);

  uint64_t cycle() const { return cycle_; }
  Random& random() { return random_; }

 private:
  struct Token {
    unsigned kind = 0;
    bool last = false;
    Bytes build;
  };

  struct Context {
    bool busy = false;
    Bytes tuple;
    std::vector<Token> tokens;
    size_t next = 0;
    bool last_taken = false;
    uint64_t last_take_cycle = 0;
    uint64_t free_cycle = 0;
  };

  // Bytes of one stream region, written at most once each
  struct Region {
    uint64_t base = 0;
    uint64_t limit = 0;
    Bytes data;
    std::vector<bool> written;
    uint64_t high = 0;
    bool seen = false;
    uint64_t last_addr = 0;
    bool close_asked = false;
    bool close_line = false;
    unsigned close_dones = 0;
  };

  void step();
  void drive();
  void sample();
  void fail(const std::string& message) const;

  void start_job(const JobSpec& spec);
  void run_round(const JobSpec& spec, unsigned round, double stop_fraction);
  void allocate(unsigned port);
  void present(unsigned port);
  void close_stream(unsigned stream);
  void check_line();
  void check_results();
  void check_deferred();
  void drop_work();
  void wait_idle(unsigned limit);

  std::unique_ptr<Vlhj_bp_emit> top_;
  VerilatedContext* context_;
  Random random_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;

  // Inputs for the next cycle
  bool job_start_ = false;
  bool round_start_ = false;
  bool abort_ = false;
  bool close_ = false;
  unsigned close_stream_ = 0;
  bool line_ready_ = true;
  unsigned stall_left_ = 0;
  std::array<bool, kPorts> offered_{};
  std::array<unsigned, kPorts> offered_context_{};
  std::array<Bytes, kPorts> answer_;

  // Job state
  const JobSpec* spec_ = nullptr;
  Traffic traffic_;
  uint64_t out_addr_ = 0;
  uint64_t defer_addr_ = 0;
  unsigned record_bytes_ = 16;
  uint64_t limit_ = 0;
  std::array<Context, kContexts> contexts_;
  unsigned probes_left_ = 0;
  std::map<Bytes, uint64_t> expected_results_;
  std::map<Bytes, uint64_t> expected_deferred_;
  uint64_t match_tokens_ = 0;
  uint64_t defer_tokens_ = 0;
  std::array<Region, kStreams> regions_;
  bool line_held_ = false;
  std::vector<uint32_t> held_line_;
  bool checking_ = true;
  JobResult result_;
};

}  // namespace bp_emit_tb
