// Build-and-probe engine reference model

#include "lhj_bp_model.h"

#include <algorithm>
#include <cstdio>
#include <utility>

namespace lhj_bp {

namespace {

constexpr uint64_t kAddressLimit = uint64_t(1) << 48;
constexpr uint64_t kNodeStoreBytes = 262144;
constexpr uint64_t kPageAlign = 4096;
constexpr uint64_t kHeaderBytes = 64;
constexpr unsigned kLargestBits = 15;
constexpr unsigned kLargestPageCode = 4;

uint64_t bits_of(uint64_t value, unsigned low, unsigned width) {
  return (value >> low) & ((uint64_t(1) << width) - 1);
}

uint64_t read_le(const ReadByte& read, uint64_t addr, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) value |= uint64_t(read(addr + i)) << (8 * i);
  return value;
}

unsigned tuple_bytes(unsigned code) { return code <= 3 ? 8u << code : 0; }

uint64_t round_up(uint64_t value, uint64_t step) { return (value + step - 1) / step * step; }

bool ends_above_limit(uint64_t addr, uint64_t bytes) { return bytes != 0 && addr + bytes > kAddressLimit; }

struct PageStart {
  uint64_t addr;
  uint64_t first;
};

// Reads one side's tuples, and for a page chain keeps the first tuple of every
// page seen so that a later round can resume at the page that holds its start.
class Source {
 public:
  Source(const ReadByte& read, uint64_t addr, bool chain, unsigned size)
      : read_(read), addr_(addr), chain_(chain), size_(size) {}

  // Append tuples [from, to) to out, false on a malformed chain
  bool read(uint64_t from, uint64_t to, Bytes& out) {
    if (from >= to) return true;
    if (!chain_) {
      copy(addr_ + from * size_, (to - from) * size_, out);
      return true;
    }

    // Find the page that holds tuple from
    PageStart start{addr_, 0};
    auto after = std::upper_bound(pages_.begin(), pages_.end(), from,
                                  [](uint64_t index, const PageStart& page) { return index < page.first; });
    if (after != pages_.begin()) start = *(after - 1);
    return walk(start, from, to, out);
  }

 private:
  void copy(uint64_t addr, uint64_t bytes, Bytes& out) const {
    const size_t base = out.size();
    out.resize(base + bytes);
    for (uint64_t i = 0; i < bytes; ++i) out[base + i] = read_(addr + i);
  }

  bool walk(PageStart page, uint64_t from, uint64_t to, Bytes& out) {
    while (true) {
      // Read the header
      const uint64_t next = read_le(read_, page.addr, 8);
      const uint64_t count = read_le(read_, page.addr + 8, 4);
      const unsigned flags = read_(page.addr + 14);
      const unsigned code = read_(page.addr + 15);

      // Check it
      if (code > kLargestPageCode) return false;
      const uint64_t page_bytes = kPageAlign << code;
      if (page.addr + page_bytes > kAddressLimit) return false;
      if (count == 0 || count > (page_bytes - kHeaderBytes) / size_) return false;
      const uint64_t end = page.first + count;
      if ((flags & 1) && end < to) return false;
      if (pages_.empty() || pages_.back().first < page.first) pages_.push_back(page);

      // Copy the tuples wanted from this page
      const uint64_t low = std::max(page.first, from);
      const uint64_t high = std::min(end, to);
      if (low < high) copy(page.addr + kHeaderBytes + (low - page.first) * size_, (high - low) * size_, out);
      if (end >= to) return true;

      // Follow the next-page address
      if (next % kPageAlign != 0 || next >= kAddressLimit) return false;
      page = PageStart{next, end};
    }
  }

  const ReadByte& read_;
  uint64_t addr_;
  bool chain_;
  unsigned size_;
  std::vector<PageStart> pages_;
};

std::vector<Bytes> split_sorted(const Bytes& data, unsigned size) {
  std::vector<Bytes> tuples;
  tuples.reserve(data.size() / size);
  for (size_t offset = 0; offset < data.size(); offset += size)
    tuples.emplace_back(data.begin() + offset, data.begin() + offset + size);
  std::sort(tuples.begin(), tuples.end());
  return tuples;
}

}  // namespace

