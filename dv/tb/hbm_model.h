// HBM fabric model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "lhj_model.h"
#include "lhj_stim.h"
#include "ports.h"
#include "tb_common.h"

namespace tb {

struct AddressRange {
  uint64_t begin = 0;
  uint64_t end = 0;
  bool contains(uint64_t addr) const { return addr >= begin && addr < end; }
  bool overlaps(uint64_t lo, uint64_t hi) const { return lo < end && hi > begin; }
};

// Error injection by address range, or on the n-th burst of a channel
struct ErrorRule {
  bool write = false;
  uint8_t resp = kRespSlverr;
  AddressRange range{};
  long nth = -1;
};

// One error response at a moment the test picks. From from_cycle on, it goes
// out in the first cycle that presents every response it names. With hold_aw,
// AWREADY is low from from_cycle until hold_after cycles past the error, and
// the error waits for a cycle in which an AW is held.
struct TimedError {
  bool armed = false;
  uint64_t from_cycle = 0;
  bool on_read = false;
  bool on_write = false;
  bool hold_aw = false;
  unsigned hold_after = 0;
  uint8_t resp = kRespSlverr;
  bool fired = false;
  uint64_t fired_cycle = 0;
};

// Channels that backpressure and gaps act on
constexpr unsigned kChannelAr = 1u << 0;
constexpr unsigned kChannelAw = 1u << 1;
constexpr unsigned kChannelW = 1u << 2;
constexpr unsigned kChannelR = 1u << 3;
constexpr unsigned kChannelB = 1u << 4;
constexpr unsigned kChannelsAll = kChannelAr | kChannelAw | kChannelW | kChannelR | kChannelB;
constexpr unsigned kChannelsWrite = kChannelAw | kChannelW;

struct HbmConfig {
  bool fixed_latency = false;
  unsigned fixed_cycles = 120;
  unsigned min_latency = 40;
  unsigned max_latency = 200;
  bool backpressure = false;
  double ready_probability = 0.6;
  bool gaps = false;
  double gap_probability = 0.25;
  bool interleave_reads = false;
  unsigned channels = kChannelsAll;
  // Return the oldest outstanding read burst only after every younger one
  bool oldest_read_last = false;
  unsigned write_buffer_beats = 512;
  std::vector<AddressRange> mapped;
  std::vector<ErrorRule> errors;
};

struct ReadRecord {
  uint64_t cycle;
  uint64_t addr;
  unsigned len;
  unsigned id;
  uint64_t done_cycle;
};

struct ReadBeat {
  uint64_t addr;
  Beat data;
  uint64_t cycle;
};

struct WriteRecord {
  uint64_t addr;
  unsigned id;
  unsigned len;
  uint64_t aw_cycle;
  uint64_t last_w_cycle;
  uint8_t resp;
};

struct ByteWrite {
  uint64_t addr;
  uint8_t value;
  uint32_t burst;
};

class HbmModel {
 public:
  HbmModel(lhj::SparseMemory& memory, uint64_t seed);

  HbmConfig config;
  TimedError timed;

  // Withhold every write response while set, so a test can release them in a cycle of its choice
  bool hold_b = false;
  // Withhold the data of the oldest outstanding read burst while set
  bool hold_oldest_read = false;
  // Log the address and data of every accepted read beat
  bool log_read_data = false;

  void reset();
  void clear_logs();
  HbmDrive drive(uint64_t cycle);
  void observe(const PortSample& sample, uint64_t cycle);

  size_t reads_outstanding() const;
  size_t writes_outstanding() const;
  size_t unmatched_w_beats() const;
  bool mapped(uint64_t addr) const;

  const std::vector<ReadRecord>& reads() const { return reads_; }
  const std::vector<WriteRecord>& writes() const { return writes_; }
  const std::vector<ByteWrite>& byte_writes() const { return byte_writes_; }
  const std::vector<ReadBeat>& read_beats() const { return read_beats_; }

 private:
  struct ReadBurst {
    uint64_t addr;
    unsigned len;
    unsigned beat;
    uint64_t ready_cycle;
    uint64_t sequence;
  };
  struct WriteBurst {
    uint64_t addr;
    unsigned id;
    unsigned len;
    uint64_t aw_cycle;
    uint64_t sequence;
  };
  struct WriteBeat {
    Beat data;
    uint32_t strb;
    uint64_t cycle;
  };
  struct Response {
    uint8_t resp;
    uint64_t ready_cycle;
    uint64_t sequence;
  };

  unsigned latency();
  int oldest_read() const;
  bool roll(double probability);
  uint8_t read_resp(const ReadBurst& burst, uint64_t beat_addr) const;
  uint8_t write_resp(const WriteBurst& burst, const std::vector<WriteBeat>& beats) const;
  void commit_write(uint64_t cycle);

  lhj::SparseMemory& memory_;
  lhj::Rng rng_;

  std::array<std::deque<ReadBurst>, kReadIds> read_queues_;
  int read_active_ = -1;
  int read_selected_ = -1;
  uint64_t driven_addr_ = 0;
  Beat driven_data_{};
  uint64_t read_sequence_ = 0;
  uint64_t read_base_ = 0;

  std::deque<WriteBurst> aw_queue_;
  std::deque<WriteBeat> w_buffer_;
  std::array<std::deque<Response>, kWriteIds> b_queues_;
  int b_selected_ = -1;
  bool aw_waiting_ = false;
  uint64_t write_sequence_ = 0;
  uint64_t write_base_ = 0;

  std::vector<ReadRecord> reads_;
  std::vector<WriteRecord> writes_;
  std::vector<ByteWrite> byte_writes_;
  std::vector<ReadBeat> read_beats_;
};

}  // namespace tb
