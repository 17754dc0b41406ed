// Build and table unit tests

#include "bp_build_tests.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <numeric>
#include <string>

namespace bp_build_tb {

namespace {

constexpr double kTargetJ1 = 3.4;
constexpr uint64_t kHashConstant = 0x9e3779b97f4a7c15ull;

using BucketOf = std::function<uint32_t(size_t index)>;

std::vector<Tuple> make_tuples(Random& random, size_t count, unsigned size, const BucketOf& bucket_of) {
  std::vector<Tuple> tuples(count);
  for (size_t index = 0; index < count; ++index) {
    tuples[index].bytes.resize(tuple_bytes(size));
    for (uint8_t& byte : tuples[index].bytes) byte = uint8_t(random.next());
    tuples[index].bucket = bucket_of(index);
  }
  return tuples;
}

BucketOf uniform(Random& random, unsigned bits) {
  return [&random, bits](size_t) { return uint32_t(random.below(1u << bits)); };
}

BuildStats build_and_check(BuildBench& bench, const BuildJob& job) {
  BuildStats stats = bench.build(job);
  std::printf("build %s: done %llu cycles after the first beat, %llu stall cycles\n", job.label.c_str(),
              (unsigned long long)(stats.done_cycle - stats.first_cycle), (unsigned long long)stats.stall_cycles);
  bench.check(job, bench.read_table());
  return stats;
}

BuildJob job_of(unsigned size, uint32_t number, std::vector<Tuple> tuples, const std::string& label) {
  BuildJob job;
  job.size = size;
  job.table_number = number;
  job.tuples = std::move(tuples);
  job.label = label;
  return job;
}

// Small job of 8-byte tuples
void test_smoke(BuildBench& bench, Random& random) {
  bench.sweep();
  build_and_check(bench, job_of(0, 1, make_tuples(random, 100, 0, uniform(random, 6)), "smoke"));
}

// Random jobs of one tuple size, with short beats and gaps
void run_sizes(BuildBench& bench, Random& random, unsigned size) {
  bench.sweep();
  for (uint32_t number = 1; number <= 4; ++number) {
    unsigned bits = unsigned(random.range(1, kBucketBitsMax));
    size_t count = size_t(random.range(1, 3000));
    BuildJob job = job_of(size, number, make_tuples(random, count, size, uniform(random, bits)),
                          "size " + std::to_string(tuple_bytes(size)) + " bits " + std::to_string(bits));
    job.short_beat = random.unit() * 0.5;
    job.gap = random.unit() * 0.5;
    build_and_check(bench, job);
  }
}

void test_size_8(BuildBench& bench, Random& random) { run_sizes(bench, random, 0); }
void test_size_16(BuildBench& bench, Random& random) { run_sizes(bench, random, 1); }
void test_size_32(BuildBench& bench, Random& random) { run_sizes(bench, random, 2); }
void test_size_64(BuildBench& bench, Random& random) { run_sizes(bench, random, 3); }

// Every bucket width, one table number each and no sweep between them
void test_bits_sweep(BuildBench& bench, Random& random) {
  bench.sweep();
  for (unsigned bits = 1; bits <= kBucketBitsMax; ++bits) {
    unsigned size = unsigned(random.below(4));
    BuildJob job = job_of(size, bits, make_tuples(random, 1500, size, uniform(random, bits)),
                          "bits " + std::to_string(bits));
    job.short_beat = 0.1;
    build_and_check(bench, job);
  }
}

// Few buckets, so most lanes of a beat share one
void test_same_bucket(BuildBench& bench, Random& random) {
  bench.sweep();
  uint32_t number = 1;
  for (unsigned size = 0; size < 4; ++size) {
    for (unsigned bits = 1; bits <= 2; ++bits) {
      BuildJob job = job_of(size, number++, make_tuples(random, 2500, size, uniform(random, bits)),
                            "same bucket, bits " + std::to_string(bits));
      job.short_beat = 0.1;
      build_and_check(bench, job);
    }
    uint32_t only = uint32_t(random.below(1u << kBucketBitsMax));
    build_and_check(bench, job_of(size, number++, make_tuples(random, 2000, size, [only](size_t) { return only; }),
                                  "one bucket"));
  }
}

// Buckets of one head bank, in runs of one bucket and in mixes of rows
void test_same_bank(BuildBench& bench, Random& random) {
  bench.sweep();
  uint32_t number = 1;
  for (unsigned size = 0; size < 4; ++size) {
    uint32_t bank = uint32_t(random.below(16));
    build_and_check(bench, job_of(size, number++, make_tuples(random, 3000, size, [&random, bank](size_t) {
                                    return uint32_t(random.below(2048) << 4) | bank;
                                  }),
                                  "one bank, any row"));
    uint32_t rows[3] = {uint32_t(random.below(2048)), uint32_t(random.below(2048)), uint32_t(random.below(2048))};
    build_and_check(bench, job_of(size, number++, make_tuples(random, 3000, size, [&random, bank, rows](size_t) {
                                    return (rows[random.below(3)] << 4) | bank;
                                  }),
                                  "one bank, three rows"));
    // Alternate two buckets of one bank beat by beat, so that each head read
    // comes before the write of the one ahead of it
    uint32_t first = (rows[0] << 4) | bank;
    uint32_t second = (rows[1] << 4) | bank;
    unsigned per_beat = std::max(1u, 4u / (tuple_bytes(size) / 8));
    build_and_check(bench, job_of(size, number++, make_tuples(random, 2000, size, [=](size_t index) {
                                    return ((index / per_beat) % 2) ? second : first;
                                  }),
                                  "two buckets, alternating beats"));
  }
}

// Long gaps and many short beats
void test_backpressure(BuildBench& bench, Random& random) {
  bench.sweep();
  for (uint32_t number = 1; number <= 4; ++number) {
    unsigned size = number - 1;
    BuildJob job = job_of(size, number, make_tuples(random, 2000, size, uniform(random, 4 + number)),
                          "gaps, size " + std::to_string(tuple_bytes(size)));
    job.gap = 0.7;
    job.short_beat = 0.5;
    build_and_check(bench, job);
  }
}

// Node capacity: N = C - 1, C, C + 1 and 2.5 C, the tail only flagging its bucket
void run_capacity(BuildBench& bench, Random& random, unsigned size) {
  bench.sweep();
  size_t capacity = node_capacity(size);
  size_t counts[4] = {capacity - 1, capacity, capacity + 1, capacity * 5 / 2};
  for (uint32_t index = 0; index < 4; ++index) {
    unsigned bits = index == 3 ? 15 : 12;
    BuildJob job = job_of(size, index + 1, make_tuples(random, counts[index], size, uniform(random, bits)),
                          "capacity, " + std::to_string(counts[index]) + " tuples");
    job.short_beat = 0.05;
    job.gap = 0.05;
    build_and_check(bench, job);
  }
}

void test_capacity_8(BuildBench& bench, Random& random) { run_capacity(bench, random, 0); }
void test_capacity_16(BuildBench& bench, Random& random) { run_capacity(bench, random, 1); }
void test_capacity_32(BuildBench& bench, Random& random) { run_capacity(bench, random, 2); }
void test_capacity_64(BuildBench& bench, Random& random) { run_capacity(bench, random, 3); }

// Sweep a table that starts from random contents
// The list runs this test with random initial values, and it fails when the
// head table starts all zero, because the sweep would then show nothing.
void test_sweep_random(BuildBench& bench, Random& random) {
  TableImage before = bench.read_table();
  size_t nonzero = 0;
  for (const HeadEntry& entry : before.heads) nonzero += !entry.zero();
  std::printf("sweep: %zu of %zu head entries are not zero before the sweep\n", nonzero, before.heads.size());
  if (nonzero < before.heads.size() / 2) throw TestFailure("the head table did not start from random contents");

  uint64_t cycles = bench.sweep();
  std::printf("sweep: done after %llu cycles\n", (unsigned long long)cycles);
  if (cycles < kHeadRows || cycles > kHeadRows + 8) {
    throw TestFailure("the sweep took " + std::to_string(cycles) + " cycles");
  }
  TableImage after = bench.read_table();
  for (size_t bucket = 0; bucket < after.heads.size(); ++bucket) {
    if (!after.heads[bucket].zero()) {
      throw TestFailure("head entry of bucket " + std::to_string(bucket) + " is not zero after the sweep");
    }
  }
  BuildJob job = job_of(0, 1, make_tuples(random, 6000, 0, uniform(random, 15)), "after the sweep");
  job.short_beat = 0.1;
  build_and_check(bench, job);
}

// Build over the entries of an older table number without a sweep
void test_stale_number(BuildBench& bench, Random& random) {
  bench.sweep();
  BuildJob old_job = job_of(0, 9, make_tuples(random, 20000, 0, uniform(random, 15)), "table number 9");
  build_and_check(bench, old_job);
  for (unsigned size = 0; size < 4; ++size) {
    BuildJob job = job_of(size, 10 + size, make_tuples(random, 3000, size, uniform(random, 15)),
                          "table number " + std::to_string(10 + size) + " over older entries");
    job.short_beat = 0.1;
    build_and_check(bench, job);
  }
}

// Abort in mid-build, then build again with the next table number
void test_abort(BuildBench& bench, Random& random) {
  bench.sweep();
  for (unsigned size = 0; size < 4; ++size) {
    BuildJob aborted = job_of(size, 2 * size + 1, make_tuples(random, 4000, size, uniform(random, 10)), "aborted");
    bench.build_and_abort(aborted, unsigned(random.range(1, 200)));
    BuildJob job = job_of(size, 2 * size + 2, make_tuples(random, 3000, size, uniform(random, 10)), "after an abort");
    job.short_beat = 0.1;
    build_and_check(bench, job);
  }
}

// Reset in mid-build, sweep in the first cycle after it, then build again
void test_reset(BuildBench& bench, Random& random) {
  bench.sweep();
  for (unsigned size = 0; size < 4; ++size) {
    BuildJob stopped = job_of(size, 1, make_tuples(random, 4000, size, uniform(random, 12)), "stopped by a reset");
    bench.build_and_reset(stopped, unsigned(random.range(1, 300)));
    uint64_t cycles = bench.sweep();
    if (cycles != kHeadRows) throw TestFailure("the sweep after the reset took " + std::to_string(cycles) + " cycles");
    BuildJob job = job_of(size, 1, make_tuples(random, 3000, size, uniform(random, 12)), "after a reset");
    job.short_beat = 0.1;
    build_and_check(bench, job);
  }
}

// J1: 32,768 8-byte tuples with unique keys into 2^15 buckets at full input rate
void run_j1(BuildBench& bench, Random& random, bool hash) {
  bench.sweep();
  const size_t count = node_capacity(0);
  std::vector<uint64_t> keys(count);
  if (hash) {
    for (size_t index = 0; index < count; ++index) keys[index] = random.next();
    std::sort(keys.begin(), keys.end());
    keys.erase(std::unique(keys.begin(), keys.end()), keys.end());
    while (keys.size() < count) keys.push_back(random.next());
  } else {
    std::iota(keys.begin(), keys.end(), 0);
    for (size_t index = count - 1; index > 0; --index) std::swap(keys[index], keys[random.below(index + 1)]);
    for (uint64_t& key : keys) key |= random.next() << kBucketBitsMax;
  }
  std::vector<Tuple> tuples(count);
  for (size_t index = 0; index < count; ++index) {
    uint64_t key = keys[index];
    tuples[index].bytes.resize(8);
    for (unsigned byte = 0; byte < 8; ++byte) tuples[index].bytes[byte] = uint8_t(key >> (8 * byte));
    tuples[index].bucket = hash ? uint32_t((key * kHashConstant) >> (64 - kBucketBitsMax))
                                : uint32_t(key & ((1u << kBucketBitsMax) - 1));
  }
  BuildJob job = job_of(0, 1, std::move(tuples), hash ? "J1 multiply-shift" : "J1 radix");
  BuildStats stats = build_and_check(bench, job);
  double rate = stats.tuples_per_cycle(count);
  std::printf("J1 build rate (%s): %.3f tuples per cycle over %llu cycles, target %.1f\n",
              hash ? "multiply-shift" : "radix", rate, (unsigned long long)(stats.done_cycle - stats.first_cycle),
              kTargetJ1);
  if (rate < kTargetJ1) throw TestFailure("J1 build rate " + std::to_string(rate) + " is below the target");
}

void test_j1_hash(BuildBench& bench, Random& random) { run_j1(bench, random, true); }
void test_j1_radix(BuildBench& bench, Random& random) { run_j1(bench, random, false); }

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"smoke", test_smoke},
      {"size_8", test_size_8},
      {"size_16", test_size_16},
      {"size_32", test_size_32},
      {"size_64", test_size_64},
      {"bits_sweep", test_bits_sweep},
      {"same_bucket", test_same_bucket},
      {"same_bank", test_same_bank},
      {"backpressure", test_backpressure},
      {"capacity_8", test_capacity_8},
      {"capacity_16", test_capacity_16},
      {"capacity_32", test_capacity_32},
      {"capacity_64", test_capacity_64},
      {"sweep_random", test_sweep_random},
      {"stale_number", test_stale_number},
      {"abort", test_abort},
      {"reset", test_reset},
      {"j1_hash", test_j1_hash},
      {"j1_radix", test_j1_radix},
  };
  return cases;
}

}  // namespace bp_build_tb
