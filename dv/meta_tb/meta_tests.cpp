// Metadata unit tests

#include "meta_tests.h"

#include <algorithm>
#include <cstdio>

namespace meta_tb {

namespace {

// End offsets of a job of random tuples, with a share of empty partitions
std::vector<uint32_t> random_ends(Random& random, unsigned bits, uint64_t tuples, double empty_share) {
  const unsigned partitions = 1u << bits;
  std::vector<uint64_t> counts(partitions, 0);
  std::vector<unsigned> used;
  for (unsigned part = 0; part < partitions; ++part)
    if (!random.chance(empty_share)) used.push_back(part);
  if (used.empty()) used.push_back(unsigned(random.below(partitions)));
  for (uint64_t tuple = 0; tuple < tuples; ++tuple) ++counts[used[random.below(used.size())]];
  std::vector<uint32_t> ends(partitions);
  uint64_t end = 0;
  for (unsigned part = 0; part < partitions; ++part) {
    end += counts[part];
    ends[part] = uint32_t(end);
  }
  return ends;
}

uint64_t random_meta_addr(Random& random) { return random.next() & 0xffffffffffc0ull & ((1ull << 47) - 1); }

void print_offsets(const char* label, const OffsetJob& job, const OffsetStats& stats) {
  std::printf(
      "  %s: %u bits, %llu lines, last line taken %llu cycles and done %llu cycles after the start, "
      "%llu cycles with an end offset refused\n",
      label, job.bits, (unsigned long long)stats.writes, (unsigned long long)stats.walk_length(),
      (unsigned long long)stats.phase_length(), (unsigned long long)stats.response_stalls);
  std::fflush(stdout);
}

void print_paged(const char* label, const PagedJob& job, const PagedStats& stats) {
  std::printf(
      "  %s: %u bits, page code %u, %zu lines, %llu pages taken, %llu closed, %llu headers, %llu directory lines, "
      "lines held %llu cycles, close queue peak %u\n",
      label, job.bits, job.page_code, job.lines.size(), (unsigned long long)stats.pages_taken,
      (unsigned long long)stats.closes, (unsigned long long)stats.headers, (unsigned long long)stats.directory_lines,
      (unsigned long long)stats.lines_held_cycles, stats.max_close_count);
  std::fflush(stdout);
}

// Hist never waits on the closed-page queue
void expect_no_close_stall(const PagedStats& stats) {
  if (stats.close_stall_cycles)
    throw TestFailure("the closed-page queue was full for " + std::to_string(stats.close_stall_cycles) +
                      " cycles of a closing line");
}

// Lines of 64-byte tuples sent round robin, so every partition closes its pages in the same round
std::vector<PagedLine> round_robin(unsigned partitions, size_t lines) {
  std::vector<PagedLine> result;
  for (size_t index = 0; index < lines; ++index) result.push_back({unsigned(index % partitions), 1});
  return result;
}

std::vector<PagedLine> random_lines(Random& random, unsigned bits, size_t lines, unsigned tuples_per_line) {
  const unsigned partitions = 1u << bits;
  const unsigned used = std::max(1u, unsigned(random.range(1, std::min(partitions, 64u))));
  std::vector<unsigned> parts;
  for (unsigned index = 0; index < used; ++index) parts.push_back(unsigned(random.below(partitions)));
  std::vector<PagedLine> result;
  for (size_t index = 0; index < lines; ++index)
    result.push_back({parts[random.below(parts.size())], unsigned(random.range(1, tuples_per_line))});
  return result;
}

// Counts and end offsets

void test_offsets_4096(MetaBench& bench, Random& random) {
  OffsetJob job;
  job.bits = 12;
  job.meta_addr = random_meta_addr(random);
  job.ends = random_ends(random, 12, 262144, 0.0);
  OffsetStats stats = bench.run_offsets(job);
  print_offsets("uniform, fixed 120-cycle responses", job, stats);
  std::printf("metadata phase at 4,096 partitions: %llu cycles to the last line, %llu cycles to done\n",
              (unsigned long long)stats.walk_length(), (unsigned long long)stats.phase_length());

  // With flush always ready, the walk must take an end offset in every cycle that hist offers one
  if (stats.response_stalls)
    throw TestFailure("the walk refused an offered end offset in " + std::to_string(stats.response_stalls) +
                      " cycles");
}

void test_offsets_bits(MetaBench& bench, Random& random) {
  for (unsigned bits = 1; bits <= 12; ++bits) {
    OffsetJob job;
    job.bits = bits;
    job.meta_addr = random_meta_addr(random);
    job.ends = random_ends(random, bits, random.range(0, 40000), random.unit() * 0.7);
    job.extra_latency = unsigned(random.below(4));
    job.response_gap = random.unit() * 0.3;
    job.write_ready = 0.5 + random.unit() * 0.5;
    job.response_latency = unsigned(random.range(1, 200));
    print_offsets("random", job, bench.run_offsets(job));
  }
}

void test_offsets_large(MetaBench& bench, Random& random) {
  // Counts that fill most of the 32-bit range
  for (unsigned bits : {1u, 4u, 12u}) {
    OffsetJob job;
    job.bits = bits;
    job.meta_addr = random_meta_addr(random);
    const unsigned partitions = 1u << bits;
    job.ends.resize(partitions);
    uint64_t end = 0;
    for (unsigned part = 0; part < partitions; ++part) {
      end += random.below((0xfffffff0ull - end) / (partitions - part) * 2 + 1) * random.below(2);
      end = std::min<uint64_t>(end, 0xffffffffull);
      job.ends[part] = uint32_t(end);
    }
    print_offsets("large counts", job, bench.run_offsets(job));
  }
}

void test_offsets_backpressure(MetaBench& bench, Random& random) {
  for (unsigned bits : {12u, 5u, 4u, 3u}) {
    OffsetJob job;
    job.bits = bits;
    job.meta_addr = random_meta_addr(random);
    job.ends = random_ends(random, bits, 20000, 0.2);
    job.extra_latency = 8;
    job.response_gap = 0.5;
    job.write_ready = 0.15;
    job.response_latency = 200;
    print_offsets("heavy backpressure", job, bench.run_offsets(job));
  }

  // Responses at full rate behind a slow write channel, so each pair waits for the one before
  OffsetJob slow;
  slow.bits = 12;
  slow.meta_addr = random_meta_addr(random);
  slow.ends = random_ends(random, 12, 100000, 0.0);
  slow.write_ready = 0.05;
  print_offsets("slow writes", slow, bench.run_offsets(slow));
}

void test_offsets_abort(MetaBench& bench, Random& random) {
  for (int writes : {1, 2, 3, 17, 200, 511}) {
    OffsetJob aborted;
    aborted.bits = 12;
    aborted.meta_addr = random_meta_addr(random);
    aborted.ends = random_ends(random, 12, 50000, 0.1);
    aborted.write_ready = 0.7;
    aborted.abort_after_writes = writes;
    bench.run_offsets(aborted);
    std::printf("  aborted after %d writes\n", writes);
    OffsetJob clean;
    clean.bits = unsigned(random.range(1, 12));
    clean.meta_addr = random_meta_addr(random);
    clean.ends = random_ends(random, clean.bits, 3000, 0.3);
    clean.write_ready = 0.8;
    print_offsets("after the abort", clean, bench.run_offsets(clean));
  }
}

// Page headers and directory

void test_paged_headers(MetaBench& bench, Random& random) {
  PagedJob job;
  job.bits = 4;
  job.meta_addr = random_meta_addr(random);
  job.lines = round_robin(16, 16 * 63 * 3 + 40);
  job.write_ready = 0.6;
  job.line_gap = 0.1;
  PagedStats stats = bench.run_paged(job);
  print_paged("round robin, 4 KB pages", job, stats);
  expect_no_close_stall(stats);
  if (stats.closes != 16 * 3) throw TestFailure("test setup: " + std::to_string(stats.closes) + " pages closed");
}

void test_paged_sizes(MetaBench& bench, Random& random) {
  for (unsigned code = 0; code <= 4; ++code) {
    PagedJob job;
    job.bits = unsigned(random.range(1, 12));
    job.page_code = code;
    job.meta_addr = random_meta_addr(random);
    job.lines = random_lines(random, job.bits, random.range(200, 6000), 8);
    job.write_ready = 0.3 + random.unit() * 0.7;
    job.line_gap = random.unit() * 0.5;
    job.state_gap = random.unit() * 0.5;
    job.address_latency = unsigned(random.range(1, 8));
    job.response_latency = unsigned(random.range(1, 200));
    PagedStats stats = bench.run_paged(job);
    print_paged("random", job, stats);
    expect_no_close_stall(stats);
  }
  for (unsigned bits : {1u, 2u}) {
    PagedJob job;
    job.bits = bits;
    job.meta_addr = random_meta_addr(random);
    job.lines = random_lines(random, bits, 300, 8);
    PagedStats stats = bench.run_paged(job);
    print_paged("short directory", job, stats);
    expect_no_close_stall(stats);
  }
  PagedJob empty;
  empty.bits = 6;
  empty.meta_addr = random_meta_addr(random);
  PagedStats stats = bench.run_paged(empty);
  print_paged("zero tuples", empty, stats);
}

// A full staging ring of closing lines waits for pages while the write channel is stalled. Pages
// come, the eight lines close their pages, and one write frees the slot that the line waiting at
// the hold takes, so its page closes too.
void test_paged_close_queue(MetaBench& bench, Random& random) {
  PagedJob job;
  job.bits = 4;
  job.meta_addr = random_meta_addr(random);
  job.lines = round_robin(16, 16 * 63 + 16 * 4);
  RingScript script;
  script.enabled = true;
  script.empty_after_lines = 16 * 63;
  script.refill_after_staged = kStageDepth;
  script.write_stall_entries = 1;
  PagedStats stats = bench.run_paged(job, script);
  print_paged("ring empty and writes stalled", job, stats);
  expect_no_close_stall(stats);
  std::printf("closed-page queue peak: %u of %u\n", stats.max_close_count, kCloseDepth);
  if (stats.max_close_count < kCloseDepth / 2)
    throw TestFailure("test setup: the closed-page queue peaked at " + std::to_string(stats.max_close_count));
}

void test_paged_stress(MetaBench& bench, Random& random) {
  unsigned peak = 0;
  for (unsigned round = 0; round < 6; ++round) {
    PagedJob job;
    job.bits = unsigned(random.range(3, 12));
    job.meta_addr = random_meta_addr(random);
    const unsigned partitions = std::min(1u << job.bits, 64u);
    job.lines = round_robin(partitions, partitions * 63 + partitions * unsigned(random.range(1, 3)));
    job.write_ready = 0.05 + random.unit() * 0.3;
    job.address_latency = unsigned(random.range(1, 12));
    job.response_latency = unsigned(random.range(40, 200));
    PagedStats stats = bench.run_paged(job);
    print_paged("closing rounds, slow writes", job, stats);
    expect_no_close_stall(stats);
    peak = std::max(peak, stats.max_close_count);
  }
  std::printf("closed-page queue peak: %u of %u\n", peak, kCloseDepth);
}

void test_paged_lines_held(MetaBench& bench, Random& random) {
  PagedJob job;
  job.bits = 5;
  job.meta_addr = random_meta_addr(random);
  job.lines = round_robin(32, 32 * 63 * 2 + 7);
  job.write_ready = 0.5;
  PagedStats stats = bench.run_paged(job);
  print_paged("lines behind headers", job, stats);
  expect_no_close_stall(stats);
  if (!stats.lines_held_cycles) throw TestFailure("test setup: no line was held back");
}

void test_paged_abort(MetaBench& bench, Random& random) {
  for (unsigned trial = 0; trial < 4; ++trial) {
    PagedJob aborted;
    aborted.bits = 4;
    aborted.meta_addr = random_meta_addr(random);
    aborted.lines = round_robin(16, 16 * 63 + 16 * 2);
    aborted.write_ready = 0.1;
    aborted.abort_after_lines = int64_t(16 * 63 + random.range(2, 12));
    PagedStats stats = bench.run_paged(aborted);
    print_paged("aborted", aborted, stats);
    if (stats.closes <= stats.headers)
      throw TestFailure("test setup: no header was waiting at the abort");
    PagedJob clean;
    clean.bits = unsigned(random.range(1, 8));
    clean.meta_addr = random_meta_addr(random);
    clean.lines = random_lines(random, clean.bits, 800, 8);
    clean.write_ready = 0.7;
    stats = bench.run_paged(clean);
    print_paged("after the abort", clean, stats);
    expect_no_close_stall(stats);
  }
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"offsets_4096", test_offsets_4096},
      {"offsets_bits", test_offsets_bits},
      {"offsets_large", test_offsets_large},
      {"offsets_backpressure", test_offsets_backpressure},
      {"offsets_abort", test_offsets_abort},
      {"paged_headers", test_paged_headers},
      {"paged_sizes", test_paged_sizes},
      {"paged_close_queue", test_paged_close_queue},
      {"paged_stress", test_paged_stress},
      {"paged_lines_held", test_paged_lines_held},
      {"paged_abort", test_paged_abort},
  };
  return cases;
}

}  // namespace meta_tb
