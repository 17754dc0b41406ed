// Fill unit tests

#include "fill_tests.h"

#include <algorithm>
#include <cstdio>

namespace fill_tb {

namespace {

// Traffic presets
Traffic free_traffic() { return Traffic(); }

Traffic light_traffic() {
  Traffic traffic;
  traffic.input_idle = 0.1;
  traffic.slot_idle = 0.1;
  traffic.ready_drop = 0.1;
  return traffic;
}

Traffic heavy_traffic() {
  Traffic traffic;
  traffic.input_idle = 0.3;
  traffic.slot_idle = 0.3;
  traffic.ready_drop = 0.5;
  traffic.stall_chance = 0.005;
  traffic.stall_max = 300;
  return traffic;
}

// Holds line_ready_i low long enough to leave whole rings of buffers pending
Traffic long_stall_traffic() {
  Traffic traffic;
  traffic.input_idle = 0.05;
  traffic.slot_idle = 0.05;
  traffic.ready_drop = 0.2;
  traffic.stall_chance = 0.002;
  traffic.stall_max = 3000;
  return traffic;
}

Traffic random_traffic(Random& random) {
  switch (random.below(4)) {
    case 0: return free_traffic();
    case 1: return light_traffic();
    case 2: return heavy_traffic();
  }
  return long_stall_traffic();
}

Job new_job(unsigned bits, unsigned tuple_bytes, const std::string& label) {
  Job job;
  job.bits = bits;
  job.tuple_bytes = tuple_bytes;
  job.label = label;
  return job;
}

// Append tuples in runs of one partition
template <typename Choose>
void add_runs(Job& job, Random& random, size_t tuples, unsigned max_run, Choose choose) {
  size_t target = job.tuples.size() + tuples;
  while (job.tuples.size() < target) {
    uint32_t part = choose();
    size_t run = std::min<size_t>(random.range(1, max_run), target - job.tuples.size());
    job.tuples.insert(job.tuples.end(), run, part);
  }
}

void add_uniform(Job& job, Random& random, size_t tuples, unsigned max_run) {
  uint32_t partitions = 1u << job.bits;
  add_runs(job, random, tuples, max_run, [&] { return uint32_t(random.below(partitions)); });
}

void add_from(Job& job, Random& random, size_t tuples, unsigned max_run, const std::vector<uint32_t>& parts) {
  add_runs(job, random, tuples, max_run, [&] { return parts[random.below(parts.size())]; });
}

template <typename T>
void shuffle(std::vector<T>& items, Random& random) {
  for (size_t index = items.size(); index > 1; --index) std::swap(items[index - 1], items[random.below(index)]);
}

std::vector<uint32_t> pick_partitions(Random& random, unsigned bits, unsigned count, uint32_t lowest) {
  std::vector<uint32_t> all;
  for (uint32_t part = lowest; part < (1u << bits); ++part) all.push_back(part);
  shuffle(all, random);
  all.resize(std::min<size_t>(count, all.size()));
  std::sort(all.begin(), all.end());
  return all;
}

// Group tuples of one partition so that whole groups share a beat
struct Group {
  uint32_t part;
  unsigned tuples;
};

void split_groups(std::vector<Group>& groups, Random& random, uint32_t part, unsigned tuples, unsigned unit) {
  while (tuples > 0) {
    unsigned size = (tuples >= 2 * unit && random.chance(0.5)) ? 2 * unit : unit;
    groups.push_back({part, size});
    tuples -= size;
  }
}

// Feed a partition's tuples in runs of 1 to max_run
void feed_runs(std::vector<Group>& groups, Random& random, uint32_t part, unsigned count, unsigned max_run) {
  while (count > 0) {
    unsigned run = std::min<unsigned>(count, unsigned(random.range(1, max_run)));
    groups.push_back({part, run});
    count -= run;
  }
}

void append_groups(Job& job, const std::vector<Group>& groups) {
  for (const Group& group : groups) job.tuples.insert(job.tuples.end(), group.tuples, group.part);
}

// 8-byte tuples where every used partition starts at slot 7, fed in lane pairs and quads
Job slot7_job(Random& random, unsigned bits, unsigned used, unsigned min_lines, unsigned max_lines) {
  Job job = new_job(bits, 8, "slot 7 crossings");
  std::vector<Group> groups;

  // Pad partition 0 to end at slot 6, keeping its odd tuple for the end of the input
  unsigned pad = 8 * unsigned(random.range(0, 3)) + 7;
  split_groups(groups, random, 0, pad - 1, 2);
  for (uint32_t part : pick_partitions(random, bits, used, 1))
    split_groups(groups, random, part, 8 * unsigned(random.range(min_lines, max_lines)), 2);
  shuffle(groups, random);
  append_groups(job, groups);
  job.tuples.push_back(0);
  return job;
}

// 16-byte tuples where every used partition starts at slot 6
Job slot6_job(Random& random, unsigned bits, unsigned min_lines, unsigned max_lines) {
  Job job = new_job(bits, 16, "slot 6 crossings");
  std::vector<Group> groups;
  split_groups(groups, random, 0, 4 * unsigned(random.range(0, 3)) + 3, 1);
  for (uint32_t part = 1; part < (1u << bits); ++part)
    split_groups(groups, random, part, 4 * unsigned(random.range(min_lines, max_lines)), 1);
  shuffle(groups, random);
  append_groups(job, groups);
  return job;
}

Job random_job(Random& random, size_t max_lanes) {
  static const unsigned sizes[] = {8, 16, 32, 64};
  unsigned bits = unsigned(random.range(1, 12));
  unsigned tuple_bytes = sizes[random.below(4)];
  size_t tuples = random.range(1, max_lanes / (tuple_bytes / 8));
  Job job = new_job(bits, tuple_bytes, "random");
  unsigned max_run = unsigned(random.range(1, 8));
  switch (random.below(4)) {
    case 0:
      job.label = "random uniform";
      add_uniform(job, random, tuples, max_run);
      break;
    case 1: {
      job.label = "random skew";
      uint32_t hot = uint32_t(random.below(1u << bits));
      uint32_t partitions = 1u << bits;
      add_runs(job, random, tuples, max_run,
               [&] { return random.chance(0.9) ? hot : uint32_t(random.below(partitions)); });
      break;
    }
    case 2:
      job.label = "random subset";
      add_from(job, random, tuples, max_run,
               pick_partitions(random, bits, unsigned(random.range(1, 16)), 0));
      break;
    default:
      job.label = "random runs";
      add_uniform(job, random, tuples, 16);
      break;
  }
  return job;
}

// Head line shapes of a partition whose start is not on a line
struct HeadShapes {
  double open = 0.0;
  double exact = 0.0;
  unsigned min_lines = 0;
  unsigned max_lines = 4;
  unsigned max_run = 4;
};

// Choose tuple counts partition by partition, so each start slot is known when its shape is chosen
Job shaped_job(Random& random, unsigned bits, unsigned tuple_bytes, const std::string& label,
               const std::vector<uint32_t>& used, const HeadShapes& shapes) {
  Job job = new_job(bits, tuple_bytes, label);
  unsigned lanes_per_tuple = tuple_bytes / 8;
  unsigned line_tuples = kSlots / lanes_per_tuple;
  std::vector<Group> groups;
  uint64_t start_lanes = 0;
  size_t next_used = 0;
  for (uint32_t part = 0; part < (1u << bits); ++part) {
    if (next_used == used.size() || used[next_used] != part) continue;
    ++next_used;

    // Pick an unfinished head, a head that ends at slot 7, or whole lines and a tail
    unsigned head_tuples = unsigned((kSlots - start_lanes % kSlots) % kSlots) / lanes_per_tuple;
    double pick = random.unit();
    unsigned count;
    if (head_tuples >= 2 && pick < shapes.open) {
      count = unsigned(random.range(1, head_tuples - 1));
    } else if (head_tuples >= 1 && pick < shapes.open + shapes.exact) {
      count = head_tuples;
    } else {
      count = head_tuples + line_tuples * unsigned(random.range(shapes.min_lines, shapes.max_lines));
      if (line_tuples > 1 && random.chance(0.7)) count += unsigned(random.range(1, line_tuples - 1));
      if (count == 0) count = 1;
    }
    start_lanes += uint64_t(count) * lanes_per_tuple;

    feed_runs(groups, random, part, count, shapes.max_run);
  }
  shuffle(groups, random);
  append_groups(job, groups);
  return job;
}

// Counts of a count pass that saw other tuples than the scatter
struct CountShapes {
  double short_head = 0.0;
  double long_head = 0.0;
  double any = 0.0;
  unsigned max_lines = 4;
  unsigned max_run = 4;
};

// Choose each partition's count pass and scatter tuples together, so each first slot is known
// when its shape is chosen. A short head is counted below its head line but completes in the
// scatter, so its hold bit is clear. A long head is counted past its head line but stays open.
Job counted_job(Random& random, unsigned bits, unsigned tuple_bytes, const std::string& label,
                const CountShapes& shapes) {
  Job job = new_job(bits, tuple_bytes, label);
  unsigned lanes_per_tuple = tuple_bytes / 8;
  unsigned line_tuples = kSlots / lanes_per_tuple;
  std::vector<Group> groups;
  uint64_t start_lanes = 0;
  job.counted.assign(size_t(1) << bits, 0);
  for (uint32_t part = 0; part < (1u << bits); ++part) {
    unsigned head_tuples = unsigned((kSlots - start_lanes % kSlots) % kSlots) / lanes_per_tuple;
    unsigned lines = line_tuples * unsigned(random.range(0, shapes.max_lines));
    double pick = random.unit();
    unsigned counted;
    unsigned count;
    if (head_tuples >= 1 && pick < shapes.short_head) {
      counted = unsigned(random.range(0, head_tuples - 1));
      count = head_tuples + lines + unsigned(random.range(0, line_tuples - 1));
    } else if (head_tuples >= 2 && pick < shapes.short_head + shapes.long_head) {
      counted = head_tuples + unsigned(random.range(0, 2 * line_tuples));
      count = unsigned(random.range(0, head_tuples - 1));
    } else if (pick < shapes.short_head + shapes.long_head + shapes.any) {
      counted = unsigned(random.range(0, 2 * line_tuples));
      count = unsigned(random.range(0, 2 * line_tuples));
    } else {
      count = head_tuples + lines + unsigned(random.range(0, line_tuples - 1));
      counted = count;
    }
    job.counted[part] = counted;
    start_lanes += uint64_t(counted) * lanes_per_tuple;

    feed_runs(groups, random, part, count, shapes.max_run);
  }
  shuffle(groups, random);
  append_groups(job, groups);
  return job;
}

std::vector<uint32_t> all_partitions(unsigned bits) {
  std::vector<uint32_t> parts(size_t(1) << bits);
  for (uint32_t part = 0; part < parts.size(); ++part) parts[part] = part;
  return parts;
}

// Stop a test whose jobs miss the case it is meant to cover
void require(bool condition, const std::string& what) {
  if (!condition) throw TestFailure("test setup: " + what);
}

JobStats run(FillBench& bench, const Job& job, const Traffic& traffic) {
  std::printf("job: %s, %u bits, %u-byte tuples, %zu tuples\n", job.label.c_str(), job.bits, job.tuple_bytes,
              job.tuples.size());
  std::fflush(stdout);
  JobStats stats = bench.run_job(job, traffic);
  std::printf("  %llu lanes, %llu lines (%llu partial, %llu held heads), head lines %llu sent and %llu open, "
              "scatter %llu cycles, drain %llu cycles, checked\n",
              (unsigned long long)stats.lanes, (unsigned long long)stats.lines,
              (unsigned long long)stats.partial_lines, (unsigned long long)stats.held_heads,
              (unsigned long long)stats.sent_heads, (unsigned long long)stats.open_heads,
              (unsigned long long)stats.scatter_cycles, (unsigned long long)stats.drain_cycles);
  if (!job.counted.empty())
    std::printf("  counts differ from the scatter: %llu heads sent with the hold bit clear, %llu left open with it "
                "set\n",
                (unsigned long long)stats.unheld_heads, (unsigned long long)stats.hold_left_open);
  std::fflush(stdout);
  return stats;
}

JobStats run_abort(FillBench& bench, const Job& job, const Traffic& traffic, double fraction,
                   bool in_drain = false) {
  std::printf("job: %s, %u bits, %u-byte tuples, %zu tuples, abort after %.0f%% of the %s\n", job.label.c_str(),
              job.bits, job.tuple_bytes, job.tuples.size(), fraction * 100.0,
              in_drain ? "held heads and partial lines" : "beats");
  std::fflush(stdout);
  JobStats stats = bench.abort_job(job, traffic, fraction, in_drain);
  std::printf("  unit idle, back in PHASE_IDLE at cycle %llu\n", (unsigned long long)bench.cycle());
  std::fflush(stdout);
  return stats;
}

void report_rate(const char* what, const JobStats& stats) {
  std::printf("rate: %s: %.3f lanes per cycle (%llu lanes, first offer to last beat)\n", what,
              stats.lanes_per_cycle(), (unsigned long long)stats.lanes);
  std::fflush(stdout);
}

// Uniform partitions
void uniform_test(FillBench& bench, Random& random, unsigned bits, size_t tuples) {
  Job spread = new_job(bits, 8, "uniform");
  add_uniform(spread, random, tuples, 1);
  run(bench, spread, light_traffic());

  Job runs = new_job(bits, 8, "uniform runs");
  add_uniform(runs, random, tuples / 2, 6);
  run(bench, runs, heavy_traffic());
}

void test_uniform_12(FillBench& bench, Random& random) { uniform_test(bench, random, 12, 65536); }
void test_uniform_8(FillBench& bench, Random& random) { uniform_test(bench, random, 8, 32768); }
void test_uniform_3(FillBench& bench, Random& random) { uniform_test(bench, random, 3, 32768); }

// Runs of up to eight lanes of one partition land on every slot
void test_runs_12(FillBench& bench, Random& random) {
  Job job = new_job(12, 8, "runs");
  add_uniform(job, random, 49152, 8);
  run(bench, job, light_traffic());
  Job stalled = new_job(12, 8, "runs");
  add_uniform(stalled, random, 16384, 8);
  run(bench, stalled, heavy_traffic());
}

// Line crossings at slot 7
void slot7_test(FillBench& bench, Random& random, unsigned bits, unsigned used, unsigned min_lines,
                unsigned max_lines) {
  run(bench, slot7_job(random, bits, used, min_lines, max_lines), free_traffic());
  run(bench, slot7_job(random, bits, used, min_lines, max_lines), heavy_traffic());
  run(bench, slot7_job(random, bits, used, min_lines, max_lines), long_stall_traffic());
}

void test_slot7_12(FillBench& bench, Random& random) { slot7_test(bench, random, 12, 400, 1, 6); }
void test_slot7_8(FillBench& bench, Random& random) { slot7_test(bench, random, 8, 255, 4, 40); }
void test_slot7_3(FillBench& bench, Random& random) { slot7_test(bench, random, 3, 7, 200, 1200); }

// Line crossings at slot 6 with 16-byte tuples
void test_slot6_16b(FillBench& bench, Random& random) {
  run(bench, slot6_job(random, 6, 1, 40), free_traffic());
  run(bench, slot6_job(random, 6, 1, 40), heavy_traffic());
  run(bench, slot6_job(random, 6, 20, 100), long_stall_traffic());
}

// Wide tuples
void test_tuple32(FillBench& bench, Random& random) {
  Job job = new_job(5, 32, "32-byte tuples");
  add_uniform(job, random, 8192, 3);
  run(bench, job, light_traffic());
  Job wide = new_job(12, 32, "32-byte tuples");
  add_uniform(wide, random, 8192, 2);
  run(bench, wide, heavy_traffic());
}

void test_tuple64(FillBench& bench, Random& random) {
  Job job = new_job(4, 64, "64-byte tuples");
  add_uniform(job, random, 4096, 3);
  run(bench, job, light_traffic());
  Job wide = new_job(12, 64, "64-byte tuples");
  add_uniform(wide, random, 4096, 2);
  run(bench, wide, heavy_traffic());
}

// Wrap every ring of buffers at 1 and 2 bits
void wrap_test(FillBench& bench, Random& random, unsigned bits) {
  const unsigned wraps = 6;
  size_t ring_lanes = size_t(kRowsPerBank) * kSlots;
  size_t tuples = wraps * ring_lanes * (1u << bits);
  Job job = new_job(bits, 8, "ring wrap");
  add_uniform(job, random, tuples, 6);
  run(bench, job, long_stall_traffic());

  Job wide = new_job(bits, 64, "ring wrap");
  add_uniform(wide, random, tuples / 8, 2);
  run(bench, wide, light_traffic());
}

void test_wrap_1(FillBench& bench, Random& random) { wrap_test(bench, random, 1); }
void test_wrap_2(FillBench& bench, Random& random) { wrap_test(bench, random, 2); }

// Every lane in one partition, buffers held pending by backpressure
void skew_test(FillBench& bench, Random& random, unsigned bits) {
  Traffic traffic = heavy_traffic();
  traffic.stall_chance = 0.01;
  traffic.stall_max = 600;
  traffic.input_idle = 0.0;

  uint32_t hot = uint32_t(random.below(1u << bits));
  Job single = new_job(bits, 8, "one partition");
  single.tuples.assign(16384, hot);
  run(bench, single, traffic);

  Job mostly = new_job(bits, 8, "hot partition");
  uint32_t partitions = 1u << bits;
  add_runs(mostly, random, 16384, 4, [&] { return random.chance(0.95) ? hot : uint32_t(random.below(partitions)); });
  run(bench, mostly, traffic);
}

void test_skew_12(FillBench& bench, Random& random) { skew_test(bench, random, 12); }
void test_skew_3(FillBench& bench, Random& random) { skew_test(bench, random, 3); }

// Empty partitions between full ones
void test_empty_parts(FillBench& bench, Random& random) {
  std::vector<uint32_t> full;
  bool filled = random.chance(0.5);
  for (uint32_t part = 0; part < 256;) {
    unsigned block = unsigned(random.range(1, 8));
    for (; block > 0 && part < 256; --block, ++part)
      if (filled) full.push_back(part);
    filled = !filled;
  }
  Job blocks = new_job(8, 8, "empty blocks");
  add_from(blocks, random, 24576, 5, full);
  run(bench, blocks, heavy_traffic());

  Job sparse = new_job(12, 16, "five partitions");
  add_from(sparse, random, 4096, 5, {1, 7, 8, 2048, 4095});
  run(bench, sparse, light_traffic());

  Job upper = new_job(1, 8, "partition 1 only");
  upper.tuples.assign(9999, 1);
  run(bench, upper, light_traffic());

  Job lower = new_job(2, 8, "partition 0 only");
  lower.tuples.assign(5001, 0);
  run(bench, lower, heavy_traffic());
}

// Jobs smaller than one line
void test_tiny(FillBench& bench, Random& random) {
  static const unsigned sizes[] = {8, 16, 32};
  for (unsigned index = 0; index < 24; ++index) {
    unsigned tuple_bytes = sizes[random.below(3)];
    Job job = new_job(unsigned(random.range(1, 12)), tuple_bytes, "under one line");
    add_uniform(job, random, random.range(1, 64 / tuple_bytes - 1), 2);
    run(bench, job, random_traffic(random));
  }
}

// Jobs of zero tuples between small ones
void test_zero_length(FillBench& bench, Random& random) {
  for (unsigned bits : {1u, 12u, unsigned(random.range(2, 11))}) {
    run(bench, new_job(bits, 8, "zero tuples"), random_traffic(random));
    Job small = new_job(bits, 16, "small");
    add_uniform(small, random, random.range(1, 300), 3);
    run(bench, small, random_traffic(random));
  }
}

void test_random(FillBench& bench, Random& random) {
  for (unsigned index = 0; index < 5; ++index) run(bench, random_job(random, 40000), random_traffic(random));
}

// Random RAM and flop contents before the reset, set by the plusargs of the list
void test_random_init(FillBench& bench, Random& random) {
  Job job = new_job(12, 8, "after random init");
  add_uniform(job, random, 32768, 4);
  run(bench, job, light_traffic());
  run(bench, random_job(random, 20000), random_traffic(random));
}

// Abort in the scatter, then clean jobs that leave the aborted partitions empty
void test_abort_scatter(FillBench& bench, Random& random) {
  static const unsigned choices[] = {12, 8, 3};
  unsigned bits = choices[random.below(3)];
  std::vector<uint32_t> even, odd;
  for (uint32_t part = 0; part < (1u << bits); ++part) (part % 2 ? odd : even).push_back(part);

  Job aborted = new_job(bits, 8, "aborted");
  add_from(aborted, random, 24576, 6, even);
  Traffic stalled = heavy_traffic();
  stalled.stall_max = 2000;
  run_abort(bench, aborted, stalled, 0.3 + 0.4 * random.unit());

  Job clean = new_job(bits, 8, "after abort, even partitions empty");
  add_from(clean, random, 12288, 4, odd);
  run(bench, clean, light_traffic());

  Job again = new_job(bits, 8, "aborted again");
  add_uniform(again, random, 16384, 3);
  run_abort(bench, again, light_traffic(), 0.1 + 0.8 * random.unit());

  Job full = new_job(bits, 8, "after abort, all partitions");
  add_uniform(full, random, 16384, 3);
  run(bench, full, heavy_traffic());
}

// Abort once the unit has stopped taking beats, line_ready_i low since the scatter began
void test_abort_stalled(FillBench& bench, Random& random) {
  Traffic blocked = free_traffic();
  blocked.ready_drop = 1.0;
  for (unsigned bits : {3u, 12u}) {
    Job aborted = new_job(bits, 8, "aborted with lines blocked");
    add_uniform(aborted, random, 8192, 4);
    run_abort(bench, aborted, blocked, 1.0);

    Job clean = new_job(bits, 8, "after blocked abort");
    add_uniform(clean, random, 4096, 4);
    run(bench, clean, light_traffic());
  }
}

// Abort part way through the drain, as a write error would
void test_abort_drain(FillBench& bench, Random& random) {
  for (unsigned bits : {12u, 5u}) {
    Job aborted = new_job(bits, 8, "aborted in the drain");
    add_uniform(aborted, random, 1u << (bits + 2), 3);
    run_abort(bench, aborted, heavy_traffic(), 0.2 + 0.6 * random.unit(), true);

    Job clean = new_job(bits, 16, "after drain abort");
    add_uniform(clean, random, 4096, 3);
    run(bench, clean, heavy_traffic());
  }
}

// Held heads at several bit counts and tuple sizes
void held_test(FillBench& bench, Random& random, unsigned bits, unsigned max_lines) {
  HeadShapes shapes;
  shapes.open = 0.15;
  shapes.exact = 0.2;
  shapes.max_lines = max_lines;
  uint64_t held = 0;
  const Traffic traffic[] = {light_traffic(), heavy_traffic(), long_stall_traffic()};
  unsigned index = 0;
  for (unsigned tuple_bytes : {8u, 16u, 32u, 8u, 16u}) {
    Job job = shaped_job(random, bits, tuple_bytes, "held heads", all_partitions(bits), shapes);
    held += run(bench, job, traffic[index++ % 3]).held_heads;
  }
  require(held > 0, "no held head in any job");
}

void test_held_3(FillBench& bench, Random& random) { held_test(bench, random, 3, 400); }
void test_held_8(FillBench& bench, Random& random) { held_test(bench, random, 8, 16); }
void test_held_11(FillBench& bench, Random& random) { held_test(bench, random, 11, 3); }

// First lines that never reach slot 7, so the head is the partial line
void test_open_heads(FillBench& bench, Random& random) {
  HeadShapes shapes;
  shapes.open = 0.7;
  shapes.exact = 0.1;
  shapes.max_lines = 2;
  uint64_t open = 0;
  for (unsigned bits : {3u, 8u, 11u, 12u}) {
    for (unsigned tuple_bytes : {8u, 16u, 32u}) {
      Job job = shaped_job(random, bits, tuple_bytes, "open heads", all_partitions(bits), shapes);
      open += run(bench, job, random_traffic(random)).open_heads;
    }
  }
  require(open > 0, "no first line left open");

  // A single partition whose lanes stop short of slot 7
  for (unsigned bits : {1u, 6u, 11u}) {
    Job single = new_job(bits, 8, "one open head");
    single.tuples.assign(3, 0);
    single.tuples.insert(single.tuples.end(), unsigned(random.range(1, 4)), 1);
    require(run(bench, single, light_traffic()).open_heads == 1, "partition 1 head not open");
  }
}

// One buffer per partition, so head lines go out as they complete
void test_heads_12(FillBench& bench, Random& random) {
  HeadShapes shapes;
  shapes.open = 0.2;
  shapes.exact = 0.3;
  shapes.max_lines = 3;
  uint64_t sent = 0;
  for (unsigned tuple_bytes : {8u, 16u, 32u}) {
    Job job = shaped_job(random, 12, tuple_bytes, "head lines at 12 bits", all_partitions(12), shapes);
    sent += run(bench, job, tuple_bytes == 16 ? heavy_traffic() : light_traffic()).sent_heads;
  }
  Job crossings = slot7_job(random, 12, 600, 1, 3);
  sent += run(bench, crossings, long_stall_traffic()).sent_heads;
  require(sent > 0, "no head line completed");
}

// Two buffers per partition, one of them held, under long stalls
void test_ring2_held(FillBench& bench, Random& random) {
  HeadShapes shapes;
  shapes.min_lines = 6;
  shapes.max_lines = 40;
  shapes.max_run = 8;
  Traffic stalled = long_stall_traffic();
  stalled.ready_drop = 0.4;
  for (unsigned tuple_bytes : {8u, 16u}) {
    Job job = shaped_job(random, 11, tuple_bytes, "two buffers, one held", pick_partitions(random, 11, 200, 0),
                         shapes);
    require(run(bench, job, stalled).held_heads > 0, "no held head in the ring");
  }

  // Only one hot partition, with every other buffer of its bank idle
  Job hot = new_job(11, 8, "one hot partition");
  uint32_t part = uint32_t(random.range(1, (1u << 11) - 1));
  hot.tuples.assign(unsigned(random.range(1, 7)), 0);
  hot.tuples.insert(hot.tuples.end(), 12000, part);
  require(run(bench, hot, heavy_traffic()).held_heads == 1, "hot partition head not held");
}

// Abort in the drain with heads still held, then clean jobs on other partitions
void test_abort_drain_held(FillBench& bench, Random& random) {
  HeadShapes shapes;
  shapes.exact = 0.3;
  shapes.max_lines = 3;
  for (unsigned bits : {8u, 11u}) {
    std::vector<uint32_t> even, odd;
    for (uint32_t part = 0; part < (1u << bits); ++part) (part % 2 ? odd : even).push_back(part);

    Job aborted = shaped_job(random, bits, 8, "aborted with heads held", even, shapes);
    JobStats stats = run_abort(bench, aborted, heavy_traffic(), 0.1 + 0.5 * random.unit(), true);
    require(stats.held_heads_left > 0, "abort came after the last held head");

    Job clean = shaped_job(random, bits, 8, "after abort, even partitions empty", odd, shapes);
    run(bench, clean, light_traffic());

    Job full = shaped_job(random, bits, 16, "after abort, all partitions", all_partitions(bits), shapes);
    run(bench, full, heavy_traffic());
  }
}

// Reset in the scatter, then clean jobs
void test_reset_scatter(FillBench& bench, Random& random) {
  for (unsigned bits : {12u, 2u}) {
    Job abandoned = new_job(bits, 8, "abandoned by reset");
    add_uniform(abandoned, random, 16384, 4);
    std::printf("job: %s, %u bits, %zu tuples\n", abandoned.label.c_str(), bits, abandoned.tuples.size());
    bench.reset_in_scatter(abandoned, heavy_traffic(), 0.2 + 0.6 * random.unit());

    Job clean = new_job(bits, 8, "after reset");
    add_uniform(clean, random, 8192, 4);
    run(bench, clean, light_traffic());
  }
}

// Jobs of every shape without a reset between them
void test_back_to_back(FillBench& bench, Random& random) {
  Job first = new_job(12, 8, "back to back");
  add_uniform(first, random, 16384, 3);
  run(bench, first, light_traffic());

  Job second = new_job(1, 64, "back to back");
  add_uniform(second, random, 2048, 2);
  run(bench, second, heavy_traffic());

  Job third = new_job(8, 16, "back to back");
  add_uniform(third, random, 8192, 3);
  run(bench, third, random_traffic(random));

  Job fourth = new_job(3, 32, "back to back");
  add_uniform(fourth, random, 4096, 2);
  run(bench, fourth, random_traffic(random));

  run(bench, slot7_job(random, 12, 300, 1, 4), heavy_traffic());

  Job sixth = new_job(2, 8, "back to back");
  add_uniform(sixth, random, 20000, 5);
  run(bench, sixth, long_stall_traffic());

  run(bench, random_job(random, 20000), random_traffic(random));
}

// Heads whose hold bit is clear because the count pass saw fewer tuples
void unheld_test(FillBench& bench, Random& random, unsigned bits, unsigned max_lines, unsigned jobs) {
  CountShapes shapes;
  shapes.short_head = 0.4;
  shapes.long_head = 0.25;
  shapes.any = 0.05;
  shapes.max_lines = max_lines;
  uint64_t unheld = 0;
  uint64_t held = 0;
  uint64_t left_open = 0;
  const Traffic traffic[] = {light_traffic(), heavy_traffic(), long_stall_traffic()};
  static const unsigned sizes[] = {8, 16, 32, 8};
  for (unsigned index = 0; index < jobs; ++index) {
    Job job = counted_job(random, bits, sizes[index % 4], "counts differ", shapes);
    JobStats stats = run(bench, job, traffic[index % 3]);
    unheld += stats.unheld_heads;
    held += stats.held_heads;
    left_open += stats.hold_left_open;
  }
  require(unheld > 0, "no head sent with its hold bit clear");
  require(held > 0, "no head held beside them");
  require(left_open > 0, "no head left open with its hold bit set");
}

void test_unheld_3(FillBench& bench, Random& random) { unheld_test(bench, random, 3, 300, 12); }
void test_unheld_8(FillBench& bench, Random& random) { unheld_test(bench, random, 8, 12, 4); }
void test_unheld_11(FillBench& bench, Random& random) { unheld_test(bench, random, 11, 3, 4); }

// A single partition whose head completes with its hold bit clear, alone in its ring
void test_unheld_single(FillBench& bench, Random& random) {
  for (unsigned bits : {1u, 6u, 11u}) {
    unsigned before = unsigned(random.range(1, 7));
    Job job = new_job(bits, 8, "one head without its hold bit");
    job.tuples.assign(before, 0);
    job.tuples.insert(job.tuples.end(), unsigned(random.range(8 - before, 2000)), 1);
    job.counted.assign(size_t(1) << bits, 0);
    job.counted[0] = before;
    job.counted[1] = unsigned(random.range(0, 7 - before));
    JobStats stats = run(bench, job, heavy_traffic());
    require(stats.unheld_heads == 1 && stats.held_heads == 0, "partition 1 head not sent unheld");
  }
}

// Held heads in the drain when an abort comes, then the same partitions with their hold bits clear
void test_abort_unheld(FillBench& bench, Random& random) {
  HeadShapes held_shapes;
  held_shapes.exact = 0.3;
  held_shapes.max_lines = 3;
  CountShapes shapes;
  shapes.short_head = 0.8;
  shapes.max_lines = 3;
  for (unsigned bits : {8u, 11u}) {
    Job aborted = shaped_job(random, bits, 8, "aborted with heads held", all_partitions(bits), held_shapes);
    JobStats stats = run_abort(bench, aborted, heavy_traffic(), 0.1 + 0.5 * random.unit(), true);
    require(stats.held_heads_left > 0, "abort came after the last held head");

    Job clean = counted_job(random, bits, 8, "after abort, hold bits clear", shapes);
    require(run(bench, clean, light_traffic()).unheld_heads > 0, "no head sent with its hold bit clear");
  }
}

// Dispatch rate with line_ready_i always high
void test_rate_8b_12(FillBench& bench, Random& random) {
  Job job = new_job(12, 8, "rate");
  add_uniform(job, random, 65536, 1);
  report_rate("8-byte tuples, 12 bits", run(bench, job, free_traffic()));
}

// Hot partitions that share their three low bits, which the bank fold must spread
void test_rate_stride(FillBench& bench, Random& random) {
  const double target = 3.4;
  for (uint32_t stride : {8u, 64u, 512u}) {
    Job job = new_job(12, 8, "rate, hot partitions with equal low bits");
    uint32_t first = uint32_t(random.below(8));
    add_runs(job, random, 32768, 1, [&] { return (first + stride * uint32_t(random.below(8))) % 4096u; });
    JobStats stats = run(bench, job, free_traffic());
    std::printf("stride %u:\n", stride);
    report_rate("8-byte tuples, 8 hot partitions", stats);
    if (stats.lanes_per_cycle() < target)
      throw TestFailure("hot partitions with equal low bits fill below 3.4 lanes per cycle");
  }
}

void test_rate_64b(FillBench& bench, Random& random) {
  Job job = new_job(12, 64, "rate");
  add_uniform(job, random, 8192, 1);
  report_rate("64-byte tuples, 12 bits", run(bench, job, free_traffic()));
  Job few = new_job(3, 64, "rate");
  add_uniform(few, random, 8192, 1);
  report_rate("64-byte tuples, 3 bits", run(bench, few, free_traffic()));
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"uniform_12", test_uniform_12},
      {"uniform_8", test_uniform_8},
      {"uniform_3", test_uniform_3},
      {"runs_12", test_runs_12},
      {"slot7_12", test_slot7_12},
      {"slot7_8", test_slot7_8},
      {"slot7_3", test_slot7_3},
      {"slot6_16b", test_slot6_16b},
      {"held_3", test_held_3},
      {"held_8", test_held_8},
      {"held_11", test_held_11},
      {"open_heads", test_open_heads},
      {"heads_12", test_heads_12},
      {"ring2_held", test_ring2_held},
      {"unheld_3", test_unheld_3},
      {"unheld_8", test_unheld_8},
      {"unheld_11", test_unheld_11},
      {"unheld_single", test_unheld_single},
      {"abort_unheld", test_abort_unheld},
      {"tuple32", test_tuple32},
      {"tuple64", test_tuple64},
      {"wrap_1", test_wrap_1},
      {"wrap_2", test_wrap_2},
      {"skew_12", test_skew_12},
      {"skew_3", test_skew_3},
      {"empty_parts", test_empty_parts},
      {"tiny", test_tiny},
      {"zero_length", test_zero_length},
      {"random", test_random},
      {"random_init", test_random_init},
      {"abort_scatter", test_abort_scatter},
      {"abort_stalled", test_abort_stalled},
      {"abort_drain", test_abort_drain},
      {"abort_drain_held", test_abort_drain_held},
      {"reset_scatter", test_reset_scatter},
      {"back_to_back", test_back_to_back},
      {"rate_8b_12", test_rate_8b_12},
      {"rate_64b", test_rate_64b},
      {"rate_stride", test_rate_stride},
  };
  return cases;
}

}  // namespace fill_tb
