// Lomma-HJP reference model

#ifndef LHJ_MODEL_H
#define LHJ_MODEL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <optional>
#include <string>
#include <unordered_map>
#include <vector>

namespace lhj {

constexpr uint64_t kAddressLimit = uint64_t(1) << 48;
constexpr uint64_t kAddressMask = kAddressLimit - 1;

// Status codes
constexpr uint8_t kStatusOk = 0x00;
constexpr uint8_t kStatusBadBits = 0x01;
constexpr uint8_t kStatusBadTuple = 0x02;
constexpr uint8_t kStatusBadPage = 0x03;
constexpr uint8_t kStatusBadOutAddr = 0x04;
constexpr uint8_t kStatusBadMetaAddr = 0x05;
constexpr uint8_t kStatusBadHash = 0x06;
constexpr uint8_t kStatusBadRange = 0x07;
constexpr uint8_t kStatusReadError = 0x10;
constexpr uint8_t kStatusWriteError = 0x11;
constexpr uint8_t kStatusAborted = 0x12;

enum class Build { Contiguous, Paged };

// Paged build
constexpr unsigned kPageRingDepth = 256;
constexpr unsigned kPageCodeMax = 4;
constexpr unsigned kPageHeaderBytes = 64;
constexpr unsigned kDirectoryEntryBytes = 16;
constexpr uint8_t kPageFlagLast = 0x01;

struct Job {
  uint64_t in_addr = 0, out_addr = 0, meta_addr = 0;
  uint32_t length = 0;
  unsigned tuple_code = 0;
  bool key64 = true;
  bool hash_mode = false;
  unsigned bits = 1;
  unsigned shift = 0;
  uint64_t hash_const = 1;
  unsigned page_code = 0;
  uint16_t tag = 0;
  bool irq = false;

  unsigned tuple_bytes() const;
  std::array<uint32_t, 16> descriptor() const;

  // Decode descriptor words, keeping only the bits the block sees
  static Job from_descriptor(const std::array<uint32_t, 16>& words);

  unsigned partitions() const { return 1u << bits; }
  unsigned key_bytes() const { return key64 ? 8 : 4; }
  uint64_t in_bytes() const { return uint64_t(length) * tuple_bytes(); }
  uint64_t meta_array_stride() const;  // max(64, 4 * 2^bits)
  uint64_t meta_bytes() const { return 2 * meta_array_stride(); }

  // Paged build sizes, for page codes 0 to 4
  uint64_t page_bytes() const { return uint64_t(4096) << page_code; }
  uint32_t page_tuples() const { return uint32_t((page_bytes() - kPageHeaderBytes) / tuple_bytes()); }
  uint64_t directory_bytes() const { return uint64_t(kDirectoryEntryBytes) << bits; }
};

class SparseMemory {
 public:
  static constexpr uint64_t kPageBytes = 4096;

  uint8_t read(uint64_t addr) const;
  void write(uint64_t addr, uint8_t value);
  void write_block(uint64_t addr, const uint8_t* data, size_t size);
  bool written(uint64_t addr) const;
  static uint8_t background(uint64_t addr);

  void read_block(uint64_t addr, uint8_t* data, size_t size) const;
  void clear() { pages_.clear(); }

 private:
  struct Page {
    std::array<uint8_t, kPageBytes> data;
    std::array<uint64_t, kPageBytes / 64> written;
  };

  Page& page_for_write(uint64_t page_number);

  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

struct Expected {
  uint8_t status = 0;
  uint32_t count = 0;
  std::map<uint64_t, uint8_t> bytes;
  std::vector<uint32_t> counts, ends;
  std::vector<uint32_t> partition_of_tuple;

  // Output array as written at out_addr, and metadata at meta_addr with the
  // bytes the block leaves alone set to zero (meta_written tells them apart)
  std::vector<uint8_t> output;
  std::vector<uint8_t> meta;
  std::vector<uint8_t> meta_written;