std::array<uint32_t, 16> Job::descriptor() const {
  std::array<uint32_t, 16> words{};
  words[0] = uint32_t(build_addr);
  words[1] = uint32_t(bits_of(build_addr, 32, 16));
  words[2] = uint32_t(probe_addr);
  words[3] = uint32_t(bits_of(probe_addr, 32, 16));
  words[4] = build_count;
  words[5] = probe_count;
  words[6] = uint32_t(bits_of(build_code, 0, 3) | bits_of(probe_code, 0, 3) << 4 | uint64_t(key64) << 8 |
                      uint64_t(hash_mode) << 9 | uint64_t(build_chain) << 10 | uint64_t(probe_chain) << 11 |
                      bits_of(bits, 0, 4) << 16 | bits_of(shift, 0, 6) << 24 | uint64_t(irq) << 31);
  words[7] = uint32_t(hash_const);
  words[8] = uint32_t(hash_const >> 32);
  words[9] = uint32_t(out_addr);
  words[10] = uint32_t(bits_of(out_addr, 32, 16) | uint64_t(tag) << 16);
  words[11] = uint32_t(out_capacity);
  words[12] = uint32_t(bits_of(out_capacity, 32, 16));
  words[13] = uint32_t(ovf_addr);
  words[14] = uint32_t(bits_of(ovf_addr, 32, 16) | bits_of(ovf_length, 32, 16) << 16);
  words[15] = uint32_t(ovf_length);
  return words;
}

Job Job::from_descriptor(const std::array<uint32_t, 16>& words) {
  Job job;
  job.build_addr = words[0] | bits_of(words[1], 0, 16) << 32;
  job.probe_addr = words[2] | bits_of(words[3], 0, 16) << 32;
  job.build_count = words[4];
  job.probe_count = words[5];
  job.build_code = unsigned(bits_of(words[6], 0, 3));
  job.probe_code = unsigned(bits_of(words[6], 4, 3));
  job.key64 = bits_of(words[6], 8, 1);
  job.hash_mode = bits_of(words[6], 9, 1);
  job.build_chain = bits_of(words[6], 10, 1);
  job.probe_chain = bits_of(words[6], 11, 1);
  job.bits = unsigned(bits_of(words[6], 16, 4));
  job.shift = unsigned(bits_of(words[6], 24, 6));
  job.irq = bits_of(words[6], 31, 1);
  job.hash_const = words[7] | uint64_t(words[8]) << 32;
  job.out_addr = words[9] | bits_of(words[10], 0, 16) << 32;
  job.tag = uint16_t(words[10] >> 16);
  job.out_capacity = words[11] | bits_of(words[12], 0, 16) << 32;
  job.ovf_addr = words[13] | bits_of(words[14], 0, 16) << 32;
  job.ovf_length = words[15] | bits_of(words[14], 16, 16) << 32;
  return job;
}

unsigned Job::build_bytes() const { return tuple_bytes(build_code); }

unsigned Job::probe_bytes() const { return tuple_bytes(probe_code); }

unsigned Job::record_bytes() const { return 2 * std::max(build_bytes(), probe_bytes()); }

uint32_t Job::node_capacity() const { return build_bytes() ? uint32_t(kNodeStoreBytes / build_bytes()) : 0; }

uint64_t Job::region_bytes() const { return round_up(uint64_t(probe_count) * probe_bytes(), 64); }

uint64_t Job::region_addr(unsigned round) const { return ovf_addr + (round % 2) * region_bytes(); }

uint64_t Job::writable_records() const { return record_bytes() ? out_capacity / record_bytes() : 0; }

uint8_t validate(const Job& given) {
  const Job job = Job::from_descriptor(given.descriptor());

  if (job.bits == 0 || job.bits > kLargestBits) return kStatusBadBits;
  if (job.build_code > 3 || job.probe_code > 3) return kStatusBadTuple;
  if ((job.build_chain && job.build_addr % kPageAlign) || (job.probe_chain && job.probe_addr % kPageAlign))
    return kStatusBadPage;
  if (job.out_addr % 64) return kStatusBadOutAddr;
  if (job.ovf_addr % 64) return kStatusBadOvfAddr;
  if (job.hash_mode && job.hash_const % 2 == 0) return kStatusBadHash;

  // Check the ranges against the address space
  const bool build_over =
      !job.build_chain && ends_above_limit(job.build_addr, uint64_t(job.build_count) * job.build_bytes());
  const bool probe_over =
      !job.probe_chain && ends_above_limit(job.probe_addr, uint64_t(job.probe_count) * job.probe_bytes());
  if (build_over || probe_over || ends_above_limit(job.out_addr, job.out_capacity) ||
      ends_above_limit(job.ovf_addr, job.ovf_length))
    return kStatusBadRange;

  if (job.build_count > job.node_capacity() && job.ovf_length < 2 * job.region_bytes()) return kStatusBadOverflow;
  return kStatusOk;
}

