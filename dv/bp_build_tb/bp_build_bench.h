// Build and table unit bench

#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "unit_bench.h"

class VerilatedContext;
class Vlhj_bp_build_tb_top;

namespace bp_build_tb {

using unit_tb::Random;
using unit_tb::TestFailure;

// Table geometry
constexpr unsigned kLanes = 4;
constexpr unsigned kBanks = 16;
constexpr unsigned kHeadRows = 2048;
constexpr unsigned kNodeRows = 256;
constexpr unsigned kBucketBitsMax = 15;
constexpr unsigned kNodeBits = 15;
constexpr unsigned kNumberBits = 22;
constexpr unsigned kRowBytes = 64;
constexpr unsigned kNodeStoreBytes = 262144;

// Tuple size code to bytes and node capacity
inline unsigned tuple_bytes(unsigned size) { return 8u << size; }
inline unsigned node_capacity(unsigned size) { return kNodeStoreBytes / tuple_bytes(size); }

struct Tuple {
  std::vector<uint8_t> bytes;
  uint32_t bucket = 0;
};

// One build phase as hash would deliver it
struct BuildJob {
  unsigned size = 0;
  uint32_t table_number = 1;
  std::vector<Tuple> tuples;
  // Chance that a beat ends after each tuple, as at the end of a page body
  double short_beat = 0.0;
  // Chance of an idle cycle before a beat is offered
  double gap = 0.0;
  std::string label;
};

struct BuildStats {
  uint64_t beats = 0;
  uint64_t first_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t stall_cycles = 0;
  double tuples_per_cycle(size_t tuples) const {
    uint64_t span = done_cycle > first_cycle ? done_cycle - first_cycle : 1;
    return double(tuples) / double(span);
  }
};

struct HeadEntry {
  uint32_t number = 0;
  bool flag = false;
  bool has_node = false;
  uint32_t node = 0;
  bool zero() const { return number == 0 && !flag && !has_node && node == 0; }
};

// Everything the probe side can read
struct TableImage {
  std::vector<HeadEntry> heads;               // by bucket
  std::vector<std::vector<uint8_t>> rows;     // by global node row, 64 bytes
  std::vector<std::vector<uint32_t>> links;   // by global node row, 8 links
};

class BuildBench {
 public:
  BuildBench(VerilatedContext* context, uint64_t seed);
  ~BuildBench();

  Random& random() { return random_; }
  uint64_t cycle() const { return cycle_; }

  void reset();
  void idle_cycles(unsigned count);

  // Run a sweep and return its length in cycles
  uint64_t sweep();

  // Run one build phase to its done pulse
  BuildStats build(const BuildJob& job);

  // Start a build, feed part of it, then abort
  void build_and_abort(const BuildJob& job, unsigned beats_before_abort);

  // Start a build, feed part of it, then reset and check the unit in the
  // first cycle after the reset
  void build_and_reset(const BuildJob& job, unsigned beats_before_reset);

  // Read the whole table through the probe-side ports
  TableImage read_table();

  // Walk every chain and compare with the reference of the job
  void check(const BuildJob& job, const TableImage& image);

 private:
  void step();
  void settle();
  void clear_inputs();
  void wait_done(uint64_t limit, const char* what);

  struct Beat {
    uint64_t data[kLanes] = {};
    unsigned lane_valid = 0;
    unsigned tuple_start = 0;
    uint32_t bucket[kLanes] = {};
    bool last = false;
  };
  std::vector<Beat> make_beats(const BuildJob& job);
  void present(const Beat& beat);

  std::unique_ptr<Vlhj_bp_build_tb_top> top_;
  Random random_;
  uint64_t cycle_ = 0;
  uint64_t done_pulses_ = 0;
};

}  // namespace bp_build_tb
