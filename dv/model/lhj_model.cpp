// Lomma-HJP reference model

#include "lhj_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <iterator>
#include <stdexcept>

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
  return validate(submitted, partition_bits_max, Build::Contiguous);
}

uint8_t validate(const Job& submitted, unsigned partition_bits_max, Build build) {
  const Job job = Job::from_descriptor(submitted.descriptor());
  const bool paged = build == Build::Paged;
  if (job.bits == 0 || job.bits > partition_bits_max) return kStatusBadBits;
  if (job.tuple_code > 3) return kStatusBadTuple;
  if (paged && job.page_code > kPageCodeMax) return kStatusBadPage;
  if (!paged && job.out_addr % kOutputAlign != 0) return kStatusBadOutAddr;
  if (job.meta_addr % kOutputAlign != 0) return kStatusBadMetaAddr;
  if (job.hash_mode && (job.hash_const & 1u) == 0) return kStatusBadHash;
  const uint64_t meta_range = paged ? job.directory_bytes() : job.meta_bytes();
  if (range_ends_above_limit(job.in_addr, job.in_bytes()) ||
      (!paged && range_ends_above_limit(job.out_addr, job.in_bytes())) ||
      range_ends_above_limit(job.meta_addr, meta_range))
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

bool ranges_overlap(const Job& job) { return ranges_overlap(job, Build::Contiguous); }

bool ranges_overlap(const Job& job, Build build) {
  uint64_t data_bytes = job.tuple_code <= 3 ? job.in_bytes() : 0;
  if (build == Build::Paged) return ranges_meet(job.in_addr, data_bytes, job.meta_addr, job.directory_bytes());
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
  expected.status = validate(job, partition_bits_max, options.build);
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

  // Count pages for the paged build, whose layout the checker verifies
  if (options.build == Build::Paged) {
    expected.page_tuples = job.page_tuples();
    expected.page_counts.resize(partitions);
    for (unsigned p = 0; p < partitions; ++p) {
      expected.page_counts[p] = (expected.counts[p] + expected.page_tuples - 1) / expected.page_tuples;
      expected.pages_needed += expected.page_counts[p];
    }
    expected.count = length;
    return expected;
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

// Abort and engine control

Expected abort_model(const Job& job, const SparseMemory& mem, unsigned partition_bits_max, AbortPoint point,
                     uint8_t error_status, const ModelOptions& options) {
  Expected expected = run_model(job, mem, partition_bits_max, options);
  const bool rejected = expected.status != kStatusOk;
  if (point == AbortPoint::Idle || point == AbortPoint::AtPost || rejected) return expected;

  // End the job with ABORTED, or with the error it had already taken
  const bool error = point == AbortPoint::WithError || point == AbortPoint::AfterError;
  if (error && error_status != kStatusReadError && error_status != kStatusWriteError)
    throw std::invalid_argument("abort_model: an error point needs READ_ERROR or WRITE_ERROR");
  expected.status = error ? error_status : kStatusAborted;
  expected.count = 0;
  if (point == AbortPoint::Fetch) {
    expected.bytes.clear();
    expected.output.clear();
    expected.meta.clear();
    expected.meta_written.clear();
  }
  return expected;
}

bool Engine::submit(const Job& job) {
  if (ring_.size() >= kRingDepth) {
    ++dropped_;
    return false;
  }
  ring_.push_back(job);
  return true;
}

bool Engine::can_take() const {
  return enable_ && !running_ && !ring_.empty() && completions_ < kCompletionDepth;
}

std::optional<Job> Engine::take() {
  if (!can_take()) return std::nullopt;
  Job job = ring_.front();
  ring_.pop_front();
  running_ = true;
  return job;
}

void Engine::complete() {
  if (!running_) throw std::logic_error("Engine::complete with no job running");
  running_ = false;
  ++completions_;
}

bool expected_byte(const Job& submitted, const Expected& expected, uint64_t addr, uint8_t* value) {
  const Job job = Job::from_descriptor(submitted.descriptor());
  if (expected.status != kStatusOk || !expected.page_counts.empty()) return false;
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

// Paged build checker

namespace {

constexpr size_t kFindingLimit = 64;

uint64_t get_le(const uint8_t* bytes, unsigned size) {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; ++i) value |= uint64_t(bytes[i]) << (8 * i);
  return value;
}

std::string hex_text(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

class Findings {
 public:
  explicit Findings(PagedCheck& check) : check_(check) {}
  void add(uint64_t addr, const std::string& text) {
    if (check_.findings.size() < kFindingLimit) check_.findings.push_back({addr, text});
  }
  bool full() const { return check_.findings.size() >= kFindingLimit; }

 private:
  PagedCheck& check_;
};

// Sorted byte addresses, with bytes written more than once reported
class WrittenSet {
 public:
  WrittenSet(const std::vector<uint64_t>& written, Findings& findings) : bytes_(written) {
    for (uint64_t& addr : bytes_) addr &= kAddressMask;
    std::sort(bytes_.begin(), bytes_.end());
    size_t kept = 0;
    for (size_t i = 0; i < bytes_.size(); ++i) {
      if (kept > 0 && bytes_[kept - 1] == bytes_[i]) {
        if (i + 1 == bytes_.size() || bytes_[i + 1] != bytes_[i])
          findings.add(bytes_[i], "byte " + hex_text(bytes_[i]) + " written more than once");
        continue;
      }
      bytes_[kept++] = bytes_[i];
    }
    bytes_.resize(kept);
  }

  const std::vector<uint64_t>& bytes() const { return bytes_; }

  // First address of [addr, addr + size) that was not written, or addr + size
  uint64_t first_missing(uint64_t addr, uint64_t size) const {
    auto it = std::lower_bound(bytes_.begin(), bytes_.end(), addr);
    for (uint64_t offset = 0; offset < size; ++offset, ++it)
      if (it == bytes_.end() || *it != addr + offset) return addr + offset;
    return addr + size;
  }

  // First address of [addr, addr + size) that was written, or addr + size
  uint64_t first_written(uint64_t addr, uint64_t size) const {
    auto it = std::lower_bound(bytes_.begin(), bytes_.end(), addr);
    return (it != bytes_.end() && *it < addr + size) ? *it : addr + size;
  }

 private:
  std::vector<uint64_t> bytes_;
};

struct PageSpan {
  uint64_t begin, end;
  size_t index;
};

// Pages of the job's size in ring order, cut to count
std::vector<RingPage> pages_for_job(const Job& job, const std::vector<RingPage>& ring, uint64_t count) {
  std::vector<RingPage> pages;
  for (const RingPage& page : ring) {
    if (pages.size() >= count) break;
    if (page.size_code == job.page_code) pages.push_back(page);
  }
  return pages;
}

// Report every written byte outside the pages and the directory
void check_bounds(const Job& job, const std::vector<RingPage>& pages, const WrittenSet& written,
                  Findings& findings) {
  std::vector<PageSpan> spans;
  for (size_t i = 0; i < pages.size(); ++i) {
    if (pages[i].addr % 4096 != 0) findings.add(pages[i].addr, "ring page " + hex_text(pages[i].addr) + " not 4 KB aligned");
    spans.push_back({pages[i].addr & kAddressMask, (pages[i].addr & kAddressMask) + job.page_bytes(), i});
  }
  std::sort(spans.begin(), spans.end(), [](const PageSpan& a, const PageSpan& b) { return a.begin < b.begin; });
  for (size_t i = 1; i < spans.size(); ++i)
    if (spans[i].begin < spans[i - 1].end)
      findings.add(spans[i].begin, "ring pages " + hex_text(spans[i - 1].begin) + " and " + hex_text(spans[i].begin) +
                                       " overlap (test setup)");

  const uint64_t directory_end = job.meta_addr + job.directory_bytes();
  for (uint64_t addr : written.bytes()) {
    if (findings.full()) break;
    if (addr >= job.meta_addr && addr < directory_end) continue;
    auto it = std::upper_bound(spans.begin(), spans.end(), addr,
                               [](uint64_t value, const PageSpan& span) { return value < span.begin; });
    if (it != spans.begin() && addr < std::prev(it)->end) continue;
    const bool directory_line = addr >= job.meta_addr && addr < ((directory_end + 63) & ~uint64_t(63));
    findings.add(addr, "byte " + hex_text(addr) + " written outside the job's pages and directory" +
                           (directory_line ? " (directory line beyond the entries)" : ""));
  }
}

}  // namespace

PagedCheck check_paged_bounds(const Job& submitted, const std::vector<RingPage>& ring, uint64_t pages_taken,
                              const std::vector<uint64_t>& written) {
  const Job job = Job::from_descriptor(submitted.descriptor());
  PagedCheck check;
  Findings findings(check);
  WrittenSet bytes(written, findings);
  check.used = pages_for_job(job, ring, pages_taken);
  if (check.used.size() < pages_taken)
    findings.add(0, "ring offered " + std::to_string(check.used.size()) + " pages of the job's size, the block took " +
                        std::to_string(pages_taken));
  check_bounds(job, check.used, bytes, findings);
  return check;
}

PagedCheck check_paged(const Job& submitted, const Expected& expected, const SparseMemory& mem,
                       const std::vector<RingPage>& ring, const std::vector<uint64_t>& written) {
  const Job job = Job::from_descriptor(submitted.descriptor());
  PagedCheck check;
  Findings findings(check);
  WrittenSet bytes(written, findings);

  // Rejected jobs write nothing
  if (expected.status != kStatusOk) {
    if (!bytes.bytes().empty())
      findings.add(bytes.bytes().front(), "rejected job wrote byte " + hex_text(bytes.bytes().front()));
    return check;
  }

  // Take the first K pages of the job's size
  const unsigned partitions = job.partitions();
  const unsigned tuple_bytes = job.tuple_bytes();
  const uint32_t capacity = expected.page_tuples;
  check.used = pages_for_job(job, ring, expected.pages_needed);
  if (check.used.size() < expected.pages_needed)
    findings.add(0, "ring offered " + std::to_string(check.used.size()) + " pages of size code " +
                        std::to_string(job.page_code) + ", the job needs " + std::to_string(expected.pages_needed));
  check_bounds(job, check.used, bytes, findings);
  std::unordered_map<uint64_t, size_t> page_index;
  for (size_t i = 0; i < check.used.size(); ++i)
    if (!page_index.emplace(check.used[i].addr & kAddressMask, i).second)
      findings.add(check.used[i].addr, "page " + hex_text(check.used[i].addr) + " offered twice (test setup)");
  std::vector<int> owner(check.used.size(), -1);

  // Walk each partition from its directory entry
  std::vector<uint8_t> header(kPageHeaderBytes), data;
  uint32_t start = 0;
  for (unsigned p = 0; p < partitions && !findings.full(); ++p) {
    const std::string name = "partition " + std::to_string(p);
    const uint64_t entry_addr = job.meta_addr + uint64_t(kDirectoryEntryBytes) * p;
    uint8_t entry[kDirectoryEntryBytes];
    mem.read_block(entry_addr, entry, sizeof entry);
    const uint64_t missing = bytes.first_missing(entry_addr, kDirectoryEntryBytes);
    if (missing != entry_addr + kDirectoryEntryBytes)
      findings.add(missing, name + ": directory byte " + hex_text(missing) + " never written");
    const uint64_t head = get_le(entry, 8);
    const uint32_t entry_count = uint32_t(get_le(entry + 8, 4));
    const uint32_t entry_pages = uint32_t(get_le(entry + 12, 4));
    const uint32_t count = expected.counts[p];
    const uint32_t pages = expected.page_counts[p];
    const uint32_t first_tuple = start;
    start += count;
    if (count == 0) {
      if (head != 0 || entry_count != 0 || entry_pages != 0)
        findings.add(entry_addr, name + " is empty but its directory entry holds head " + hex_text(head) + " count " +
                                     std::to_string(entry_count) + " pages " + std::to_string(entry_pages));
      continue;
    }
    if (entry_count != count || entry_pages != pages)
      findings.add(entry_addr, name + " directory count " + std::to_string(entry_count) + " pages " +
                                   std::to_string(entry_pages) + ", model " + std::to_string(count) + " and " +
                                   std::to_string(pages));

    // Follow next addresses until the last-page flag
    uint64_t page_addr = head & kAddressMask;
    for (uint32_t k = 0; !findings.full(); ++k) {
      const std::string where = name + " page " + std::to_string(k) + " at " + hex_text(page_addr);
      auto found = page_index.find(page_addr);
      if (found == page_index.end()) {
        findings.add(page_addr, where + " is not among the first " + std::to_string(check.used.size()) +
                                    " ring pages of the job's size");
        break;
      }
      if (owner[found->second] >= 0) {
        findings.add(page_addr, where + " is already used by partition " + std::to_string(owner[found->second]));
        break;
      }
      owner[found->second] = int(p);
      if (k >= pages) {
        findings.add(page_addr, where + " lies beyond the " + std::to_string(pages) + " pages of the model");
        break;
      }

      // Check the header
      const uint64_t header_missing = bytes.first_missing(page_addr, kPageHeaderBytes);
      if (header_missing != page_addr + kPageHeaderBytes)
        findings.add(header_missing, where + ": header byte " + hex_text(header_missing) + " never written");
      mem.read_block(page_addr, header.data(), header.size());
      const bool last = k + 1 == pages;
      const uint64_t next = get_le(&header[0], 8);
      const uint32_t held = uint32_t(get_le(&header[8], 4));
      const uint32_t want = last ? count - capacity * (pages - 1) : capacity;
      const unsigned partition = unsigned(get_le(&header[12], 2));
      const uint8_t flags = header[14];
      const unsigned code = header[15];
      if (held != want) findings.add(page_addr + 8, where + ": header tuple count " + std::to_string(held) +
                                                        ", model " + std::to_string(want));
      if (partition != p) findings.add(page_addr + 12, where + ": header partition " + std::to_string(partition));
      if (flags != (last ? kPageFlagLast : 0))
        findings.add(page_addr + 14, where + ": header flags " + hex_text(flags) + ", model " +
                                         hex_text(last ? kPageFlagLast : 0));
      if (code != job.page_code)
        findings.add(page_addr + 15, where + ": header size code " + std::to_string(code) + ", job " +
                                         std::to_string(job.page_code));
      if (last && next != 0) findings.add(page_addr, where + ": last page has next address " + hex_text(next));
      for (unsigned b = 16; b < kPageHeaderBytes; ++b)
        if (header[b] != 0) {
          findings.add(page_addr + b, where + ": header byte " + std::to_string(b) + " is " + hex_text(header[b]));
          break;
        }

      // Compare the tuples with the model
      const uint64_t data_addr = page_addr + kPageHeaderBytes;
      const uint64_t data_bytes = uint64_t(want) * tuple_bytes;
      const uint64_t data_missing = bytes.first_missing(data_addr, data_bytes);
      if (data_missing != data_addr + data_bytes)
        findings.add(data_missing, where + ": tuple byte " + hex_text(data_missing) + " never written");
      data.resize(size_t(data_bytes));
      mem.read_block(data_addr, data.data(), data.size());
      const uint8_t* model = &expected.output[(size_t(first_tuple) + size_t(k) * capacity) * tuple_bytes];
      if (std::memcmp(data.data(), model, data.size()) != 0) {
        size_t offset = 0;
        while (data[offset] == model[offset]) ++offset;
        const uint32_t slot = uint32_t(offset / tuple_bytes);
        findings.add(data_addr + offset, where + ": tuple " + std::to_string(slot) + " byte " + hex_text(data_addr + offset) +
                                             " is " + hex_text(data[offset]) + ", model " + hex_text(model[offset]) +
                                             " (tuple " + std::to_string(uint64_t(k) * capacity + slot) +
                                             " of the partition)");
      }

      // Check that no byte after the page's last tuple was written, because strobes cover exactly the tuple bytes
      const uint64_t tail_addr = data_addr + data_bytes;
      const uint64_t page_end = page_addr + job.page_bytes();
      const uint64_t stray = bytes.first_written(tail_addr, page_end - tail_addr);
      if (stray != page_end)
        findings.add(stray, where + ": byte " + hex_text(stray) + " after the page's last tuple written");

      if (flags & kPageFlagLast) {
        if (!last) findings.add(page_addr + 14, where + ": chain ends after " + std::to_string(k + 1) + " of " +
                                                    std::to_string(pages) + " pages");
        break;
      }
      page_addr = next & kAddressMask;
    }
  }

  // Use every page exactly once
  for (size_t i = 0; i < check.used.size() && !findings.full(); ++i)
    if (owner[i] < 0)
      findings.add(check.used[i].addr, "ring page " + std::to_string(i) + " at " + hex_text(check.used[i].addr) +
                                           " is in no chain");
  return check;
}

}  // namespace lhj
