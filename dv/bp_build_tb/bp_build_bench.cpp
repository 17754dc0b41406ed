// Build and table unit bench

#include "bp_build_bench.h"

#include <algorithm>
#include <cstdio>
#include <string>

#include "Vlhj_bp_build_tb_top.h"
#include "verilated.h"

namespace bp_build_tb {

namespace {

constexpr unsigned kHeadEntryBits = 39;
constexpr unsigned kLinkRowBits = 120;
constexpr unsigned kRowBits = kRowBytes * 8;
constexpr unsigned kHeadRowBits = 11;
constexpr unsigned kNodeRowBits = 8;
constexpr unsigned kLaneBytes = 8;

// Read up to 64 bits of a wide signal
template <typename Wide>
uint64_t get_bits(const Wide& wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width;) {
    unsigned index = lsb + bit;
    unsigned shift = index % 32;
    unsigned take = std::min(32 - shift, width - bit);
    uint64_t word = (uint64_t(wide[index / 32]) >> shift) & ((uint64_t(1) << take) - 1);
    value |= word << bit;
    bit += take;
  }
  return value;
}

// Write up to 64 bits of a wide signal
template <typename Wide>
void put_bits(Wide& wide, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width;) {
    unsigned index = lsb + bit;
    unsigned shift = index % 32;
    unsigned take = std::min(32 - shift, width - bit);
    uint32_t mask = uint32_t(((uint64_t(1) << take) - 1) << shift);
    uint32_t word = uint32_t(((value >> bit) << shift) & mask);
    wide[index / 32] = (wide[index / 32] & ~mask) | word;
    bit += take;
  }
}

// Cycle budget for offering beats, given the beats taken so far
// 64 cycles a beat leaves a wide margin over the J1 rate of more than three
// tuples a cycle, so that gaps, short beats and every tuple in one bucket
// still fit. The budget grows only as beats are taken, so a unit that stops
// taking them fails within the fixed 10,000 cycles.
uint64_t feed_budget(size_t taken) { return 64 * uint64_t(taken) + 10000; }

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

}  // namespace

BuildBench::BuildBench(VerilatedContext* context, uint64_t seed)
    : top_(std::make_unique<Vlhj_bp_build_tb_top>(context)), random_(seed) {}

BuildBench::~BuildBench() { top_->final(); }

void BuildBench::settle() { top_->eval(); }

// Settle the inputs before the rising edge
// Without it an input set since the last edge reaches the registers but not
// the sampled values of the assertions, which then see the cycle before.
void BuildBench::step() {
  top_->eval();
  top_->clk_i = 1;
  top_->eval();
  ++cycle_;
  if (top_->done_o) ++done_pulses_;
  top_->clk_i = 0;
  top_->eval();
}

void BuildBench::clear_inputs() {
  top_->start_i = 0;
  top_->abort_i = 0;
  top_->beat_valid_i = 0;
  top_->beat_last_i = 0;
  top_->sweep_start_i = 0;
  top_->probe_head_valid_i = 0;
  top_->node_read_valid_i = 0;
}

void BuildBench::reset() {
  clear_inputs();
  top_->size_i = 0;
  top_->table_number_i = 1;
  top_->clk_i = 0;
  top_->rst_ni = 0;
  top_->eval();
  for (int count = 0; count < 4; ++count) step();
  top_->rst_ni = 1;
  step();
}

void BuildBench::idle_cycles(unsigned count) {
  clear_inputs();
  for (unsigned index = 0; index < count; ++index) step();
}

uint64_t BuildBench::sweep() {
  clear_inputs();
  top_->sweep_start_i = 1;
  step();
  top_->sweep_start_i = 0;
  uint64_t start = cycle_;
  unit_tb::Watchdog watchdog("sweep", start, 3 * kHeadRows);
  while (!watchdog.expired(cycle_)) {
    step();
    if (top_->sweep_done_o) return cycle_ - start;
  }
  throw TestFailure(watchdog.message(cycle_));
}

