// Probe unit tests

#include "probe_tests.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <random>
#include <unordered_set>

namespace bp_probe_tb {

namespace {

// Keys of the build side and how probes pick from them
struct Shape {
  size_t build = 600;
  size_t probe = 400;
  double match = 0.6;
  unsigned copies_max = 1;
  double probe_repeat = 0.0;
};

Tuple random_tuple(Random& random) {
  Tuple tuple;
  for (uint64_t& lane : tuple) lane = random.next();
  return tuple;
}

// Put a key in lane 0, with random bytes above a 32-bit key
void set_key(Tuple& tuple, uint64_t key, bool key64, Random& random) {
  tuple[0] = key64 ? key : ((random.next() << 32) | (key & 0xffffffffull));
}

uint64_t random_key(Random& random, bool key64) { return key64 ? random.next() : (random.next() & 0xffffffffull); }

// Find a key whose bucket is the one asked for
uint64_t key_in_bucket(Random& random, const Config& config, uint32_t bucket) {
  for (;;) {
    uint64_t key = random_key(random, config.key64);
    if (bucket_of(key, config.bucket_bits) == bucket) return key;
  }
}

uint32_t random_table_number(Random& random) { return uint32_t(random.range(1, kTableNumberMask)); }

Workload make_workload(Random& random, const Config& config, const Shape& shape) {
  Workload workload;
  workload.config = config;
  std::vector<uint64_t> keys;
  while (workload.build.size() < shape.build) {
    uint64_t key = random_key(random, config.key64);
    keys.push_back(key);
    unsigned copies = unsigned(random.range(1, shape.copies_max));
    for (unsigned copy = 0; copy < copies && workload.build.size() < shape.build; ++copy) {
      Tuple tuple = random_tuple(random);
      set_key(tuple, key, config.key64, random);
      workload.build.push_back(tuple);
    }
  }
  std::shuffle(workload.build.begin(), workload.build.end(), std::mt19937_64(random.next()));
  for (size_t index = 0; index < shape.probe; ++index) {
    if (index && random.chance(shape.probe_repeat)) {
      workload.probe.push_back(workload.probe[random.below(index)]);
      continue;
    }
    Tuple tuple = random_tuple(random);
    uint64_t key = random.chance(shape.match) ? keys[random.below(keys.size())] : random_key(random, config.key64);

    // Give some missing 64-bit keys the low half of a build key
    if (config.key64 && random.chance(0.2)) {
      uint64_t near = keys[random.below(keys.size())];
      key = near ^ (random.range(1, 0xffffffffull) << 32);
    }
    set_key(tuple, key, config.key64, random);
    workload.probe.push_back(tuple);
  }
  return workload;
}

Traffic light_traffic() {
  Traffic traffic;
  traffic.beat_idle = 0.2;
  traffic.partial_beat = 0.1;
  traffic.token_stall = 0.2;
  traffic.stall_burst_max = 3;
  traffic.free_delay_max = 3;
  return traffic;
}

void run_size_pairs(ProbeBench& bench, Random& random, bool key64) {
  for (unsigned build_code = 0; build_code < 4; ++build_code) {
    for (unsigned probe_code = 0; probe_code < 4; ++probe_code) {
      Config config;
      config.build_code = build_code;
      config.probe_code = probe_code;
      config.key64 = key64;
      config.bucket_bits = unsigned(random.range(4, 12));
      config.table_number = random_table_number(random);
      Shape shape;
      shape.copies_max = 3;
      Traffic traffic = light_traffic();
      traffic.eager_emit = (build_code + probe_code) % 2 == 1;
      bench.run(make_workload(random, config, shape), traffic);
    }
  }
}

void test_size_pairs_key64(ProbeBench& bench, Random& random) { run_size_pairs(bench, random, true); }

void test_size_pairs_key32(ProbeBench& bench, Random& random) { run_size_pairs(bench, random, false); }

// One bucket of hundreds of nodes among short chains
void test_long_chains(ProbeBench& bench, Random& random) {
  for (unsigned round = 0; round < 2; ++round) {
    Config config;
    config.build_code = unsigned(random.below(3));
    config.probe_code = unsigned(random.below(4));
    config.key64 = round == 0;
    config.bucket_bits = 10;
    config.table_number = random_table_number(random);
    Workload workload = make_workload(random, config, Shape{800, 300, 0.5, 2, 0.0});

    // Fill one bucket with distinct and repeated keys, some probed
    uint32_t hot = uint32_t(random.below(1u << config.bucket_bits));
    std::vector<uint64_t> hot_keys;
    for (unsigned index = 0; index < 60; ++index) hot_keys.push_back(key_in_bucket(random, config, hot));
    for (unsigned index = 0; index < 400; ++index) {
      Tuple tuple = random_tuple(random);
      set_key(tuple, hot_keys[random.below(hot_keys.size())], config.key64, random);
      workload.build.insert(workload.build.begin() + random.below(workload.build.size() + 1), tuple);
    }
    for (unsigned index = 0; index < 150; ++index) {
      Tuple tuple = random_tuple(random);
      uint64_t key = random.chance(0.7) ? hot_keys[random.below(hot_keys.size())] : key_in_bucket(random, config, hot);
      set_key(tuple, key, config.key64, random);
      workload.probe.insert(workload.probe.begin() + random.below(workload.probe.size() + 1), tuple);
    }
    bench.run(workload, light_traffic());
  }
}

// Few keys, each many times on both sides
void test_duplicates(ProbeBench& bench, Random& random) {
  for (unsigned round = 0; round < 2; ++round) {
    Config config;
    config.build_code = unsigned(random.below(4));
    config.probe_code = unsigned(random.below(4));
    config.key64 = round == 1;
    config.bucket_bits = unsigned(random.range(3, 8));
    config.table_number = random_table_number(random);
    bench.run(make_workload(random, config, Shape{1000, 500, 0.9, 25, 0.3}), light_traffic());
  }
}

// Chains whose nodes all sit in one bank, so many walks wait on that bank
void test_bank_conflicts(ProbeBench& bench, Random& random) {
  Config config;
  config.build_code = 3;
  config.probe_code = unsigned(random.below(4));
  config.key64 = true;
  config.bucket_bits = 9;
  config.table_number = random_table_number(random);

  // Node n of 64-byte tuples sits in bank n mod 16, so bucket b gets the
  // nodes of one bank only
  std::vector<std::vector<uint64_t>> keys(kBanks);
  for (unsigned bank = 0; bank < kBanks; ++bank) {
    for (unsigned index = 0; index < 6; ++index) {
      keys[bank].push_back(key_in_bucket(random, config, uint32_t(bank * 2 + (index & 1))));
    }
  }
  Workload workload;
  workload.config = config;
  for (unsigned index = 0; index < 1600; ++index) {
    unsigned bank = index % kBanks;
    Tuple tuple = random_tuple(random);
    set_key(tuple, keys[bank][random.below(keys[bank].size())], true, random);
    workload.build.push_back(tuple);
  }
  for (unsigned index = 0; index < 500; ++index) {
    unsigned bank = random.chance(0.6) ? 0 : unsigned(random.below(kBanks));
    Tuple tuple = random_tuple(random);
    uint64_t key = random.chance(0.8) ? keys[bank][random.below(keys[bank].size())] : random_key(random, true);
    set_key(tuple, key, true, random);
    workload.probe.push_back(tuple);
  }
  Traffic traffic = light_traffic();
  traffic.token_stall = 0.05;
  bench.run(workload, traffic);
}

// A build side past the node capacity, so the tail flags its buckets
void test_flagged_buckets(ProbeBench& bench, Random& random) {
  for (unsigned round = 0; round < 2; ++round) {
    Config config;
    config.build_code = 3;
    config.probe_code = unsigned(random.below(4));
    config.key64 = round == 0;
    config.bucket_bits = unsigned(random.range(10, 13));
    config.table_number = random_table_number(random);
    size_t capacity = kNodeStoreBytes / 64;
    bench.run(make_workload(random, config, Shape{capacity + 700, 600, 0.7, 2, 0.1}), light_traffic());
  }
}

// Long stalls on both token ports and late returns
void test_backpressure(ProbeBench& bench, Random& random) {
  for (unsigned round = 0; round < 3; ++round) {
    Config config;
    config.build_code = unsigned(random.below(4));
    config.probe_code = unsigned(random.below(4));
    config.key64 = random.chance(0.5);
    config.bucket_bits = unsigned(random.range(5, 11));
    config.table_number = random_table_number(random);
    Traffic traffic;
    traffic.beat_idle = 0.1;
    traffic.partial_beat = 0.2;
    traffic.token_stall = 0.3;
    traffic.stall_burst_max = 40;
    traffic.free_delay_max = 30;
    traffic.eager_emit = round == 1;
    bench.run(make_workload(random, config, Shape{700, 600, 0.8, 4, 0.1}), traffic);
  }
}

// An abort in the middle of the walks, then a clean run on a new table
void test_abort_then_clean(ProbeBench& bench, Random& random) {
  for (unsigned round = 0; round < 3; ++round) {
    Config config;
    config.build_code = unsigned(random.below(4));
    config.probe_code = unsigned(random.below(4));
    config.key64 = random.chance(0.5);
    config.bucket_bits = 6;
    config.table_number = random_table_number(random);
    Traffic traffic = light_traffic();
    traffic.token_stall = 0.4;
    traffic.stall_burst_max = 10;
    bench.run_until_abort(make_workload(random, config, Shape{900, 800, 0.9, 8, 0.0}), traffic,
                          random.range(5, 200));
    config.table_number = random_table_number(random);
    config.build_code = unsigned(random.below(4));
    config.probe_code = unsigned(random.below(4));
    bench.run(make_workload(random, config, Shape{500, 400, 0.7, 3, 0.1}), light_traffic());
  }
}

// A reset in the middle of the walks, then a run from the first cycle after it
void test_reset_then_clean(ProbeBench& bench, Random& random) {
  for (unsigned round = 0; round < 3; ++round) {
    Config config;
    config.build_code = unsigned(random.below(4));
    config.probe_code = unsigned(random.below(4));
    config.key64 = random.chance(0.5);
    config.bucket_bits = 6;
    config.table_number = random_table_number(random);
    Traffic traffic = light_traffic();
    traffic.token_stall = 0.4;
    traffic.stall_burst_max = 10;
    bench.run_until_reset(make_workload(random, config, Shape{900, 800, 0.9, 8, 0.0}), traffic,
                          random.range(5, 200));
    config.table_number = random_table_number(random);
    config.build_code = unsigned(random.below(4));
    config.probe_code = unsigned(random.below(4));
    bench.run(make_workload(random, config, Shape{500, 400, 0.7, 3, 0.1}), light_traffic());
  }
}

// Random configurations and traffic
void test_random(ProbeBench& bench, Random& random) {
  for (unsigned round = 0; round < 6; ++round) {
    Config config;
    config.build_code = unsigned(random.below(4));
    config.probe_code = unsigned(random.below(4));
    config.key64 = random.chance(0.5);
    config.bucket_bits = unsigned(random.range(1, 15));
    config.table_number = random_table_number(random);
    Shape shape;
    shape.build = random.range(1, 1500);
    shape.probe = random.range(1, 800);
    shape.match = random.unit();
    shape.copies_max = unsigned(random.range(1, 6));
    shape.probe_repeat = random.unit() * 0.3;
    Traffic traffic;
    traffic.beat_idle = random.unit() * 0.5;
    traffic.partial_beat = random.unit() * 0.5;
    traffic.token_stall = random.unit() * 0.5;
    traffic.stall_burst_max = unsigned(random.range(1, 20));
    traffic.free_delay_max = unsigned(random.range(0, 10));
    traffic.eager_emit = random.chance(0.5);
    bench.run(make_workload(random, config, shape), traffic);
  }
}

// Rate runs: 16,384 8-byte build tuples with unique keys in 2^15 buckets,
// 262,144 8-byte probes, no backpressure
Workload rate_workload(Random& random, bool matching) {
  Config config;
  config.build_code = 0;
  config.probe_code = 0;
  config.key64 = true;
  config.bucket_bits = 15;
  config.table_number = random_table_number(random);
  Workload workload;
  workload.config = config;
  std::vector<uint64_t> keys;
  std::unordered_set<uint64_t> used;
  while (keys.size() < 16384) {
    uint64_t key = random.next();
    if (used.insert(key).second) keys.push_back(key);
  }
  for (uint64_t key : keys) {
    Tuple tuple{};
    tuple[0] = key;
    workload.build.push_back(tuple);
  }
  for (size_t index = 0; index < 262144; ++index) {
    Tuple tuple{};
    if (matching) {
      tuple[0] = keys[random.below(keys.size())];
    } else {
      do tuple[0] = random.next();
      while (used.count(tuple[0]));
    }
    workload.probe.push_back(tuple);
  }
  return workload;
}

void test_rate_j2(ProbeBench& bench, Random& random) {
  Traffic traffic;
  traffic.eager_emit = true;
  RunStats stats = bench.run(rate_workload(random, true), traffic);
  double rate = stats.matches_per_cycle();
  std::printf("J2: %" PRIu64 " matches in %" PRIu64 " cycles, %.3f matches per cycle (target 1.8)\n", stats.matches,
              stats.span(), rate);
  if (rate < 1.8) throw TestFailure("J2 rate " + std::to_string(rate) + " is below 1.8 matches per cycle");
}

void test_rate_j3(ProbeBench& bench, Random& random) {
  Traffic traffic;
  traffic.eager_emit = true;
  RunStats stats = bench.run(rate_workload(random, false), traffic);
  double rate = stats.probes_per_cycle();
  std::printf("J3: %" PRIu64 " probe tuples in %" PRIu64 " cycles, %.3f probe tuples per cycle (target 3.4)\n",
              stats.probes, stats.span(), rate);
  if (stats.matches != 0) throw TestFailure("J3 probes matched");
  if (rate < 3.4) throw TestFailure("J3 rate " + std::to_string(rate) + " is below 3.4 probe tuples per cycle");
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"size_pairs_key64", test_size_pairs_key64},
      {"size_pairs_key32", test_size_pairs_key32},
      {"long_chains", test_long_chains},
      {"duplicates", test_duplicates},
      {"bank_conflicts", test_bank_conflicts},
      {"flagged_buckets", test_flagged_buckets},
      {"backpressure", test_backpressure},
      {"abort_then_clean", test_abort_then_clean},
      {"reset_then_clean", test_reset_then_clean},
      {"random", test_random},
      {"rate_j2", test_rate_j2},
      {"rate_j3", test_rate_j3},
  };
  return cases;
}

}  // namespace bp_probe_tb
