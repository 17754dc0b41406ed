// Emit unit tests

#include "bp_emit_tests.h"

#include <algorithm>
#include <cstdio>
#include <string>

namespace bp_emit_tb {

namespace {

constexpr unsigned kSizes[] = {8, 16, 32, 64};

unsigned random_size(Random& random) { return kSizes[random.below(4)]; }

Traffic free_traffic() {
  Traffic traffic;
  traffic.token_idle = 0.0;
  traffic.alloc_idle = 0.0;
  traffic.ready_drop = 0.0;
  traffic.stall_chance = 0.0;
  traffic.stall_max = 0;
  return traffic;
}

Traffic heavy_traffic() {
  Traffic traffic;
  traffic.token_idle = 0.3;
  traffic.alloc_idle = 0.3;
  traffic.ready_drop = 0.6;
  traffic.stall_chance = 0.005;
  traffic.stall_max = 1000;
  return traffic;
}

// One match per probe tuple, so the job has exactly rounds * probes results
JobSpec counted_job(Random& random, const char* label) {
  JobSpec spec;
  spec.build_bytes = random_size(random);
  spec.probe_bytes = random_size(random);
  spec.rounds = unsigned(random.range(1, 2));
  spec.probes = unsigned(random.range(100, 300));
  spec.mix.match_min = 1;
  spec.mix.match_max = 1;
  spec.label = label;
  return spec;
}

unsigned record_bytes(const JobSpec& spec) { return 2 * std::max(spec.build_bytes, spec.probe_bytes); }

// Run every token kind at one pair of tuple sizes
template <unsigned Build, unsigned Probe>
void size_pair(EmitBench& bench, Random& random) {
  JobSpec spec;
  spec.build_bytes = Build;
  spec.probe_bytes = Probe;
  spec.rounds = 2;
  spec.probes = 300;
  spec.label = "sizes";
  bench.run_job(spec);
  spec.rounds = 1;
  spec.traffic = heavy_traffic();
  spec.mix.defer_chance = random.unit();
  spec.label = "sizes under backpressure";
  bench.run_job(spec);
}

void capacity_zero(EmitBench& bench, Random& random) {
  for (unsigned job = 0; job < 3; ++job) {
    JobSpec spec = counted_job(random, "capacity zero");
    spec.capacity = job == 0 ? 0 : random.below(record_bytes(spec));
    JobResult result = bench.run_job(spec);
    if (result.written != 0) throw TestFailure("records written with no capacity");
  }
}

// Leave the last written record inside a line
void capacity_partial_line(EmitBench& bench, Random& random) {
  for (unsigned job = 0; job < 3; ++job) {
    JobSpec spec = counted_job(random, "capacity ending inside a line");
    while (record_bytes(spec) >= 64) spec.build_bytes = spec.probe_bytes = random_size(random);
    unsigned size = record_bytes(spec);
    uint64_t total = uint64_t(spec.rounds) * spec.probes;
    uint64_t limit = random.range(1, total - 1);
    while ((limit * size) % 64 == 0) --limit;
    spec.capacity = limit * size + random.below(size);
    JobResult result = bench.run_job(spec);
    if (result.written != limit) throw TestFailure("wrong number of records written");
  }
}

// End the written records on a line boundary
void capacity_partial_aligned(EmitBench& bench, Random& random) {
  for (unsigned job = 0; job < 3; ++job) {
    JobSpec spec = counted_job(random, "capacity ending on a line");
    unsigned size = record_bytes(spec);
    uint64_t total = uint64_t(spec.rounds) * spec.probes;
    uint64_t per_line = size >= 64 ? 1 : 64 / size;
    uint64_t limit = per_line * random.range(1, (total - 1) / per_line);
    spec.capacity = limit * size + random.below(size);
    JobResult result = bench.run_job(spec);
    if (result.written != limit) throw TestFailure("wrong number of records written");
  }
}

// Capacity of exactly the results, and one record short
void capacity_edges(EmitBench& bench, Random& random) {
  for (unsigned job = 0; job < 4; ++job) {
    JobSpec spec = counted_job(random, "capacity at the edge");
    if (job < 2) spec.build_bytes = 64;
    uint64_t total = uint64_t(spec.rounds) * spec.probes;
    uint64_t limit = total - (job % 2);
    spec.capacity = limit * record_bytes(spec);
    JobResult result = bench.run_job(spec);
    if (result.written != limit) throw TestFailure("wrong number of records written");
  }
}

void deferred_only(EmitBench& bench, Random& random) {
  for (unsigned job = 0; job < 4; ++job) {
    JobSpec spec;
    spec.build_bytes = random_size(random);
    spec.probe_bytes = kSizes[job];
    spec.rounds = 3;
    spec.probes = unsigned(random.range(1, 200));
    spec.mix.defer_chance = 1.0;
    spec.mix.match_max = 0;
    spec.label = "deferred only";
    bench.run_job(spec);
  }
}

void retire_heavy(EmitBench& bench, Random& random) {
  JobSpec spec;
  spec.build_bytes = random_size(random);
  spec.probe_bytes = random_size(random);
  spec.rounds = 2;
  spec.probes = 500;
  spec.mix.retire_chance = 0.9;
  spec.mix.match_max = 1;
  spec.label = "mostly retire tokens";
  bench.run_job(spec);
}

void backpressure(EmitBench& bench, Random& random) {
  for (unsigned job = 0; job < 2; ++job) {
    JobSpec spec;
    spec.build_bytes = random_size(random);
    spec.probe_bytes = random_size(random);
    spec.rounds = 2;
    spec.probes = 400;
    spec.traffic = heavy_traffic();
    spec.mix.defer_chance = 0.5;
    spec.label = "heavy backpressure";
    bench.run_job(spec);
  }
}

// Run jobs of random shape back to back
void random_jobs(EmitBench& bench, Random& random) {
  for (unsigned job = 0; job < 6; ++job) {
    JobSpec spec;
    spec.build_bytes = random_size(random);
    spec.probe_bytes = random_size(random);
    spec.rounds = unsigned(random.range(1, 3));
    spec.probes = unsigned(random.range(1, 300));
    spec.mix.defer_chance = random.unit();
    spec.mix.match_max = unsigned(random.range(0, 4));
    spec.mix.retire_chance = random.unit();
    spec.traffic.token_idle = random.unit() * 0.5;
    spec.traffic.ready_drop = random.unit() * 0.7;
    if (random.chance(0.5)) spec.capacity = random.below(uint64_t(spec.probes) * 64 * 4);
    spec.label = "random job " + std::to_string(job);
    bench.run_job(spec);
  }
}

// Abort in mid-round, then run a clean job
void abort_mid(EmitBench& bench, Random& random) {
  for (unsigned job = 0; job < 3; ++job) {
    JobSpec spec;
    spec.build_bytes = random_size(random);
    spec.probe_bytes = random_size(random);
    spec.rounds = 1;
    spec.probes = 400;
    spec.mix.defer_chance = 0.4;
    spec.traffic.ready_drop = 0.5;
    spec.label = "aborted";
    bench.abort_job(spec, 0.2 + 0.6 * random.unit());
    spec.label = "after the abort";
    spec.rounds = 2;
    spec.probes = 200;
    bench.run_job(spec);
  }
}

// Reset in mid-round, then start a clean job in the first cycle after reset
void reset_mid(EmitBench& bench, Random& random) {
  for (unsigned job = 0; job < 3; ++job) {
    JobSpec spec;
    spec.build_bytes = random_size(random);
    spec.probe_bytes = random_size(random);
    spec.rounds = 1;
    spec.probes = 400;
    spec.mix.defer_chance = 0.4;
    spec.traffic.ready_drop = 0.5;
    spec.label = "reset";
    bench.reset_job(spec, 0.2 + 0.6 * random.unit());
    spec.label = "after the reset";
    spec.rounds = 2;
    spec.probes = 200;
    bench.run_job(spec);
  }
}

// Measure the record rate with no gaps and no backpressure
void measure_rate(EmitBench& bench, unsigned tuple_bytes, double target) {
  JobSpec spec;
  spec.build_bytes = tuple_bytes;
  spec.probe_bytes = tuple_bytes;
  spec.rounds = 1;
  spec.probes = 20000;
  spec.mix.defer_chance = 0.0;
  spec.mix.match_min = 1;
  spec.mix.match_max = 1;
  spec.mix.retire_chance = 0.0;
  spec.traffic = free_traffic();
  spec.label = "rate";
  JobResult result = bench.run_job(spec);
  double rate = result.records_per_cycle();
  std::printf("record rate %u+%u: %.3f records per cycle (%llu records in %llu cycles), target %.3f\n", tuple_bytes,
              tuple_bytes, rate, (unsigned long long)result.matches,
              (unsigned long long)(result.last_take - result.first_take + 1), target);
  if (rate < target) throw TestFailure("record rate below its target");
}

// Two records of 16 bytes a cycle fill the 32-byte write port
void rate_8_8(EmitBench& bench, Random&) { measure_rate(bench, 8, 1.8); }

// Records of 128 bytes at 90% of one line a cycle
void rate_64_64(EmitBench& bench, Random&) { measure_rate(bench, 64, 0.45); }

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"size_8_8", size_pair<8, 8>},
      {"size_8_16", size_pair<8, 16>},
      {"size_8_32", size_pair<8, 32>},
      {"size_8_64", size_pair<8, 64>},
      {"size_16_8", size_pair<16, 8>},
      {"size_16_16", size_pair<16, 16>},
      {"size_16_32", size_pair<16, 32>},
      {"size_16_64", size_pair<16, 64>},
      {"size_32_8", size_pair<32, 8>},
      {"size_32_16", size_pair<32, 16>},
      {"size_32_32", size_pair<32, 32>},
      {"size_32_64", size_pair<32, 64>},
      {"size_64_8", size_pair<64, 8>},
      {"size_64_16", size_pair<64, 16>},
      {"size_64_32", size_pair<64, 32>},
      {"size_64_64", size_pair<64, 64>},
      {"capacity_zero", capacity_zero},
      {"capacity_partial_line", capacity_partial_line},
      {"capacity_partial_aligned", capacity_partial_aligned},
      {"capacity_edges", capacity_edges},
      {"deferred_only", deferred_only},
      {"retire_heavy", retire_heavy},
      {"backpressure", backpressure},
      {"random_jobs", random_jobs},
      {"abort_mid", abort_mid},
      {"reset_mid", reset_mid},
      {"rate_8_8", rate_8_8},
      {"rate_64_64", rate_64_64},
  };
  return cases;
}

}  // namespace bp_emit_tb
