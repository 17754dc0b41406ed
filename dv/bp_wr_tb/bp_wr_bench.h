// Engine write manager bench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "hbm_model.h"
#include "lhj_model.h"
#include "unit_bench.h"

class VerilatedContext;
class Vlhj_bp_wr;

namespace bp_wr_tb {

using unit_tb::Random;
using unit_tb::TestFailure;

constexpr unsigned kStreams = 2;
constexpr unsigned kLineBytes = 64;
constexpr unsigned kBeatBytes = 32;
constexpr unsigned kBlockBytes = 512;
constexpr unsigned kSlots = 16;
constexpr unsigned kBurstBeats = 16;

// A line as emit hands it over
struct Line {
  unsigned stream = 0;
  bool close = false;
  uint64_t addr = 0;
  uint64_t strb = 0;
  std::array<uint8_t, kLineBytes> data{};
};

// How the lines of one stream instance are laid out
enum class Fill {
  kDense,   // a prefix of bytes from a line start, as results and deferred tuples are packed
  kSparse,  // random strobes per line, empty lines and address gaps
};

struct Shape {
  Fill fill = Fill::kDense;
  uint64_t bytes = 0;
  unsigned start_line = 0;  // line within the first 512-byte block
  bool empty_close = false; // close with a line of its own without strobes
  unsigned sparse_lines = 0;
};

struct Traffic {
  double line_idle = 0.0;
  unsigned line_gap = 0;  // cycles without a line after each one taken
  bool backpressure = false;
  double ready = 0.6;
  bool b_gaps = false;
  bool fixed_latency = false;
  unsigned latency = 120;
};

// What a run measured
struct RunStats {
  uint64_t lines = 0;
  uint64_t w_beats = 0;
  uint64_t w_bytes = 0;
  uint64_t first_w_cycle = 0;
  uint64_t last_w_cycle = 0;
  uint64_t first_line_cycle = 0;
  uint64_t last_line_cycle = 0;
  uint64_t last_b_cycle = 0;
  uint64_t bursts = 0;
  unsigned most_in_flight = 0;
  double mean_aw_to_b = 0.0;
  double lines_per_cycle() const {
    return last_line_cycle > first_line_cycle ? double(lines) / double(last_line_cycle - first_line_cycle + 1) : 0.0;
  }
  double w_beats_per_cycle() const {
    return last_w_cycle > first_w_cycle ? double(w_beats) / double(last_w_cycle - first_w_cycle + 1) : 0.0;
  }
};

class WrBench {
 public:
  WrBench(VerilatedContext* context, uint64_t seed);
  ~WrBench();

  void reset(unsigned cycles = 8);
  void idle_cycles(unsigned cycles);
  uint64_t cycle() const { return cycle_; }
  Random& random() { return random_; }
  tb::HbmModel& memory() { return *hbm_; }

  // Stimulus
  std::vector<Line> make_instance(unsigned stream, const Shape& shape);
  Shape random_shape(Fill fill);
  void queue(const std::vector<Line>& lines);

  // Start a checked segment: the bursts and bytes after this call are checked on their own
  void begin_segment();

  // Run until every queued line is taken and the unit and memory are idle
  RunStats run(const Traffic& traffic, uint64_t limit = 2'000'000);

  // Run until a condition holds, with the given traffic
  void set_traffic(const Traffic& traffic);
  template <typename Condition>
  void run_until(Condition condition, uint64_t limit, const char* what) {
    const uint64_t end = cycle_ + limit;
    while (!condition()) {
      if (cycle_ >= end) throw TestFailure(std::string("timed out waiting for ") + what);
      step();
    }
  }
  void step();

  // Abort and reset control
  void raise_abort() { abort_level_ = true; }
  void drop_abort() { abort_level_ = false; }
  void hold_aw(bool hold) { hold_aw_ = hold; }
  void discard_stimulus();
  void finish_abort(uint64_t limit = 200'000);

  // State for tests
  bool aw_held() const;
  bool idle() const;
  bool error_seen() const { return error_seen_; }
  uint64_t lines_accepted() const { return lines_accepted_; }
  size_t queued() const;
  unsigned in_flight() const { return unsigned(outstanding_.size()); }
  uint64_t aw_presented() const { return aw_presented_; }
  uint64_t errors_flagged() const { return errors_flagged_; }
  size_t staged_lines(unsigned stream) const { return unissued_[stream].size(); }

  // Checks of the segment
  void check_exact();
  void check_subset();
  void check_written(const std::vector<Line>& lines) const;

  // Hold the line input while reset is applied, to test the first cycle out of reset
  void present_in_reset(const Line& line) { reset_line_ = line; reset_line_valid_ = true; }

 private:
  struct Burst {
    uint64_t addr;
    unsigned len;
    bool operator<(const Burst& other) const {
      return addr != other.addr ? addr < other.addr : len < other.len;
    }
  };

  void drive_line(const Line& line);
  void sample(tb::PortSample& port);
  void check_cycle(const tb::PortSample& port);
  void check_idle(const tb::PortSample& port, const std::string& when) const;
  void clear_unissued();
  void expected_bursts(std::vector<Burst>& bursts) const;
  uint64_t fresh_region(uint64_t bytes);

  std::unique_ptr<Vlhj_bp_wr> dut_;
  VerilatedContext* context_;
  Random random_;
  lhj::SparseMemory store_;
  std::unique_ptr<tb::HbmModel> hbm_;
  uint64_t cycle_ = 0;
  uint64_t next_region_ = 0x10'0000;

  // Stimulus and traffic
  std::array<std::deque<Line>, kStreams> pending_;
  Traffic traffic_{};
  bool line_valid_ = false;
  Line line_{};
  uint64_t next_offer_cycle_ = 0;
  bool reset_line_valid_ = false;
  Line reset_line_{};

  // Abort and reset
  bool abort_level_ = false;
  bool abort_in_cycle_ = false;
  bool abort_prev_ = false;
  bool hold_aw_ = false;
  bool in_reset_ = false;
  uint64_t cycles_out_of_reset_ = 0;
  bool error_seen_ = false;
  uint64_t errors_flagged_ = 0;

  // Port history for the stability checks
  tb::PortSample previous_{};

  // Segment records
  std::map<uint64_t, uint8_t> expected_bytes_;
  std::map<uint64_t, uint64_t> line_taken_cycle_;
  std::vector<Line> segment_lines_;
  std::vector<Burst> aw_bursts_;
  std::deque<unsigned> w_owed_;
  unsigned w_beat_in_burst_ = 0;
  std::map<unsigned, uint64_t> outstanding_;
  uint64_t lines_accepted_ = 0;
  uint64_t aw_presented_ = 0;
  RunStats stats_{};
  double aw_to_b_sum_ = 0.0;
  uint64_t aw_to_b_count_ = 0;

  // Lines taken and not yet covered by an AW, kept across segments as the unit keeps them
  std::array<std::vector<Line>, kStreams> unissued_;
  std::array<bool, kStreams> closing_{};
};

}  // namespace bp_wr_tb
