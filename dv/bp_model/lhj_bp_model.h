// Build-and-probe engine reference model

#ifndef LHJ_BP_MODEL_H
#define LHJ_BP_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace lhj_bp {

// Status codes
constexpr uint8_t kStatusOk = 0x00;
constexpr uint8_t kStatusBadBits = 0x01;
constexpr uint8_t kStatusBadTuple = 0x02;
constexpr uint8_t kStatusBadPage = 0x03;
constexpr uint8_t kStatusBadOutAddr = 0x04;
constexpr uint8_t kStatusBadOvfAddr = 0x05;
constexpr uint8_t kStatusBadHash = 0x06;
constexpr uint8_t kStatusBadRange = 0x07;
constexpr uint8_t kStatusBadOverflow = 0x08;
constexpr uint8_t kStatusReadError = 0x10;
constexpr uint8_t kStatusWriteError = 0x11;
constexpr uint8_t kStatusAborted = 0x12;
constexpr uint8_t kStatusChainError = 0x13;
constexpr uint8_t kStatusOutputFull = 0x14;

using Bytes = std::vector<uint8_t>;

struct Job {
  uint64_t build_addr = 0, probe_addr = 0;
  uint32_t build_count = 0, probe_count = 0;
  unsigned build_code = 0, probe_code = 0;  // size codes as in the descriptor, 0 to 7
  bool key64 = true;
  bool hash_mode = false;
  bool build_chain = false, probe_chain = false;
  unsigned bits = 1;  // 0 to 15 as in the descriptor
  unsigned shift = 0;
  uint64_t hash_const = 1;
  uint64_t out_addr = 0, out_capacity = 0;
  uint64_t ovf_addr = 0, ovf_length = 0;
  uint16_t tag = 0;
  bool irq = false;

  std::array<uint32_t, 16> descriptor() const;
  static Job from_descriptor(const std::array<uint32_t, 16>& words);

  unsigned build_bytes() const;       // B
  unsigned probe_bytes() const;       // P
  unsigned record_bytes() const;      // rs = 2 * max(B, P)
  uint32_t node_capacity() const;     // C = 262144 / B
  uint64_t region_bytes() const;      // roundup(M * P, 64)
  uint64_t region_addr(unsigned round) const;
  uint64_t writable_records() const;  // capacity / rs
};

// Byte reads of the memory image that holds the sources
using ReadByte = std::function<uint8_t(uint64_t addr)>;

struct Outcome {
  uint8_t status = kStatusOk;
  uint32_t rounds = 0;
  uint64_t count = 0;
  // Every result record (rs bytes each), sorted bytewise
  std::vector<Bytes> records;
  // Deferred list of each round that ran, tuples of P bytes, sorted bytewise
  std::vector<std::vector<Bytes>> deferred;
  // Records of each round that ran
  std::vector<uint64_t> round_counts;
};

struct RunOptions {
  // Clear to count a large join without holding its records in host memory
  bool keep_records = true;
};

// Validation code of a job, or kStatusOk
uint8_t validate(const Job& job);

// Bucket of a key under the job's function
uint32_t bucket(const Job& job, uint64_t key);

// The key of a tuple
uint64_t key_of(const Job& job, const uint8_t* tuple);

// Run a job on a memory image to its end
// A malformed page chain gives kStatusChainError, the rounds started and a zero count.
Outcome run(const Job& job, const ReadByte& read);
Outcome run(const Job& job, const ReadByte& read, const RunOptions& options);

// Describe the outcome in one line, for logs
std::string summary(const Outcome& outcome);

}  // namespace lhj_bp

#endif
