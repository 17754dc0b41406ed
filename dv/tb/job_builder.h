// Job builder for the contiguous tests

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "harness.h"
#include "job_runner.h"
#include "lhj_regs.h"

namespace tb {

constexpr uint64_t kJobInputBase = 0x1000'0000'0000ull;
constexpr uint64_t kJobOutputBase = 0x2000'0000'0000ull;
constexpr uint64_t kJobMetaBase = 0x3000'0000'0000ull;
constexpr uint64_t kJobSlotStride = 0x1000'0000ull;
constexpr unsigned kJobSlots = 4096;

// Slots and tags handed out so far in this run
struct JobPlacement {
  unsigned next_slot = 0;
  uint16_t next_tag = 1;
};

inline JobPlacement job_placement;

inline uint16_t new_tag() { return job_placement.next_tag++; }

// Place a job in a fresh slot with random offsets
inline lhj::Job make_job(Harness& h, uint32_t length, unsigned code, bool key64, bool hash, unsigned bits,
                         unsigned shift) {
  const unsigned slot = job_placement.next_slot++ % kJobSlots;
  lhj::Job j;
  j.in_addr = kJobInputBase + slot * kJobSlotStride + h.rng.below(64);
  j.out_addr = kJobOutputBase + slot * kJobSlotStride + 64 * h.rng.below(64);
  j.meta_addr = kJobMetaBase + slot * kJobSlotStride + 64 * h.rng.below(64);
  j.length = length;
  j.tuple_code = code;
  j.key64 = key64;
  j.hash_mode = hash;
  j.bits = bits;
  j.shift = shift;
  j.hash_const = h.rng.next() | 1;
  j.tag = new_tag();
  return j;
}

// Radix job with 64-bit keys
inline lhj::Job make_radix_job(Harness& h, uint32_t length, unsigned code, unsigned bits, unsigned shift) {
  return make_job(h, length, code, true, false, bits, shift);
}

inline void fill(Harness& h, const lhj::Job& j, const lhj::StimSpec& spec = lhj::StimSpec{}) {
  lhj::fill_input(h.memory, j, h.rng.next(), spec);
}

// Write 64-bit radix keys with the partition field set by choose(i)
template <typename Choose>
void write_keys(Harness& h, const lhj::Job& j, uint32_t count, Choose choose) {
  const unsigned size = j.tuple_bytes();
  const uint64_t mask = ((1ull << j.bits) - 1) << j.shift;
  for (uint32_t i = 0; i < count; ++i) {
    const uint64_t key = (h.rng.next() & ~mask) | (uint64_t(choose(i)) << j.shift);
    const uint64_t addr = j.in_addr + uint64_t(i) * size;
    for (unsigned b = 0; b < size; ++b)
      h.memory.write(addr + b, b < 8 ? uint8_t(key >> (8 * b)) : uint8_t(h.rng.next()));
  }
}

template <typename Choose>
void write_keys(Harness& h, const lhj::Job& j, Choose choose) {
  write_keys(h, j, j.length, choose);
}

// Write radix keys that land in the given partitions
inline void write_partitions(Harness& h, const lhj::Job& j, const std::vector<unsigned>& parts) {
  write_keys(h, j, uint32_t(parts.size()), [&](uint32_t i) { return parts[i]; });
}

inline void run_checked(Harness& h, const lhj::Job& j, const std::string& label,
                        const RunOptions& options = RunOptions{}) {
  JobCase c = prepare(h, j, label);
  run_one(h, c, options);
}

inline RunOptions busy_fabric(Harness& h) {
  h.hbm.config = HbmConfig{};
  h.hbm.config.backpressure = true;
  h.hbm.config.gaps = true;
  h.hbm.config.interleave_reads = true;
  RunOptions options;
  options.slowdown = 4;
  return options;
}

inline void fixed_fabric(Harness& h, unsigned cycles = 120) {
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.hbm.config.fixed_cycles = cycles;
}

}  // namespace tb
