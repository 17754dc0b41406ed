// Zipf rate measurement

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "harness.h"
#include "hbm_model.h"

namespace tb {

// Figures of one Zipf job
struct ZipfRate {
  double steady = 0.0;
  uint64_t steady_open = 0;
  uint64_t steady_tuples = 0;
  uint64_t steady_cycles = 0;
  double whole = 0.0;
  uint64_t whole_cycles = 0;
  double heaviest_class = 0.0;
  // Paged build: polls in the steady window that found the free-page ring empty while pages were still to be pushed
  uint64_t empty_ring_polls = 0;
};

// Tuples requested per cycle over the middle three quarters of one read pass,
// from the AR that reaches beat pass_beats / 8 of the pass to the AR that
// reaches beat 7 * pass_beats / 8. Returns false when the log holds no such window.
bool steady_read_rate(const std::vector<ReadRecord>& reads, uint64_t pass_begin, uint64_t pass_beats,
                      unsigned tuple_bytes, ZipfRate& rate);

// Largest share of the tuples whose partitions agree in their low three bits
double heaviest_class_share(const std::vector<uint32_t>& counts);

// Paged build: one job of Zipf 1.0 keys 0 to 1023 hashed into 1024 partitions
// on 16 KB pages, with the ring filled before the submit and kept filled
ZipfRate paged_zipf_job(Harness& harness, const std::string& label, uint32_t length, unsigned shift,
                        uint64_t hash_const);

}  // namespace tb