  // Paged build: tuples of a full page, pages per partition and their sum.
  // The page addresses depend on timing, so a paged job leaves bytes, meta
  // and meta_written empty and is checked with check_paged.
  uint32_t page_tuples = 0;
  std::vector<uint32_t> page_counts;
  uint64_t pages_needed = 0;
};

struct ModelOptions {
  // Leave Expected::bytes empty for large jobs that are checked through
  // output and meta instead, because the map costs about 80 bytes a byte
  bool fill_byte_map = true;
  Build build = Build::Contiguous;
};

// A free page as pushed into the ring
struct RingPage {
  uint64_t addr = 0;
  unsigned size_code = 0;
  bool operator==(const RingPage& other) const { return addr == other.addr && size_code == other.size_code; }
};

struct PagedFinding {
  uint64_t addr;
  std::string text;
};

struct PagedCheck {
  std::vector<PagedFinding> findings;
  std::vector<RingPage> used;
  bool ok() const { return findings.empty(); }
};

uint8_t validate(const Job& job, unsigned partition_bits_max);
uint8_t validate(const Job& job, unsigned partition_bits_max, Build build);
unsigned partition_of(const Job& job, uint64_t key);
uint64_t key_of(const Job& job, const SparseMemory& mem, uint32_t tuple_index);
Expected run_model(const Job& job, const SparseMemory& mem, unsigned partition_bits_max);
Expected run_model(const Job& job, const SparseMemory& mem, unsigned partition_bits_max,
                   const ModelOptions& options);

// Where a CONTROL.ABORT write lands in the life of a job
enum class AbortPoint {
  Idle,            // before the job is taken, or with no job at all
  Fetch,           // the job is taken and is in its fetch or validation
  Running,         // the job touches memory and has accepted no error response
  WithError,       // in the cycle the job accepts its first error response
  AfterError,      // the job is ending after an error response
  AtPost,          // in the cycle the job posts its completion
};

// Completion of a job that meets an ABORT at the given point. error_status
// is the code of the first error response, for WithError and AfterError.
// An aborted job keeps the byte map of run_model as the bytes it may write,
// in any subset and with any values, and gets a count of zero.
Expected abort_model(const Job& job, const SparseMemory& mem, unsigned partition_bits_max, AbortPoint point,
                     uint8_t error_status = 0, const ModelOptions& options = ModelOptions{});

// Descriptor ring and engine enable, at the level of whole jobs. A submit
// into a full ring is dropped. The engine takes the oldest descriptor while
// ENABLE is set, no job runs and the completion queue has room.
class Engine {
 public:
  static constexpr size_t kRingDepth = 64;
  static constexpr size_t kCompletionDepth = 64;

  bool submit(const Job& job);
  void set_enable(bool enable) { enable_ = enable; }
  bool enabled() const { return enable_; }
  bool can_take() const;
  std::optional<Job> take();
  void complete();
  void pop() {
    if (completions_) --completions_;
  }

  size_t ring_count() const { return ring_.size(); }
  size_t completions() const { return completions_; }
  bool running() const { return running_; }
  uint64_t dropped() const { return dropped_; }

 private:
  std::deque<Job> ring_;
  bool enable_ = false;
  bool running_ = false;
  size_t completions_ = 0;
  uint64_t dropped_ = 0;
};

// True when two of the input, output and metadata ranges share a byte, in
// which case the spec leaves the output and metadata contents undefined
bool ranges_overlap(const Job& job);
bool ranges_overlap(const Job& job, Build build);

// Look up the value a job must leave at addr, from output and meta
bool expected_byte(const Job& job, const Expected& expected, uint64_t addr, uint8_t* value);

// Check a completed paged job on the written memory. ring lists the pages
// the ring offered the job, oldest first: those waiting at the start and
// those pushed later, without dropped pushes. written holds the address of
// every byte the job wrote, once per write.
PagedCheck check_paged(const Job& job, const Expected& expected, const SparseMemory& mem,
                       const std::vector<RingPage>& ring, const std::vector<uint64_t>& written);

// Check an aborted paged job that took pages_taken pages: it may write only
// those pages and its directory
PagedCheck check_paged_bounds(const Job& job, const std::vector<RingPage>& ring, uint64_t pages_taken,
                              const std::vector<uint64_t>& written);

}  // namespace lhj

#endif