std::vector<BuildBench::Beat> BuildBench::make_beats(const BuildJob& job) {
  const unsigned bytes = tuple_bytes(job.size);
  const unsigned tuple_lanes = bytes / kLaneBytes;
  std::vector<Beat> beats;

  // Fill the lanes that hold no tuple with noise
  auto noisy = [&]() {
    Beat beat;
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      beat.data[lane] = random_.next();
      beat.bucket[lane] = uint32_t(random_.below(1u << kBucketBitsMax));
    }
    beat.tuple_start = unsigned(random_.below(16));
    return beat;
  };
  auto lane_of = [&](const Tuple& tuple, unsigned lane) {
    uint64_t value = 0;
    for (unsigned byte = 0; byte < kLaneBytes; ++byte) {
      value |= uint64_t(tuple.bytes[lane * kLaneBytes + byte]) << (8 * byte);
    }
    return value;
  };

  if (tuple_lanes > kLanes) {
    for (const Tuple& tuple : job.tuples) {
      for (unsigned part = 0; part < tuple_lanes / kLanes; ++part) {
        Beat beat = noisy();
        beat.lane_valid = 0xf;
        beat.tuple_start = part == 0 ? 1 : 0;
        for (unsigned lane = 0; lane < kLanes; ++lane) {
          beat.data[lane] = lane_of(tuple, part * kLanes + lane);
          beat.bucket[lane] = tuple.bucket;
        }
        beats.push_back(beat);
      }
    }
  } else {
    const unsigned per_beat = kLanes / tuple_lanes;
    size_t index = 0;
    while (index < job.tuples.size()) {
      Beat beat = noisy();
      beat.lane_valid = 0;
      unsigned placed = 0;
      unsigned starts = 0;
      while (placed < per_beat && index < job.tuples.size()) {
        const Tuple& tuple = job.tuples[index++];
        unsigned first = placed * tuple_lanes;
        for (unsigned lane = 0; lane < tuple_lanes; ++lane) {
          beat.data[first + lane] = lane_of(tuple, lane);
          beat.bucket[first + lane] = tuple.bucket;
          beat.lane_valid |= 1u << (first + lane);
        }
        starts |= 1u << first;
        ++placed;
        if (random_.chance(job.short_beat)) break;
      }
      beat.tuple_start = (beat.tuple_start & ~beat.lane_valid) | starts;
      beats.push_back(beat);
    }
  }
  if (!beats.empty()) beats.back().last = true;
  return beats;
}

void BuildBench::present(const Beat& beat) {
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    top_->beat_data_i[2 * lane] = uint32_t(beat.data[lane]);
    top_->beat_data_i[2 * lane + 1] = uint32_t(beat.data[lane] >> 32);
  }
  uint64_t buckets = 0;
  for (unsigned lane = 0; lane < kLanes; ++lane) buckets |= uint64_t(beat.bucket[lane]) << (kBucketBitsMax * lane);
  top_->beat_bucket_i = buckets;
  top_->beat_lane_valid_i = beat.lane_valid;
  top_->beat_tuple_start_i = beat.tuple_start;
  top_->beat_last_i = beat.last;
  top_->beat_valid_i = 1;
}

void BuildBench::wait_done(uint64_t limit, const char* what) {
  unit_tb::Watchdog watchdog(std::string("done_o after ") + what, cycle_, limit);
  while (!watchdog.expired(cycle_)) {
    uint64_t before = done_pulses_;
    step();
    if (done_pulses_ != before) return;
  }
  throw TestFailure(watchdog.message(cycle_));
}

// Offer beats until the given number are taken
void BuildBench::feed(const std::vector<Beat>& beats, size_t count, const char* what) {
  unit_tb::Watchdog watchdog(std::string("beats before ") + what, cycle_, feed_budget(0));
  size_t index = 0;
  while (index < count && index < beats.size()) {
    present(beats[index]);
    settle();
    bool taken = top_->beat_ready_o;
    step();
    if (taken) ++index;
    watchdog.set_budget(feed_budget(index));
    if (watchdog.expired(cycle_)) throw TestFailure(watchdog.message(cycle_) + ", " + std::to_string(index) + " taken");
  }
}

BuildStats BuildBench::build(const BuildJob& job) {
  BuildStats stats;
  std::vector<Beat> beats = make_beats(job);
  stats.beats = beats.size();
  std::printf("build %s: %zu tuples of %u bytes in %zu beats, table number %u\n", job.label.c_str(),
              job.tuples.size(), tuple_bytes(job.size), beats.size(), job.table_number);
  std::fflush(stdout);

  clear_inputs();
  top_->size_i = job.size;
  top_->table_number_i = job.table_number;
  top_->start_i = 1;
  step();
  top_->start_i = 0;
  uint64_t pulses = done_pulses_;

  // Offer the beats with gaps, holding each one until it is taken
  size_t index = 0;
  bool offered = false;
  stats.first_cycle = cycle_;
  unit_tb::Watchdog watchdog("beats of the build", cycle_, feed_budget(0));
  while (index < beats.size()) {
    if (!offered && !random_.chance(job.gap)) {
      present(beats[index]);
      offered = true;
    }
    settle();
    bool taken = offered && top_->beat_ready_o;
    if (offered && !taken) ++stats.stall_cycles;
    step();
    if (taken) {
      ++index;
      offered = false;
      top_->beat_valid_i = 0;
    }
    watchdog.set_budget(feed_budget(index));
    if (watchdog.expired(cycle_)) throw TestFailure(watchdog.message(cycle_) + ", " + std::to_string(index) + " taken");
  }
  top_->beat_valid_i = 0;
  top_->beat_last_i = 0;
  if (done_pulses_ != pulses) throw TestFailure("done_o came before the last beat was taken");
  std::printf("build %s: beats taken in %llu of %llu cycles allowed\n", job.label.c_str(),
              (unsigned long long)(cycle_ - stats.first_cycle), (unsigned long long)watchdog.budget());

  wait_done(20000, "the last beat");
  stats.done_cycle = cycle_;
  for (int count = 0; count < 8; ++count) step();
  if (done_pulses_ != pulses + 1) throw TestFailure("done_o pulsed more than once");
  if (!top_->idle_o) throw TestFailure("idle_o is low after done_o");
  return stats;
}

