// Bank map corner cases

#include <algorithm>
#include <vector>

#include "job_builder.h"
#include "lhj_regs.h"
#include "tests.h"

namespace tb {

namespace {

// Fold every group of three partition bits into a bank number
unsigned folded_bank(unsigned part) {
  unsigned bank = 0;
  for (unsigned rest = part; rest != 0; rest >>= 3) bank ^= rest & 7u;
  return bank;
}

// Radix keys that count up through the partitions, four to a beat
void test_fold_consecutive(Harness& h) {
  for (const unsigned start : {0u, 2u, 5u}) {
    fixed_fabric(h);
    lhj::Job j = make_radix_job(h, 64 * 1024, LHJ_TUPLE_8, 12, 0);
    write_keys(h, j, [&](uint32_t i) { return (start + i) % 4096u; });

    // Count the beats whose lanes meet in one bank
    unsigned shared = 0;
    for (uint32_t beat = 0; beat < 4096 / 4; ++beat) {
      std::vector<unsigned> lanes(8, 0);
      bool meet = false;
      for (unsigned lane = 0; lane < 4; ++lane) meet |= ++lanes[folded_bank((start + 4 * beat + lane) % 4096u)] > 1;
      shared += meet;
    }
    progress(format("consecutive keys from partition %u: %u of 1024 beats per round put two lanes in one bank",
                    start, shared));

    JobCase c = prepare(h, j, format("4096 partitions, consecutive keys from %u", start));
    run_one(h, c);
    uint64_t window = 0;
    const double rate = scatter_rate(h, c, &window);
    progress(format("scatter rate %.3f tuples per cycle (%u tuples in %llu cycles)", rate, j.length,
                    (unsigned long long)window));
  }
}

// Neighbouring partitions in one bank, each with a held head and a partial tail
void test_fold_neighbours(Harness& h) {
  for (const unsigned bits : {6u, 8u, 10u, 11u, 12u}) {
    lhj::Job j = make_radix_job(h, 0, LHJ_TUPLE_8, bits, unsigned(h.rng.below(8)));
    const unsigned partitions = 1u << bits;
    std::vector<unsigned> counts(partitions, 0);
    unsigned pairs = 0;
    for (unsigned part = 0; part < partitions; ++part) counts[part] = unsigned(h.rng.below(3)) ? 0 : unsigned(h.rng.below(21));
    for (unsigned part = 0; part + 1 < partitions; ++part) {
      if (folded_bank(part) != folded_bank(part + 1)) continue;
      ++pairs;
      counts[part] = 1 + unsigned(h.rng.below(20));
      counts[part + 1] = 9 + unsigned(h.rng.below(20));
    }
    std::vector<unsigned> parts;
    for (unsigned part = 0; part < partitions; ++part) parts.insert(parts.end(), counts[part], part);
    for (size_t i = parts.size(); i > 1; --i) std::swap(parts[i - 1], parts[h.rng.below(i)]);
    j.length = uint32_t(parts.size());
    write_partitions(h, j, parts);
    progress(format("%u bits: %u neighbouring pairs share a bank, %u tuples", bits, pairs, j.length));
    run_checked(h, j, format("%u bits, neighbours in one bank", bits));
  }
}

// Hash-mode Zipf with a partition step of 9, which folds to bank 0
// Steps whose bit groups cancel (9, 65, 513 and their small multiples) put the hot partitions
// of a Zipf job in one bank under the fold, as steps of 8 did under the low three bits.
void test_fold_zipf_step9(Harness& h) {
  fixed_fabric(h);
  for (const uint64_t hash_const : {0xcd5359aa4090327dull, 0x33ed07ab03f0548bull}) {
    lhj::Job j = make_job(h, 64 * 1024, LHJ_TUPLE_8, true, true, 10, 20);
    j.in_addr &= ~uint64_t(63);
    j.hash_const = hash_const;
    lhj::StimSpec spec;
    spec.dist = lhj::KeyDist::Zipf;
    spec.zipf_s = 1.0;
    spec.zipf_n = 1024;
    fill(h, j, spec);
    JobCase c = prepare(h, j, format("zipf 1.0 into 1024, constant 0x%016llx", (unsigned long long)hash_const));

    // Report the busiest bank under the low bits and under the fold
    std::vector<uint64_t> low(8, 0), folded(8, 0);
    for (size_t part = 0; part < c.expected.counts.size(); ++part) {
      low[part % 8] += c.expected.counts[part];
      folded[folded_bank(unsigned(part))] += c.expected.counts[part];
    }
    progress(format("busiest bank: %.1f%% under the low bits, %.1f%% under the fold",
                    100.0 * double(*std::max_element(low.begin(), low.end())) / double(j.length),
                    100.0 * double(*std::max_element(folded.begin(), folded.end())) / double(j.length)));

    RunOptions options;
    options.poll_interval = 256;
    run_one(h, c, options);
    uint64_t window = 0;
    const double rate = scatter_rate(h, c, &window);
    progress(format("scatter rate %.3f tuples per cycle (%u tuples in %llu cycles), target 2.0", rate, j.length,
                    (unsigned long long)window));
    if (rate < 2.0) h.fail(format("scatter rate %.3f tuples per cycle is below 2.0", rate));
  }
}

const RegisterTests registration{
    {"fold_consecutive", "4096 partitions with consecutive radix keys under the folded bank map",
     test_fold_consecutive},
    {"fold_neighbours", "partitions p and p + 1 in one bank, with held heads and partial tails",
     test_fold_neighbours},
    {"fold_zipf_step9", "hash-mode Zipf 1.0 into 1024 partitions with constants whose partition step is 9",
     test_fold_zipf_step9},
};

}  // namespace

}  // namespace tb
