// Probe unit bench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "unit_bench.h"

class VerilatedContext;
class Vlhj_bp_probe;

namespace bp_probe_tb {

using unit_tb::Random;
using unit_tb::TestFailure;

constexpr unsigned kLanes = 4;
constexpr unsigned kTupleLanesMax = 8;
constexpr unsigned kContexts = 64;
constexpr unsigned kPorts = 2;
constexpr unsigned kBanks = 16;
constexpr unsigned kBucketBitsMax = 15;
constexpr unsigned kBuckets = 1u << kBucketBitsMax;
constexpr unsigned kNodeRows = 4096;
constexpr unsigned kNodeStoreBytes = 262144;
constexpr uint32_t kTableNumberMask = (1u << 22) - 1;

using Tuple = std::array<uint64_t, kTupleLanesMax>;

// Tuple sizes are codes 0 to 3 for 8 to 64 bytes
struct Config {
  unsigned build_code = 0;
  unsigned probe_code = 0;
  bool key64 = true;
  unsigned bucket_bits = 15;
  uint32_t table_number = 1;
};

struct Workload {
  Config config;
  std::vector<Tuple> build;
  std::vector<Tuple> probe;
};

// Valid gaps on the beats and backpressure from the emit model
struct Traffic {
  double beat_idle = 0.0;
  double partial_beat = 0.0;
  double token_stall = 0.0;
  unsigned stall_burst_max = 0;
  unsigned free_delay_max = 0;
  bool eager_emit = false;
};

struct RunStats {
  uint64_t probes = 0;
  uint64_t matches = 0;
  uint64_t defers = 0;
  uint64_t sessions = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t span() const { return done_cycle - first_beat_cycle + 1; }
  double probes_per_cycle() const { return double(probes) / double(span()); }
  double matches_per_cycle() const { return double(matches) / double(span()); }
};

// Bucket of a key, the same function on both sides
uint32_t bucket_of(uint64_t key, unsigned bits);
uint64_t key_of(const Tuple& tuple, bool key64);

class ProbeBench {
 public:
  ProbeBench(VerilatedContext* context, uint64_t seed);
  ~ProbeBench();

  void reset(unsigned cycles = 8, unsigned settle = 2);
  void idle_cycles(unsigned cycles);
  RunStats run(const Workload& workload, const Traffic& traffic);
  void run_until_abort(const Workload& workload, const Traffic& traffic, uint64_t tokens_before_abort);
  void run_until_reset(const Workload& workload, const Traffic& traffic, uint64_t tokens_before_reset);

  uint64_t cycle() const { return cycle_; }
  Random& random() { return random_; }

 private:
  struct HeadEntry {
    uint32_t number = 0;
    bool flag = false;
    bool has_node = false;
    uint32_t node = 0;
  };

  struct Beat {
    uint64_t data[kLanes] = {};
    uint32_t part[kLanes] = {};
    uint8_t lane_valid = 0;
    uint8_t tuple_start = 0;
    bool last = false;
  };

  // What one probe tuple produced, or is expected to produce
  struct Outcome {
    bool defer = false;
    std::vector<std::string> matches;
    bool operator==(const Outcome& other) const { return defer == other.defer && matches == other.matches; }
  };

  struct Session {
    bool open = false;
    bool closed = false;
    unsigned tokens = 0;
    unsigned reads_left = 0;
    bool have_tuple = false;
    std::string tuple;
    Outcome outcome;
  };

  struct Read {
    unsigned context = 0;
    uint64_t cycle = 0;
  };

  struct PendingData {
    uint64_t cycle = 0;
    unsigned row = 0;
  };

  void load_tables(const Workload& workload);
  void build_expected(const Workload& workload);
  void build_beats(const Workload& workload, const Traffic& traffic);
  void start_run(const Workload& workload, const Traffic& traffic);
  void finish_run();
  void run_until_tokens(uint64_t tokens);
  void clear_emit();

  void step();
  void drive();
  void sample();
  void take_token(unsigned port, const uint32_t* words);
  void fail(const std::string& message) const;

  unsigned build_bytes() const { return 8u << config_.build_code; }
  unsigned probe_bytes() const { return 8u << config_.probe_code; }
  std::string tuple_bytes(const Tuple& tuple, unsigned bytes) const;

  std::unique_ptr<Vlhj_bp_probe> top_;
  VerilatedContext* context_;
  Random random_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;

  // Current run
  Config config_;
  Traffic traffic_;
  bool running_ = false;
  bool start_pulse_ = false;
  bool abort_level_ = false;

  // Table model
  std::vector<HeadEntry> heads_;
  std::vector<Tuple> rows_;
  std::vector<std::array<uint32_t, 8>> links_;
  std::deque<PendingData> head_pending_[kBanks];
  uint64_t head_out_[kBanks] = {};
  std::deque<PendingData> node_pending_[kBanks];
  size_t node_count_ = 0;

  // Expected and observed outcomes, by probe tuple bytes
  std::map<std::string, Outcome> expected_;
  std::map<std::string, uint64_t> expected_count_;
  std::map<std::string, uint64_t> observed_count_;
  uint64_t expected_matches_ = 0;
  uint64_t expected_defers_ = 0;

  // Beats
  std::vector<Beat> beats_;
  size_t beat_index_ = 0;
  bool beat_offered_ = false;
  bool last_beat_taken_ = false;

  // Emit model
  Session sessions_[kContexts];
  std::deque<Read> reads_[kPorts];
  std::deque<Read> frees_[kPorts];
  bool token_ready_[kPorts] = {};
  unsigned stall_left_[kPorts] = {};
  bool read_driven_[kPorts] = {};
  bool tuple_due_[kPorts] = {};
  unsigned eager_context_[kPorts] = {};
  unsigned tuple_context_[kPorts] = {};
  bool free_driven_[kPorts] = {};

  // Observed events
  RunStats stats_;
  bool done_seen_ = false;
  uint64_t tokens_seen_ = 0;
};

}  // namespace bp_probe_tb