void BuildBench::build_and_abort(const BuildJob& job, unsigned beats_before_abort) {
  std::vector<Beat> beats = make_beats(job);
  std::printf("build %s: abort after %u of %zu beats\n", job.label.c_str(), beats_before_abort, beats.size());
  clear_inputs();
  top_->size_i = job.size;
  top_->table_number_i = job.table_number;
  top_->start_i = 1;
  step();
  top_->start_i = 0;
  uint64_t pulses = done_pulses_;
  feed(beats, beats_before_abort, "the abort");
  top_->beat_valid_i = 0;
  top_->abort_i = 1;
  step();
  top_->abort_i = 0;
  for (int count = 0; count < 8; ++count) step();
  if (!top_->idle_o) throw TestFailure("idle_o is low eight cycles after the abort");
  if (done_pulses_ != pulses) throw TestFailure("done_o pulsed after an abort");
}

void BuildBench::build_and_reset(const BuildJob& job, unsigned beats_before_reset) {
  std::vector<Beat> beats = make_beats(job);
  std::printf("build %s: reset after %u of %zu beats\n", job.label.c_str(), beats_before_reset, beats.size());
  clear_inputs();
  top_->size_i = job.size;
  top_->table_number_i = job.table_number;
  top_->start_i = 1;
  step();
  top_->start_i = 0;
  feed(beats, beats_before_reset, "the reset");

  // Reset with the upstream, and check the unit in the first cycle after it
  // The caller's next access, a sweep, falls in that cycle.
  top_->beat_valid_i = 0;
  top_->rst_ni = 0;
  for (int count = 0; count < 3; ++count) step();
  top_->rst_ni = 1;
  settle();
  if (top_->beat_ready_o) throw TestFailure("beat_ready_o is high in the first cycle after the reset");
  if (!top_->idle_o) throw TestFailure("idle_o is low in the first cycle after the reset");
  if (top_->done_o) throw TestFailure("done_o is high in the first cycle after the reset");
}

TableImage BuildBench::read_table() {
  TableImage image;
  image.heads.assign(kBanks * kHeadRows, HeadEntry());
  image.rows.assign(kBanks * kNodeRows, std::vector<uint8_t>(kRowBytes));
  image.links.assign(kBanks * kNodeRows, std::vector<uint32_t>(8));
  clear_inputs();
  if (!top_->idle_o) throw TestFailure("the table is read while build is busy");

  // Read every head row of all banks, the data coming two cycles after the request
  for (unsigned request = 0; request <= kHeadRows; ++request) {
    if (request < kHeadRows) {
      top_->probe_head_valid_i = 0xffff;
      for (unsigned bank = 0; bank < kBanks; ++bank) {
        put_bits(top_->probe_head_row_i, bank * kHeadRowBits, kHeadRowBits, request);
      }
    } else {
      top_->probe_head_valid_i = 0;
    }
    step();
    if (request == 0) continue;
    unsigned row = request - 1;
    for (unsigned bank = 0; bank < kBanks; ++bank) {
      uint64_t bits = get_bits(top_->head_rdata_o, bank * kHeadEntryBits, kHeadEntryBits);
      HeadEntry& entry = image.heads[(row << 4) | bank];
      entry.node = uint32_t(bits & 0x7fff);
      entry.has_node = (bits >> 15) & 1;
      entry.flag = (bits >> 16) & 1;
      entry.number = uint32_t(bits >> 17);
    }
  }
  top_->probe_head_valid_i = 0;

  // Read every node row and link row
  for (unsigned request = 0; request <= kNodeRows; ++request) {
    if (request < kNodeRows) {
      top_->node_read_valid_i = 0xffff;
      for (unsigned bank = 0; bank < kBanks; ++bank) {
        put_bits(top_->node_read_row_i, bank * kNodeRowBits, kNodeRowBits, request);
      }
    } else {
      top_->node_read_valid_i = 0;
    }
    step();
    if (request == 0) continue;
    unsigned row = request - 1;
    for (unsigned bank = 0; bank < kBanks; ++bank) {
      unsigned global = (row << 4) | bank;
      for (unsigned byte = 0; byte < kRowBytes; ++byte) {
        image.rows[global][byte] = uint8_t(get_bits(top_->node_rdata_o, bank * kRowBits + 8 * byte, 8));
      }
      for (unsigned slot = 0; slot < 8; ++slot) {
        unsigned lsb = bank * kLinkRowBits + kNodeBits * slot;
        image.links[global][slot] = uint32_t(get_bits(top_->link_rdata_o, lsb, kNodeBits));
      }
    }
  }
  top_->node_read_valid_i = 0;
  step();
  return image;
}

