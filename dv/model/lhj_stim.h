// Lomma-HJP stimulus generator

#ifndef LHJ_STIM_H
#define LHJ_STIM_H

#include <cstdint>
#include <vector>

#include "lhj_model.h"

namespace lhj {

enum class KeyDist { Uniform, Zipf, Single, Sequential };

struct StimSpec {
  KeyDist dist = KeyDist::Uniform;
  double zipf_s = 1.0;
  unsigned zipf_n = 1024;
  uint64_t single_key = 0;
  // Place a Zipf rank at the job shift, so rank k lands in radix partition k-1
  bool shift_ranks = false;
};

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed) {}
  uint64_t next();
  uint64_t below(uint64_t n);
  double unit();

 private:
  uint64_t state_;
};

// Draw order, per tuple in input order, all from one Rng(seed):
//   1. the key: Uniform takes next(), Zipf takes unit(), Single and
//      Sequential take nothing;
//   2. the payload after the key: the tuple index as 4 bytes (when the
//      payload has room), then next() values, 8 bytes each little-endian,
//      the last one cut to the bytes that remain.
// A Zipf key is the 0-based rank lower_bound(cdf, unit() * cdf.back()),
// where cdf[k-1] sums 1.0 / pow(k, s) for k = 1..zipf_n in increasing k.
// Keys are cut to the key width before they are stored.
void fill_input(SparseMemory& mem, const Job& job, uint64_t seed, const StimSpec& spec);

std::vector<double> zipf_cdf(unsigned n, double s);
unsigned zipf_rank(const std::vector<double>& cdf, double unit);

// Key that a radix job places in the partition given by value
uint64_t rank_key(const Job& job, uint64_t value);

}  // namespace lhj

#endif
