// Read manager unit bench

#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "Vlhj_bp_rd.h"
#include "hbm_model.h"
#include "lhj_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace bp_rd_tb {

using unit_tb::Random;
using unit_tb::TestFailure;

constexpr unsigned kHeaderId = 15;
constexpr unsigned kLanes = 4;
constexpr uint64_t kPageBytes = 4096;
constexpr uint64_t kAddressLimit = 1ull << 48;

// Read command as the sequencer gives it
struct ReadCommand {
  uint64_t addr = 0;
  uint32_t tuples = 0;
  unsigned size = 0;  // 0 to 3 for 8 to 64 bytes
  bool chain = false;
  bool resume = false;
  bool build = false;
};

// Page header fields
struct PageHeader {
  uint64_t next = 0;
  uint32_t tuples = 0;
  uint16_t partition = 0;
  uint8_t flags = 0;
  uint8_t size_code = 0;
};

// One contiguous run of tuples, as the reference splits the read
struct Segment {
  uint64_t addr;
  uint64_t tuples;
};

// What the contract says a read gives
struct Expectation {
  std::vector<Segment> segments;
  std::vector<uint64_t> header_pages;
  bool chain_error = false;
  bool records = false;
  uint64_t record_page = 0;
  uint64_t record_index = 0;
};

// Output beat as seen on the port
struct OutBeat {
  uint64_t lanes[kLanes];
  unsigned lane_valid;
  unsigned tuple_start;
  bool last;
};

// Resume point the reference carries from a build read to the next resumed read
struct ResumePoint {
  bool valid = false;
  uint64_t page = 0;
  uint64_t index = 0;
};

struct RunOptions {
  double beat_ready = 1.0;
  uint64_t abort_cycle = 0;  // cycles after the start, 0 for none
  uint64_t limit = 4'000'000;
  bool expect_read_error = false;
};

struct RunResult {
  uint64_t start_cycle = 0;
  uint64_t cycles = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t beats = 0;
  bool chain_error = false;
  bool read_error = false;
  bool aborted = false;
  // Longest wait from a header's first beat to the request of the next one
  uint64_t header_gap = 0;
  // First beat of the last header the chain reaches, chain error, last new ARVALID
  uint64_t last_header_cycle = 0;
  uint64_t chain_error_cycle = 0;
  uint64_t last_fresh_ar_cycle = 0;
};

class BpRdBench {
 public:
  BpRdBench(VerilatedContext* context, uint64_t seed);
  ~BpRdBench();

  void reset();
  void idle_cycles(unsigned cycles);
  uint64_t cycle() const { return cycle_; }
  Random& random() { return random_; }

  lhj::SparseMemory& memory() { return memory_; }
  tb::HbmModel& hbm() { return hbm_; }

  // Reference of the contract
  Expectation expect(const ReadCommand& command, const ResumePoint& resume) const;
  PageHeader read_header(uint64_t page) const;
  void write_header(uint64_t page, const PageHeader& header);

  // Run one read to its end and check it against the reference
  RunResult run(const ReadCommand& command, const Expectation& expected, const RunOptions& options);

 private:
  void step();
  void check_ar(const tb::PortSample& sample);
  void check_beat();
  void fail(const std::string& message) const;

  std::unique_ptr<Vlhj_bp_rd> top_;
  lhj::SparseMemory memory_;
  tb::HbmModel hbm_;
  Random random_;
  uint64_t cycle_ = 0;

  // Drive of the current cycle
  bool start_ = false;
  ReadCommand command_{};
  bool abort_ = false;
  double beat_ready_ = 1.0;

  // Outputs of the last cycle
  bool step_error_ = false;
  bool step_chain_error_ = false;
  bool step_idle_ = false;
  bool rready_due_ = false;
  bool header_first_beat_ = true;
  uint64_t header_arrival_ = 0;
  size_t header_arrivals_ = 0;

  // Checks of the running read
  const Expectation* expected_ = nullptr;
  RunResult result_{};
  unsigned outstanding_[16] = {};
  std::vector<uint64_t> body_beats_;
  size_t body_next_ = 0;
  size_t header_next_ = 0;
  std::vector<OutBeat> out_expected_;
  size_t out_next_ = 0;
  bool ar_held_ = false;
  uint64_t ar_held_addr_ = 0;
  unsigned ar_held_id_ = 0;
  unsigned ar_held_len_ = 0;
  bool previous_arvalid_ = false;
  bool previous_handshake_ = false;
  bool stopped_ = false;
  uint64_t stop_cycle_ = 0;
};

}  // namespace bp_rd_tb