void BuildBench::check(const BuildJob& job, const TableImage& image) {
  const unsigned bytes = tuple_bytes(job.size);
  const unsigned per_row = kRowBytes / bytes;
  const uint32_t capacity = node_capacity(job.size);
  const uint32_t nodes = uint32_t(std::min<size_t>(job.tuples.size(), capacity));
  const unsigned buckets = 1u << kBucketBitsMax;

  // Reference chains and flags
  std::vector<std::vector<uint32_t>> chains(buckets);
  std::vector<bool> flags(buckets, false);
  for (size_t index = 0; index < job.tuples.size(); ++index) {
    uint32_t bucket = job.tuples[index].bucket;
    if (index < capacity) {
      chains[bucket].push_back(uint32_t(index));
    } else {
      flags[bucket] = true;
    }
  }

  std::vector<std::string> errors;
  auto fail = [&](const std::string& text) {
    if (errors.size() < 10) errors.push_back(text);
  };
  auto row_of = [&](uint32_t node) { return node / per_row; };
  auto slot_of = [&](uint32_t node) { return node % per_row; };

  // Walk each bucket's chain from its head
  uint64_t walked = 0;
  for (unsigned bucket = 0; bucket < buckets; ++bucket) {
    const HeadEntry& entry = image.heads[bucket];
    bool current = entry.number == job.table_number;
    bool touched = !chains[bucket].empty() || flags[bucket];
    std::string name = "bucket " + hex(bucket);
    if (!touched) {
      if (current) fail(name + " was never written but reads as current");
      continue;
    }
    if (!current) {
      fail(name + " has table number " + hex(entry.number) + ", expected " + hex(job.table_number));
      continue;
    }
    if (entry.flag != flags[bucket]) fail(name + " has flag " + std::to_string(entry.flag));
    if (entry.has_node != !chains[bucket].empty()) {
      fail(name + " has has_node " + std::to_string(entry.has_node));
      continue;
    }
    if (!entry.has_node) continue;
    uint32_t node = entry.node;
    const std::vector<uint32_t>& chain = chains[bucket];
    for (size_t position = 0; position < chain.size(); ++position) {
      uint32_t expected = chain[chain.size() - 1 - position];
      if (node != expected) {
        fail(name + " chain position " + std::to_string(position) + " is node " + std::to_string(node) +
             ", expected " + std::to_string(expected));
        break;
      }
      ++walked;
      uint32_t link = image.links[row_of(node)][slot_of(node)];
      bool end = position + 1 == chain.size();
      if (end && link != node) {
        fail(name + " chain does not end at node " + std::to_string(node) + " (link " + std::to_string(link) + ")");
      }
      node = link;
    }
  }
  if (walked != nodes) fail("walked " + std::to_string(walked) + " nodes, expected " + std::to_string(nodes));

  // Compare the node data with the tuples
  for (uint32_t node = 0; node < nodes; ++node) {
    const std::vector<uint8_t>& row = image.rows[row_of(node)];
    const std::vector<uint8_t>& tuple = job.tuples[node].bytes;
    for (unsigned byte = 0; byte < bytes; ++byte) {
      if (row[slot_of(node) * bytes + byte] != tuple[byte]) {
        fail("node " + std::to_string(node) + " byte " + std::to_string(byte) + " is " +
             hex(row[slot_of(node) * bytes + byte]) + ", expected " + hex(tuple[byte]));
        break;
      }
    }
  }

  if (!errors.empty()) {
    std::string text = job.label + ":";
    for (const std::string& error : errors) text += "\n  " + error;
    throw TestFailure(text);
  }
  std::printf("check %s: %u nodes in chains, %zu tail tuples, all as expected\n", job.label.c_str(), nodes,
              job.tuples.size() - nodes);
  std::fflush(stdout);
}

}  // namespace bp_build_tb
