// Metadata unit bench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "unit_bench.h"

class VerilatedContext;
class Vlhj_meta_tb_top;

namespace meta_tb {

// Phase encodings of phase_e
enum Phase : uint8_t {
  kPhaseIdle = 0,
  kPhaseScatter = 6,
  kPhaseDrain = 7,
  kPhaseSettle = 8,
  kPhaseMeta = 9,
  kPhaseAbort = 10,
};

constexpr unsigned kStageDepth = 8;
constexpr unsigned kCloseDepth = 16;

using unit_tb::Random;
using unit_tb::TestFailure;

// A 64-byte write as flush takes it
struct Line {
  uint64_t addr = 0;
  uint64_t strb = 0;
  std::array<uint8_t, 64> bytes = {};
};

// Counts and end offsets job, with hist answering end offsets in request order
struct OffsetJob {
  unsigned bits = 12;
  uint64_t meta_addr = 0;
  std::vector<uint32_t> ends;
  unsigned extra_latency = 0;
  double response_gap = 0.0;
  double write_ready = 1.0;
  unsigned response_latency = 120;
  int64_t abort_after_writes = -1;
};

struct OffsetStats {
  uint64_t start_cycle = 0;
  uint64_t first_write_cycle = 0;
  uint64_t last_write_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t writes = 0;
  uint64_t response_stalls = 0;
  uint64_t walk_length() const { return last_write_cycle - start_cycle + 1; }
  uint64_t phase_length() const { return done_cycle - start_cycle + 1; }
};

// One line that fill presents in the paged build
struct PagedLine {
  unsigned part = 0;
  unsigned tuples = 1;
};

// Page headers and directory job
struct PagedJob {
  unsigned bits = 4;
  unsigned page_code = 0;
  uint64_t meta_addr = 0;
  std::vector<PagedLine> lines;
  unsigned address_latency = 4;
  double line_gap = 0.0;
  double write_ready = 1.0;
  double state_gap = 0.0;
  unsigned response_latency = 40;
  // Abort once this many lines entered flush and a header waits
  int64_t abort_after_lines = -1;
};

// A step of a scripted page ring and write channel, applied after a number of lines entered flush
struct RingScript {
  bool enabled = false;
  size_t empty_after_lines = 0;
  size_t refill_after_staged = kStageDepth;
  unsigned pages_per_cycle_gap = 0;
  unsigned write_stall_entries = 1;
};

struct PagedStats {
  uint64_t closes = 0;
  uint64_t headers = 0;
  uint64_t directory_lines = 0;
  uint64_t lines_held_cycles = 0;
  uint64_t close_stall_cycles = 0;
  unsigned max_close_count = 0;
  uint64_t pages_taken = 0;
};

class MetaBench {
 public:
  MetaBench(VerilatedContext* context, uint64_t seed);
  ~MetaBench();

  void reset(unsigned cycles = 8);
  void idle_cycles(unsigned cycles);
  OffsetStats run_offsets(const OffsetJob& job);
  PagedStats run_paged(const PagedJob& job, const RingScript& script = RingScript());

  uint64_t cycle() const { return cycle_; }
  Random& random() { return random_; }

 private:
  // Entry of the modelled staging ring of flush
  struct StageEntry {
    bool line = false;
    bool addressed = false;
    unsigned beats_left = 2;
  };

  struct Response {
    uint64_t ready_cycle = 0;
    uint32_t value = 0;
  };

  struct AddressRequest {
    uint64_t ready_cycle = 0;
    size_t stage_serial = 0;
    PagedLine line;
  };

  struct PartitionPages {
    bool has_page = false;
    uint64_t page = 0;
    unsigned line = 0;
    uint64_t first = 0;
    uint32_t pages = 0;
    uint32_t page_tuples = 0;
    uint32_t tuples = 0;
  };

  struct Close {
    uint64_t page = 0;
    uint64_t next = 0;
    uint32_t tuples = 0;
    unsigned part = 0;
  };

  void step();
  void eval_low();
  void eval_high();
  void fail(const std::string& message) const;
  Line offset_write() const;
  Line page_write() const;
  void expect_line(const Line& seen, const Line& expected, const char* what) const;
  Line header_line(const Close& close, bool last, unsigned page_code) const;
  uint64_t take_page();

  std::unique_ptr<Vlhj_meta_tb_top> top_;
  VerilatedContext* context_;
  Random random_;
  uint64_t cycle_ = 0;
  uint64_t page_serial_ = 0;
  std::deque<uint64_t> ring_;
};

std::string hex(uint64_t value);

}  // namespace meta_tb