uint64_t key_of(const Job& job, const uint8_t* tuple) {
  const unsigned width = job.key64 ? 8 : 4;
  uint64_t key = 0;
  for (unsigned i = 0; i < width; ++i) key |= uint64_t(tuple[i]) << (8 * i);
  return key;
}

uint32_t bucket(const Job& job, uint64_t key) {
  const uint64_t folded = job.hash_mode ? key * job.hash_const : key;
  return uint32_t((folded >> (job.shift & 63)) & ((uint64_t(1) << (job.bits & 15)) - 1));
}

Outcome run(const Job& job, const ReadByte& read) { return run(job, read, RunOptions{}); }

Outcome run(const Job& given, const ReadByte& read, const RunOptions& options) {
  const Job job = Job::from_descriptor(given.descriptor());
  Outcome outcome;
  outcome.status = validate(job);
  if (outcome.status != kStatusOk) return outcome;
  if (job.build_count == 0 || job.probe_count == 0) return outcome;

  const unsigned build_size = job.build_bytes();
  const unsigned probe_size = job.probe_bytes();
  const unsigned record_size = job.record_bytes();
  const uint64_t build_count = job.build_count;
  const uint64_t capacity = job.node_capacity();
  Source build_source(read, job.build_addr, job.build_chain, build_size);
  Source probe_source(read, job.probe_addr, job.probe_chain, probe_size);

  auto chain_error = [&outcome]() {
    outcome.status = kStatusChainError;
    outcome.count = 0;
    outcome.records.clear();
    outcome.deferred.clear();
    outcome.round_counts.clear();
    return outcome;
  };

  Bytes probe_input;
  for (uint64_t round = 0;; ++round) {
    outcome.rounds = uint32_t(round + 1);
    const uint64_t first = round * capacity;
    const uint64_t held = std::min(first + capacity, build_count) - first;

    // Read the build side from the round's first tuple to the end
    Bytes build;
    if (!build_source.read(first, build_count, build)) return chain_error();
    const uint64_t read_count = build_count - first;

    // Read S in round 0, then the deferred list of the previous round
    if (round == 0 && !probe_source.read(0, job.probe_count, probe_input)) return chain_error();

    // Index the held tuples by key, in source order within a key
    std::vector<std::pair<uint64_t, uint32_t>> table;
    table.reserve(held);
    for (uint64_t i = 0; i < held; ++i) table.emplace_back(key_of(job, &build[i * build_size]), uint32_t(i));
    std::sort(table.begin(), table.end());

    // Mark the buckets of the build tuples beyond this round
    std::vector<uint8_t> later(size_t(1) << job.bits, 0);
    for (uint64_t i = held; i < read_count; ++i) later[bucket(job, key_of(job, &build[i * build_size]))] = 1;

    // Probe, and defer what a later round may still match
    Bytes deferred;
    uint64_t matched = 0;
    for (size_t offset = 0; offset < probe_input.size(); offset += probe_size) {
      const uint8_t* probe = &probe_input[offset];
      const uint64_t key = key_of(job, probe);
      auto range = std::equal_range(table.begin(), table.end(), std::make_pair(key, uint32_t(0)),
                                    [](const auto& a, const auto& b) { return a.first < b.first; });
      for (auto it = range.first; it != range.second; ++it) {
        ++matched;
        if (!options.keep_records) continue;
        Bytes record(record_size, 0);
        std::copy_n(&build[size_t(it->second) * build_size], build_size, record.begin());
        std::copy_n(probe, probe_size, record.begin() + build_size);
        outcome.records.push_back(std::move(record));
      }
      if (later[bucket(job, key)]) deferred.insert(deferred.end(), probe, probe + probe_size);
    }
    outcome.count += matched;
    outcome.round_counts.push_back(matched);
    outcome.deferred.push_back(split_sorted(deferred, probe_size));

    // Go on while build tuples remain and something was deferred
    if (build_count <= first + capacity || deferred.empty()) break;
    probe_input.swap(deferred);
  }

  std::sort(outcome.records.begin(), outcome.records.end());
  if (outcome.count > job.writable_records()) outcome.status = kStatusOutputFull;
  return outcome;
}

std::string summary(const Outcome& outcome) {
  char text[96];
  std::snprintf(text, sizeof text, "status 0x%02x rounds %u count %llu deferred", unsigned(outcome.status),
                unsigned(outcome.rounds), static_cast<unsigned long long>(outcome.count));
  std::string line = text;
  if (outcome.deferred.empty()) line += " none";
  for (size_t round = 0; round < outcome.deferred.size(); ++round)
    line += (round ? "/" : " ") + std::to_string(outcome.deferred[round].size());
  return line;
}

}  // namespace lhj_bp
