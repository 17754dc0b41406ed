// Fill unit bench

#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "unit_bench.h"

class VerilatedContext;
class Vlhj_fill;

namespace fill_tb {

// Unit geometry at the default PARTITION_BITS_MAX
constexpr unsigned kLanes = 4;
constexpr unsigned kSlots = 8;
constexpr unsigned kBanks = 8;
constexpr unsigned kPartitionBitsMax = 12;
constexpr unsigned kRowsPerBank = (1u << kPartitionBitsMax) / kBanks;

// Phase encodings of phase_e
enum Phase : uint8_t {
  kPhaseIdle = 0,
  kPhaseFetch = 1,
  kPhaseValidate = 2,
  kPhaseClear = 3,
  kPhaseHist = 4,
  kPhasePrefix = 5,
  kPhaseScatter = 6,
  kPhaseDrain = 7,
  kPhaseSettle = 8,
  kPhaseMeta = 9,
  kPhaseAbort = 10,
  kPhasePost = 11,
};

const char* phase_name(unsigned phase);

using unit_tb::Random;
using unit_tb::TestFailure;

// A job as hash would deliver it: the partition of every tuple in input order
// The count pass may have seen other tuples, as when the output overlaps the input. Its
// counts per partition then go in counted, and the first slots and hold bits follow them.
struct Job {
  unsigned bits = 12;
  unsigned tuple_bytes = 8;
  std::vector<uint32_t> tuples;
  std::vector<uint32_t> counted;
  std::string label;
};

// Valid gaps on the inputs and backpressure on line_ready_i
struct Traffic {
  double input_idle = 0.0;
  double slot_idle = 0.0;
  double ready_drop = 0.0;
  double stall_chance = 0.0;
  unsigned stall_max = 0;
};

struct JobStats {
  uint64_t lanes = 0;
  uint64_t lines = 0;
  uint64_t partial_lines = 0;
  uint64_t held_heads = 0;
  uint64_t open_heads = 0;
  uint64_t sent_heads = 0;
  uint64_t unheld_heads = 0;
  uint64_t hold_left_open = 0;
  uint64_t held_heads_left = 0;
  uint64_t scatter_cycles = 0;
  uint64_t first_offer_cycle = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t drain_cycles = 0;
  double lanes_per_cycle() const {
    uint64_t span = last_beat_cycle >= first_offer_cycle ? last_beat_cycle - first_offer_cycle + 1 : 0;
    return span ? double(lanes) / double(span) : 0.0;
  }
};

class FillBench {
 public:
  FillBench(VerilatedContext* context, uint64_t seed);
  ~FillBench();

  void reset(unsigned cycles = 8);
  JobStats run_job(const Job& job, const Traffic& traffic);
  JobStats abort_job(const Job& job, const Traffic& traffic, double fraction, bool in_drain = false);
  void reset_in_scatter(const Job& job, const Traffic& traffic, double fraction);
  void idle_cycles(unsigned cycles);

  uint64_t cycle() const { return cycle_; }
  Random& random() { return random_; }

 private:
  struct Beat {
    uint64_t data[kLanes] = {};
    uint32_t part[kLanes] = {};
    uint8_t lane_valid = 0;
    uint8_t tuple_start = 0;
    bool last = false;
  };

  // A line of one partition, numbered in output order
  struct ExpectedLine {
    unsigned first_slot = 0;
    unsigned last_slot = 0;
    size_t lane_begin = 0;
    size_t lane_end = 0;
    size_t number = 0;
    bool partial = false;
    bool head = false;
    bool drained = false;
  };

  // Lines are kept in the order fill must emit them, held head and partial line last
  struct Partition {
    std::vector<uint64_t> lanes;
    std::vector<ExpectedLine> lines;
    size_t next_line = 0;
    size_t accepted = 0;
  };

  struct DrainEntry {
    unsigned part = 0;
    size_t line = 0;
  };

  struct LineCopy {
    uint32_t words[17] = {};
  };

  void prepare(const Job& job);
  void start_job(const Job& job);
  void enter_phase(Phase phase);
  void wait_for(const char* what, const bool& flag, uint64_t limit);
  void run_clear();
  void run_prefix(const Traffic& traffic);
  void run_scatter_until(uint64_t beats, bool wait_done, bool stop_when_stalled = false);
  void run_drain();
  void run_tail_phases();

  void step();
  void drive();
  void sample();
  void check_line(const uint32_t* words);
  void check_dones();
  void check_drain_order(unsigned part, size_t line, const ExpectedLine& expected);
  uint64_t held_heads_left() const;
  void fail(const std::string& message) const;
  std::string describe_lane(uint64_t data) const;
  std::string job_text() const;

  std::unique_ptr<Vlhj_fill> top_;
  VerilatedContext* context_;
  Random random_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  unsigned job_serial_ = 0;

  // Current job
  const Job* job_ = nullptr;
  Traffic traffic_;
  std::vector<Partition> partitions_;
  std::vector<Beat> beats_;
  std::vector<unsigned> first_slots_;
  std::vector<bool> holds_;
  std::vector<DrainEntry> drain_order_;
  size_t drain_next_ = 0;
  uint64_t full_lines_ = 0;
  uint64_t full_lines_seen_ = 0;
  JobStats stats_;

  // Phase driving
  Phase phase_ = kPhaseIdle;
  bool phase_start_ = false;
  bool abort_pulse_ = false;
  bool aborting_ = false;

  // Input drivers
  size_t beat_index_ = 0;
  bool beat_offered_ = false;
  bool beats_enabled_ = false;
  uint64_t beat_hold_ = 0;
  size_t slot_index_ = 0;
  bool slot_offered_ = false;
  bool slots_enabled_ = false;
  uint64_t slot_hold_ = 0;
  unsigned stall_left_ = 0;
  bool ready_forced_ = false;
  bool line_ready_ = false;

  // Observed events
  bool clear_done_ = false;
  bool scatter_done_ = false;
  bool drain_done_ = false;
  bool slots_sent_ = false;
  bool last_beat_taken_ = false;
  uint64_t last_beat_taken_cycle_ = 0;
  bool line_stalled_ = false;
  LineCopy stalled_line_;
  uint64_t beats_taken_ = 0;
};

}  // namespace fill_tb
