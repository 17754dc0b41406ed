// Lomma-HJP stimulus generator

#include "lhj_stim.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace lhj {

// Random numbers

uint64_t Rng::next() {
  state_ += 0x9E3779B97F4A7C15ull;
  uint64_t z = state_;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t Rng::below(uint64_t n) {
  uint64_t value = next();
  return n == 0 ? 0 : value % n;
}

double Rng::unit() { return double(next() >> 11) * 0x1.0p-53; }

// Zipf ranks

std::vector<double> zipf_cdf(unsigned n, double s) {
  if (n == 0) throw std::invalid_argument("zipf_n must be at least 1");
  std::vector<double> cdf(n);
  double sum = 0.0;
  for (unsigned k = 1; k <= n; ++k) {
    sum += 1.0 / std::pow(double(k), s);
    cdf[k - 1] = sum;
  }
  return cdf;
}

unsigned zipf_rank(const std::vector<double>& cdf, double unit) {
  double target = unit * cdf.back();
  size_t index = size_t(std::lower_bound(cdf.begin(), cdf.end(), target) - cdf.begin());
  return unsigned(std::min(index, cdf.size() - 1));
}

uint64_t rank_key(const Job& job, uint64_t value) {
  uint64_t key = value << (job.shift & 63u);
  return job.key64 ? key : key & 0xFFFFFFFFull;
}

// Input tables

void fill_input(SparseMemory& mem, const Job& job, uint64_t seed, const StimSpec& spec) {
  Rng rng(seed);
  const unsigned tuple_bytes = job.tuple_bytes();
  const unsigned key_bytes = job.key_bytes();
  const uint64_t key_mask = job.key64 ? ~uint64_t(0) : 0xFFFFFFFFull;

  std::vector<double> cdf;
  if (spec.dist == KeyDist::Zipf) cdf = zipf_cdf(spec.zipf_n, spec.zipf_s);

  std::vector<uint8_t> table(size_t(job.length) * tuple_bytes);
  for (uint32_t i = 0; i < job.length; ++i) {
    uint8_t* tuple = &table[size_t(i) * tuple_bytes];

    // Draw the key
    uint64_t key = 0;
    switch (spec.dist) {
      case KeyDist::Uniform:
        key = rng.next();
        break;
      case KeyDist::Zipf: {
        uint64_t rank = zipf_rank(cdf, rng.unit());
        key = spec.shift_ranks ? rank_key(job, rank) : rank;
        break;
      }
      case KeyDist::Single:
        key = spec.single_key;
        break;
      case KeyDist::Sequential:
        key = i;
        break;
    }
    key &= key_mask;
    for (unsigned b = 0; b < key_bytes; ++b) tuple[b] = uint8_t(key >> (8 * b));

    // Fill the payload
    unsigned offset = key_bytes;
    if (tuple_bytes - offset >= 4) {
      for (unsigned b = 0; b < 4; ++b) tuple[offset + b] = uint8_t(i >> (8 * b));
      offset += 4;
    }
    while (offset < tuple_bytes) {
      uint64_t word = rng.next();
      for (unsigned b = 0; b < 8 && offset < tuple_bytes; ++b, ++offset) tuple[offset] = uint8_t(word >> (8 * b));
    }
  }

  mem.write_block(job.in_addr, table.data(), table.size());
}

}  // namespace lhj
