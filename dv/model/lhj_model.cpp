// Lomma-HJP reference model

#include "lhj_model.h"

#include <algorithm>
#include <cstring>

namespace lhj {

namespace {

constexpr uint64_t kOutputAlign = 64;

uint64_t mix64(uint64_t value) {
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

bool range_ends_above_limit(uint64_t addr, uint64_t size) { return addr + size > kAddressLimit; }

bool ranges_meet(uint64_t a_addr, uint64_t a_size, uint64_t b_addr, uint64_t b_size) {
  if (a_size == 0 || b_size == 0) return false;
  return a_addr < b_addr + b_size && b_addr < a_addr + a_size;
}

void put_word(std::vector<uint8_t>& bytes, size_t offset, uint32_t value) {
  for (unsigned i = 0; i < 4; ++i) bytes[offset + i] = uint8_t(value >> (8 * i));
}

}  // namespace

// Job fields

unsigned Job::tuple_bytes() const { return 8u << tuple_code; }

uint64_t Job::meta_array_stride() const { return std::max<uint64_t>(64, uint64_t(4) << bits); }

std::array<uint32_t, 16> Job::descriptor() const {
  std::array<uint32_t, 16> words{};
  words[0] = uint32_t(in_addr);
  words[1] = uint32_t(in_addr >> 32) & 0xFFFFu;
  words[2] = uint32_t(out_addr);
  words[3] = uint32_t(out_addr >> 32) & 0xFFFFu;
  words[4] = uint32_t(meta_addr);
  words[5] = uint32_t(meta_addr >> 32) & 0xFFFFu;
  words[6] = length;
  words[7] = (tuple_code & 0x7u) | (key64 ? 1u << 4 : 0u) | (hash_mode ? 1u << 5 : 0u) |
             ((bits & 0xFu) << 8) | ((shift & 0x3Fu) << 16) | ((page_code & 0x7u) << 24) |
             (irq ? 1u << 31 : 0u);
  words[8] = uint32_t(hash_const);
  words[9] = uint32_t(hash_const >> 32);
  words[10] = tag;
  return words;
}

Job Job::from_descriptor(const std::array<uint32_t, 16>& words) {
  Job job;
  job.in_addr = (uint64_t(words[1] & 0xFFFFu) << 32) | words[0];
  job.out_addr = (uint64_t(words[3] & 0xFFFFu) << 32) | words[2];
  job.meta_addr = (uint64_t(words[5] & 0xFFFFu) << 32) | words[4];
  job.length = words[6];
  job.tuple_code = words[7] & 0x7u;
  job.key64 = (words[7] >> 4) & 1u;
  job.hash_mode = (words[7] >> 5) & 1u;
  job.bits = (words[7] >> 8) & 0xFu;
  job.shift = (words[7] >> 16) & 0x3Fu;
  job.page_code = (words[7] >> 24) & 0x7u;
  job.irq = (words[7] >> 31) & 1u;
  job.hash_const = (uint64_t(words[9]) << 32) | words[8];
  job.tag = uint16_t(words[10]);
  return job;
}

// Sparse memory

uint8_t SparseMemory::background(uint64_t addr) {
  return uint8_t(mix64((addr & kAddressMask) + 0x9E3779B97F4A7C15ull));
}

uint8_t SparseMemory::read(uint64_t addr) const {
  addr &= kAddressMask;
  auto found = pages_.find(addr / kPageBytes);
  if (found == pages_.end()) return background(addr);
  return found->second->data[addr % kPageBytes];
}

bool SparseMemory::written(uint64_t addr) const {
  addr &= kAddressMask;
  auto found = pages_.find(addr / kPageBytes);
  if (found == pages_.end()) return false;
  uint64_t offset = addr % kPageBytes;
  return (found->second->written[offset / 64] >> (offset % 64)) & 1u;
}

SparseMemory::Page& SparseMemory::page_for_write(uint64_t page_number) {
  std::unique_ptr<Page>& slot = pages_[page_number];
  if (!slot) {
    slot = std::make_unique<Page>();
    uint64_t base = page_number * kPageBytes;
    for (uint64_t i = 0; i < kPageBytes; ++i) slot->data[i] = background(base + i);
    slot->written.fill(0);
  }
  return *slot;
}

void SparseMemory::write(uint64_t addr, uint8_t value) {
  addr &= kAddressMask;
  Page& page = page_for_write(addr / kPageBytes);
  uint64_t offset = addr % kPageBytes;
  page.data[offset] = value;
  page.written[offset / 64] |= uint64_t(1) << (offset % 64);
}

void SparseMemory::write_block(uint64_t addr, const uint8_t* data, size_t size) {
  while (size > 0) {
    addr &= kAddressMask;
    uint64_t offset = addr % kPageBytes;
    size_t chunk = std::min<uint64_t>(size, kPageBytes - offset);
    Page& page = page_for_write(addr / kPageBytes);
    std::memcpy(&page.data[offset], data, chunk);
    for (uint64_t i = offset; i < offset + chunk; ++i) page.written[i / 64] |= uint64_t(1) << (i % 64);
    addr += chunk;
    data += chunk;
    size -= chunk;
  }
}

void SparseMemory::read_block(uint64_t addr, uint8_t* data, size_t size) const {
  while (size > 0) {
    addr &= kAddressMask;
    uint64_t offset = addr % kPageBytes;
    size_t chunk = std::min<uint64_t>(size, kPageBytes - offset);
    auto found = pages_.find(addr / kPageBytes);
    if (found != pages_.end()) {
      std::memcpy(data, &found->second->data[offset], chunk);
    } else {
      for (size_t i = 0; i < chunk; ++i) data[i] = background(addr + i);
    }
    addr += chunk;
    data += chunk;
    size -= chunk;
  }
}

// Validation and partitioning

uint8_t validate(const Job& submitted, unsigned partition_bits_max) {
  const Job job = Job::from_descriptor(submitted.descriptor());
  if (job.bits == 0 || job.bits > partition_bits_max) return kStatusBadBits;
  if (job.tuple_code > 3) return kStatusBadTuple;
  if (job.out_addr % kOutputAlign != 0) return kStatusBadOutAddr;
  if (job.meta_addr % kOutputAlign != 0) return kStatusBadMetaAddr;
  if (job.hash_mode && (job.hash_const & 1u) == 0) return kStatusBadHash;
  if (range_ends_above_limit(job.in_addr, job.in_bytes()) ||
      range_ends_above_limit(job.out_addr, job.in_bytes()) ||
      range_ends_above_limit(job.meta_addr, job.meta_bytes()))
    return kStatusBadRange;
  return kStatusOk;
}

unsigned partition_of(const Job& job, uint64_t key) {
  uint64_t folded = job.hash_mode ? key * job.hash_const : key;
  return unsigned((folded >> (job.shift & 63u)) & ((uint64_t(1) << (job.bits & 15u)) - 1));
}

uint64_t key_of(const Job& job, const SparseMemory& mem, uint32_t tuple_index) {
  uint8_t raw[8];
  mem.read_block(job.in_addr + uint64_t(tuple_index) * job.tuple_bytes(), raw, job.key_bytes());
  uint64_t key = 0;
  for (unsigned i = 0; i < job.key_bytes(); ++i) key |= uint64_t(raw[i]) << (8 * i);
  return key;
}

bool ranges_overlap(const Job& job) {
  uint64_t data_bytes = job.tuple_code <= 3 ? job.in_bytes() : 0;
  return ranges_meet(job.in_addr, data_bytes, job.out_addr, data_bytes) ||
         ranges_meet(job.in_addr, data_bytes, job.meta_addr, job.meta_bytes()) ||
         ranges_meet(job.out_addr, data_bytes, job.meta_addr, job.meta_bytes());
}

// Job model

Expected run_model(const Job& job, const SparseMemory& mem, unsigned partition_bits_max) {
  return run_model(job, mem, partition_bits_max, ModelOptions{});
}

Expected run_model(const Job& submitted, const SparseMemory& mem, unsigned partition_bits_max,
                   const ModelOptions& options) {
  // Reduce the job to the fields the descriptor carries
  const Job job = Job::from_descriptor(submitted.descriptor());

  Expected expected;
  expected.status = validate(job, partition_bits_max);
  if (expected.status != kStatusOk) return expected;

  const uint32_t length = job.length;
  const unsigned tuple_bytes = job.tuple_bytes();
  const unsigned partitions = job.partitions();

  // Snapshot the input
  std::vector<uint8_t> input(size_t(job.in_bytes()));
  mem.read_block(job.in_addr, input.data(), input.size());

  // Count tuples per partition
  expected.partition_of_tuple.resize(length);
  expected.counts.assign(partitions, 0);
  for (uint32_t i = 0; i < length; ++i) {
    const uint8_t* tuple = &input[size_t(i) * tuple_bytes];
    uint64_t key = 0;
    for (unsigned b = 0; b < job.key_bytes(); ++b) key |= uint64_t(tuple[b]) << (8 * b);
    unsigned partition = partition_of(job, key);
    expected.partition_of_tuple[i] = partition;
    ++expected.counts[partition];
  }

  // Form start and end offsets
  std::vector<uint32_t> cursor(partitions);
  expected.ends.resize(partitions);
  uint32_t running = 0;
  for (unsigned p = 0; p < partitions; ++p) {
    cursor[p] = running;
    running += expected.counts[p];
    expected.ends[p] = running;
  }

  // Scatter in input order
  expected.output.resize(input.size());
  for (uint32_t i = 0; i < length; ++i) {
    uint32_t slot = cursor[expected.partition_of_tuple[i]]++;
    std::memcpy(&expected.output[size_t(slot) * tuple_bytes], &input[size_t(i) * tuple_bytes], tuple_bytes);
  }

  // Lay out the metadata
  const uint64_t stride = job.meta_array_stride();
  expected.meta.assign(size_t(job.meta_bytes()), 0);
  expected.meta_written.assign(size_t(job.meta_bytes()), 0);
  for (unsigned p = 0; p < partitions; ++p) {
    put_word(expected.meta, 4 * p, expected.counts[p]);
    put_word(expected.meta, stride + 4 * p, expected.ends[p]);
  }
  std::fill_n(expected.meta_written.begin(), 4 * partitions, uint8_t(1));
  std::fill_n(expected.meta_written.begin() + stride, 4 * partitions, uint8_t(1));

  // Collect the byte map
  if (options.fill_byte_map) {
    for (size_t i = 0; i < expected.output.size(); ++i)
      expected.bytes.emplace_hint(expected.bytes.end(), job.out_addr + i, expected.output[i]);
    for (size_t i = 0; i < expected.meta.size(); ++i)
      if (expected.meta_written[i]) expected.bytes[job.meta_addr + i] = expected.meta[i];
  }

  expected.count = length;
  return expected;
}

bool expected_byte(const Job& submitted, const Expected& expected, uint64_t addr, uint8_t* value) {
  const Job job = Job::from_descriptor(submitted.descriptor());
  if (expected.status != kStatusOk) return false;
  addr &= kAddressMask;
  if (addr >= job.meta_addr && addr - job.meta_addr < expected.meta.size() &&
      expected.meta_written[addr - job.meta_addr]) {
    *value = expected.meta[addr - job.meta_addr];
    return true;
  }
  if (addr >= job.out_addr && addr - job.out_addr < expected.output.size()) {
    *value = expected.output[addr - job.out_addr];
    return true;
  }
  return false;
}

}  // namespace lhj
