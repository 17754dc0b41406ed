// Engine write manager tests

#include "bp_wr_tests.h"

#include <algorithm>
#include <cstdio>
#include <string>

namespace bp_wr_tb {

namespace {

// Share of the port rate of 32 bytes a cycle that the rate test must sustain
constexpr double kRateTarget = 0.99;

// Cycles from the last line of a round to idle_o, with every write of the round answered
constexpr uint64_t kSettleBound = 1000;

void fail(const std::string& message) { throw TestFailure(message); }

void report(const char* label, const RunStats& stats) {
  std::printf("%s: %llu lines, %llu bursts, %llu W beats, %llu bytes, at most %u in flight, AW to B %.1f cycles\n",
              label, (unsigned long long)stats.lines, (unsigned long long)stats.bursts,
              (unsigned long long)stats.w_beats, (unsigned long long)stats.w_bytes, stats.most_in_flight,
              stats.mean_aw_to_b);
  std::fflush(stdout);
}

void progress(const std::string& line) {
  std::printf("%s\n", line.c_str());
  std::fflush(stdout);
}

Traffic pressure() {
  Traffic traffic;
  traffic.line_idle = 0.3;
  traffic.backpressure = true;
  traffic.ready = 0.5;
  traffic.b_gaps = true;
  return traffic;
}

void queue_random(WrBench& bench, Fill fill, unsigned instances) {
  for (unsigned index = 0; index < instances; ++index)
    for (unsigned stream = 0; stream < kStreams; ++stream)
      bench.queue(bench.make_instance(stream, bench.random_shape(fill)));
}

// Run random streams on both sides and check every burst and byte
void clean_segment(WrBench& bench, Fill fill, const Traffic& traffic, unsigned instances, const char* label) {
  bench.begin_segment();
  queue_random(bench, fill, instances);
  const RunStats stats = bench.run(traffic);
  bench.check_exact();
  report(label, stats);
}

Shape dense(uint64_t bytes, unsigned start_line, bool empty_close) {
  Shape shape;
  shape.bytes = bytes;
  shape.start_line = start_line;
  shape.empty_close = empty_close;
  return shape;
}

// Split off the close line of an instance, which comes when the stream ends
Line split_close(std::vector<Line>& lines) {
  const Line close = lines.back();
  if (!close.close || close.strb) fail("expected an instance that ends with an empty close line");
  lines.pop_back();
  return close;
}

// Wait for the round's lines to be taken and then for idle_o, as the sequencer settles a round
uint64_t settle(WrBench& bench, const char* what) {
  bench.run_until([&] { return bench.queued() == 0; }, 400'000, "the lines of the round");
  const uint64_t start = bench.cycle();
  bench.run_until([&] { return bench.idle(); }, kSettleBound, what);
  if (bench.in_flight() != 0) fail(std::string(what) + ": idle_o with writes in flight");
  return bench.cycle() - start;
}

// Bytes of a partial block whose last line has strobes in its upper half,
// so that nothing but a close lets the block go
uint64_t open_tail(Random& random) { return random.range(0, 6) * 64 + random.range(33, 64); }

void random_dense(WrBench& bench, Random&) { clean_segment(bench, Fill::kDense, Traffic{}, 40, "dense"); }

void random_dense_pressure(WrBench& bench, Random&) {
  clean_segment(bench, Fill::kDense, pressure(), 40, "dense with backpressure");
}

void random_sparse(WrBench& bench, Random&) {
  clean_segment(bench, Fill::kSparse, Traffic{}, 30, "sparse");
  clean_segment(bench, Fill::kSparse, pressure(), 30, "sparse with backpressure");
}

// Every start line with lengths on and off block boundaries and partial last lines
void block_shapes(WrBench& bench, Random&) {
  bench.begin_segment();
  const uint64_t lengths[] = {1, 31, 32, 33, 63, 64, 65, 96, 500, 512, 513, 1024, 1500};
  unsigned stream = 0;
  for (unsigned start = 0; start < 8; ++start) {
    const uint64_t to_block = 512 - 64 * start;
    for (uint64_t bytes : {to_block, to_block + 512, to_block - 32}) {
      bench.queue(bench.make_instance(stream, dense(bytes, start, stream == 0)));
      stream ^= 1;
    }
    for (uint64_t bytes : lengths) {
      bench.queue(bench.make_instance(stream, dense(bytes, start, (bytes & 1) != 0)));
      stream ^= 1;
    }
  }
  report("block shapes", bench.run(Traffic{}));
  bench.check_exact();
}

// A close with nothing staged, and a close after every line already has its AW
void close_only(WrBench& bench, Random&) {
  bench.begin_segment();
  for (unsigned index = 0; index < 4; ++index) {
    bench.queue(bench.make_instance(0, dense(0, index, true)));
    bench.queue(bench.make_instance(1, dense(0, 7 - index, true)));
  }
  report("empty streams", bench.run(Traffic{}));
  bench.check_exact();
  if (bench.aw_presented() != 0) fail("an empty stream issued an AW");

  bench.begin_segment();
  std::vector<Line> lines = bench.make_instance(1, dense(1024, 0, true));
  const Line close = lines.back();
  lines.pop_back();
  bench.queue(lines);
  bench.run(Traffic{});
  bench.idle_cycles(50);
  bench.queue({close});
  report("close after full blocks", bench.run(Traffic{}));
  bench.check_exact();
}

// Lines that stop before a block boundary wait for the close
void capacity_stop(WrBench& bench, Random& random) {
  bench.begin_segment();
  const unsigned start = unsigned(random.below(8));
  const uint64_t bytes = 512 * 3 - 64 * start + 64 * random.range(1, 5) + random.range(33, 64);
  std::vector<Line> lines = bench.make_instance(0, dense(bytes, start, random.chance(0.5)));
  std::vector<Line> tail(lines.end() - 1, lines.end());
  lines.pop_back();
  const uint64_t before = bench.aw_presented();
  bench.queue(lines);
  bench.set_traffic(Traffic{});
  bench.idle_cycles(3000);
  const uint64_t issued = bench.aw_presented() - before;
  if (issued != 3) fail("expected the three full blocks alone before the close, saw " + std::to_string(issued) + " AWs");
  if (!bench.idle()) fail("idle_o low with only a partial block of an open stream staged");
  if (bench.staged_lines(0) == 0) fail("the partial block left before its close");
  bench.queue(tail);
  report("capacity stop", bench.run(Traffic{}));
  bench.check_exact();
}

// One result line stays staged while deferred streams close around it
// The first round closes the deferred stream without lines and the second
// after a random instance. The results then fill the block a line at a time
// with the port quiet in between, and close.
void settle_result_line(WrBench& bench, Random& random) {
  bench.begin_segment();
  const Traffic traffic = random.chance(0.5) ? pressure() : Traffic{};
  bench.set_traffic(traffic);
  const unsigned first = unsigned(random.below(7));
  std::vector<Line> result = bench.make_instance(0, dense((8 - first + random.range(0, 3)) * 64, first, true));
  const Line result_close = split_close(result);
  bench.queue({result.front()});
  bench.run_until([&] { return bench.queued() == 0; }, 10'000, "the result line");

  for (unsigned round = 0; round < 2; ++round) {
    Shape shape = dense(0, unsigned(random.below(8)), true);
    if (round == 1) {
      shape = bench.random_shape(Fill::kDense);
      shape.bytes = random.range(1, 4096);
    }
    const std::vector<Line> deferred = bench.make_instance(1, shape);
    bench.queue(deferred);
    const uint64_t cycles = settle(bench, "idle_o after the deferred close");
    bench.check_written(deferred);
    if (bench.staged_lines(0) != 1) fail("the result line did not stay staged over the deferred close");
    progress("round " + std::to_string(round) + ": idle " + std::to_string(cycles) + " cycles after " +
             std::to_string(deferred.size()) + " deferred lines, result line staged");
  }

  // Hold the boundary and check that nothing moves
  const uint64_t presented = bench.aw_presented();
  for (unsigned count = 0; count < 500; ++count) {
    bench.step();
    if (!bench.idle()) fail("idle_o dropped with nothing new to do");
  }
  if (bench.aw_presented() != presented || bench.staged_lines(0) != 1)
    fail("the result line left before its block filled or its stream closed");

  Traffic paced = traffic;
  paced.line_gap = 60;
  bench.queue({result.begin() + 1, result.end()});
  bench.queue({result_close});
  report("rest of the results", bench.run(paced));
  bench.check_exact();
}

// Round 0 leaves results off a block boundary, round 1 continues the block
void settle_rounds(WrBench& bench, Random& random) {
  bench.begin_segment();
  const Traffic traffic = random.chance(0.5) ? pressure() : Traffic{};
  bench.set_traffic(traffic);
  const unsigned start = unsigned(random.below(8));
  unsigned first_lines = unsigned(random.range(1, 40));
  if ((start + first_lines) % 8 == 0) ++first_lines;
  const unsigned second_lines = unsigned(random.range(1, 20));
  const uint64_t bytes = uint64_t(first_lines + second_lines) * 64 - random.below(64);
  std::vector<Line> result = bench.make_instance(0, dense(bytes, start, true));
  const Line result_close = split_close(result);
  const std::vector<Line> rounds[2] = {{result.begin(), result.begin() + first_lines},
                                       {result.begin() + first_lines, result.end()}};
  const size_t open_lines = std::min<size_t>((start + first_lines) % 8, first_lines);

  for (unsigned round = 0; round < 2; ++round) {
    Shape shape = bench.random_shape(Fill::kDense);
    shape.bytes = random.range(1, 3000);
    const std::vector<Line> deferred = bench.make_instance(1, shape);
    bench.queue(rounds[round]);
    bench.queue(deferred);
    const uint64_t cycles = settle(bench, "idle_o at the end of a round");
    bench.check_written(deferred);
    if (round == 0 && bench.staged_lines(0) != open_lines)
      fail("expected " + std::to_string(open_lines) + " result lines staged after round 0, saw " +
           std::to_string(bench.staged_lines(0)));
    progress("round " + std::to_string(round) + ": " + std::to_string(rounds[round].size()) + " result and " +
             std::to_string(deferred.size()) + " deferred lines, idle " + std::to_string(cycles) +
             " cycles after the last, " + std::to_string(bench.staged_lines(0)) + " result lines staged");
  }

  bench.queue({result_close});
  report("result close", bench.run(traffic));
  bench.check_exact();
}

// idle_o stays low while any B is outstanding, with responses trickling out
void idle_b_outstanding(WrBench& bench, Random& random) {
  bench.begin_segment();
  bench.set_traffic(Traffic{});
  const unsigned start = unsigned(random.below(8));
  unsigned lines = unsigned(random.range(9, 40));
  if ((start + lines) % 8 == 0) ++lines;
  std::vector<Line> result = bench.make_instance(0, dense(uint64_t(lines) * 64, start, true));
  const Line result_close = split_close(result);
  const size_t half = result.size() / 2;
  const std::vector<Line> rounds[2] = {{result.begin(), result.begin() + half}, {result.begin() + half, result.end()}};

  uint64_t busy_cycles = 0;
  uint64_t last_write_cycles = 0;
  for (unsigned round = 0; round < 2; ++round) {
    bench.queue(rounds[round]);
    bench.queue(bench.make_instance(1, dense(random.range(1, 3000), unsigned(random.below(8)), random.chance(0.5))));
    const uint64_t end = bench.cycle() + 400'000;
    while (bench.queued() != 0 || bench.in_flight() != 0 || !bench.idle()) {
      if (bench.cycle() >= end) fail("round did not settle");
      bench.memory().hold_b = random.chance(0.9);
      bench.step();
      if (bench.in_flight() == 0) continue;
      if (bench.idle()) fail("idle_o high with " + std::to_string(bench.in_flight()) + " writes awaiting B");
      ++busy_cycles;
      if (bench.in_flight() == 1) ++last_write_cycles;
    }
    progress("round " + std::to_string(round) + " settled with " + std::to_string(bench.staged_lines(0)) +
             " result lines staged");
  }
  bench.memory().hold_b = false;
  if (last_write_cycles == 0) fail("no cycle had exactly one write awaiting B");
  progress("idle_o low in " + std::to_string(busy_cycles) + " cycles with writes awaiting B, " +
           std::to_string(last_write_cycles) + " of them with one");

  bench.queue({result_close});
  report("result close", bench.run(Traffic{}));
  bench.check_exact();
}

// An error response mid-stream aborts, then a clean segment runs
void error_abort(WrBench& bench, Random& random, uint8_t resp, const char* label) {
  bench.begin_segment();
  tb::ErrorRule rule;
  rule.write = true;
  rule.resp = resp;
  rule.nth = long(random.range(2, 24));
  bench.memory().config.errors = {rule};
  queue_random(bench, Fill::kDense, 8);
  const RunStats stats = bench.run(random.chance(0.5) ? pressure() : Traffic{});
  if (bench.errors_flagged() != 1) fail("expected one error response, saw " + std::to_string(bench.errors_flagged()));
  bench.check_subset();
  report(label, stats);
  progress(std::string(label) + ": error on burst " + std::to_string(rule.nth) + " stopped the stream");
  bench.memory().config.errors.clear();
  clean_segment(bench, Fill::kDense, pressure(), 4, "after the error");
}

void slverr_abort(WrBench& bench, Random& random) { error_abort(bench, random, tb::kRespSlverr, "SLVERR"); }

void decerr_abort(WrBench& bench, Random& random) { error_abort(bench, random, tb::kRespDecerr, "DECERR"); }

// Abort while an AW waits for AWREADY: it stays until its handshake, its beats follow
void abort_held_aw(WrBench& bench, Random& random) {
  bench.begin_segment();
  queue_random(bench, Fill::kDense, 8);
  bench.set_traffic(Traffic{});
  const uint64_t target = bench.aw_presented() + random.range(1, 12);
  bench.run_until([&] { return bench.aw_presented() >= target; }, 200'000, "AWs before the hold");
  bench.hold_aw(true);
  bench.run_until([&] { return bench.aw_held(); }, 200'000, "an AW to hold");
  bench.idle_cycles(unsigned(random.range(1, 10)));
  bench.raise_abort();
  const uint64_t presented = bench.aw_presented();
  const unsigned hold = unsigned(random.range(1, 30));
  for (unsigned count = 0; count < hold; ++count) {
    bench.step();
    if (!bench.aw_held()) fail("the held AW was dropped during the abort");
  }
  bench.hold_aw(false);
  bench.finish_abort();
  if (bench.aw_presented() != presented) fail("an AW was presented after the abort");
  bench.check_subset();
  progress("held AW completed after " + std::to_string(hold) + " cycles of abort");
  clean_segment(bench, Fill::kDense, pressure(), 4, "after the abort");
}

// Abort with nothing in flight, idle and with a partial block staged
void abort_idle(WrBench& bench, Random& random) {
  bench.begin_segment();
  bench.idle_cycles(20);
  bench.raise_abort();
  bench.idle_cycles(5);
  bench.finish_abort();
  if (!bench.idle()) fail("not idle after an abort with nothing to do");

  for (unsigned stream = 0; stream < kStreams; ++stream) {
    bench.begin_segment();
    const uint64_t presented = bench.aw_presented();
    std::vector<Line> lines = bench.make_instance(stream, dense(open_tail(random), 0, true));
    lines.pop_back();
    bench.queue(lines);
    bench.set_traffic(Traffic{});
    bench.idle_cycles(400);
    if (bench.aw_presented() != presented) fail("a partial block was written without its close");
    bench.finish_abort();
    if (bench.aw_presented() != presented) fail("dropped lines were written after the abort");
    bench.check_subset();
    if (!bench.memory().byte_writes().empty()) fail("dropped lines reached memory");
  }
  progress("staged partial blocks dropped on abort");
  clean_segment(bench, Fill::kDense, Traffic{}, 4, "after the abort");
}

// Abort at a random moment of random traffic
void abort_random(WrBench& bench, Random& random) {
  bench.begin_segment();
  queue_random(bench, Fill::kDense, 8);
  bench.set_traffic(pressure());
  bench.idle_cycles(unsigned(random.range(100, 4000)));
  const uint64_t in_flight = bench.in_flight();
  bench.finish_abort();
  bench.check_subset();
  progress("aborted with " + std::to_string(in_flight) + " writes in flight");
  clean_segment(bench, Fill::kSparse, pressure(), 4, "after the abort");
}

// Reset under traffic, a line presented through reset, then a clean segment
void reset_mid_traffic(WrBench& bench, Random& random) {
  bench.begin_segment();
  queue_random(bench, Fill::kDense, 8);
  bench.set_traffic(pressure());
  bench.idle_cycles(unsigned(random.range(100, 4000)));
  progress("reset with " + std::to_string(bench.in_flight()) + " writes in flight");
  bench.discard_stimulus();

  std::vector<Line> first = bench.make_instance(0, dense(random.range(600, 3000), 0, false));
  const Line line = first.front();
  first.erase(first.begin());
  bench.present_in_reset(line);
  bench.reset(unsigned(random.range(1, 10)));
  bench.begin_segment();
  const uint64_t taken = bench.lines_accepted();
  bench.step();
  if (bench.lines_accepted() != taken) fail("a line was taken in the first cycle out of reset");
  if (!bench.idle()) fail("not idle after reset");
  bench.step();
  if (bench.lines_accepted() != taken + 1) fail("the line presented through reset was not taken at the first chance");
  bench.queue(first);
  queue_random(bench, Fill::kDense, 3);
  report("after reset", bench.run(pressure()));
  bench.check_exact();
}

// All sixteen slots fill while B responses are held, and are reused after them
void slots_full(WrBench& bench, Random&) {
  bench.begin_segment();
  bench.queue(bench.make_instance(0, dense(24 * 512, 0, false)));
  bench.queue(bench.make_instance(1, dense(8 * 512 + 100, 3, true)));
  bench.set_traffic(Traffic{});
  bench.memory().hold_b = true;
  bench.idle_cycles(2000);
  if (bench.in_flight() != kSlots) fail("expected 16 writes in flight, saw " + std::to_string(bench.in_flight()));
  bench.memory().hold_b = false;
  report("slots full", bench.run(Traffic{}));
  bench.check_exact();
}

// Sustained rate against a fixed 120-cycle memory
// Lines are offered every cycle, twice the port rate, so the W channel sets
// the pace. A stream paced at exactly 32 bytes a cycle must be taken at that
// rate.
void rate_120(WrBench& bench, Random&) {
  Traffic traffic;
  traffic.fixed_latency = true;
  traffic.latency = 120;
  bool missed = false;
  for (unsigned streams = 1; streams <= kStreams; ++streams) {
    bench.begin_segment();
    for (unsigned stream = 0; stream < streams; ++stream)
      bench.queue(bench.make_instance(stream, dense(64 * 1024 / streams, 0, false)));
    const RunStats stats = bench.run(traffic);
    bench.check_exact();
    const double rate = stats.w_beats_per_cycle();
    std::printf("rate, %u stream%s: %.4f W beats per cycle (%.2f bytes per cycle) over %llu beats, at most %u "
                "writes in flight, AW to B %.1f cycles\n",
                streams, streams > 1 ? "s" : "", rate, rate * kBeatBytes, (unsigned long long)stats.w_beats,
                stats.most_in_flight, stats.mean_aw_to_b);
    std::fflush(stdout);
    if (rate < kRateTarget) missed = true;
  }

  bench.begin_segment();
  bench.queue(bench.make_instance(0, dense(64 * 1024, 0, false)));
  traffic.line_gap = 1;
  const RunStats stats = bench.run(traffic);
  bench.check_exact();
  const double taken = stats.lines_per_cycle() * kLineBytes;
  std::printf("rate, one stream offered at 32 bytes a cycle: taken at %.2f bytes per cycle, written at %.2f\n", taken,
              stats.w_beats_per_cycle() * kBeatBytes);
  std::fflush(stdout);
  if (taken < kRateTarget * kBeatBytes) missed = true;
  if (missed) fail("rate below " + std::to_string(kRateTarget * kBeatBytes) + " bytes per cycle");
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"random_dense", random_dense},
      {"random_dense_pressure", random_dense_pressure},
      {"random_sparse", random_sparse},
      {"block_shapes", block_shapes},
      {"close_only", close_only},
      {"capacity_stop", capacity_stop},
      {"settle_result_line", settle_result_line},
      {"settle_rounds", settle_rounds},
      {"idle_b_outstanding", idle_b_outstanding},
      {"slverr_abort", slverr_abort},
      {"decerr_abort", decerr_abort},
      {"abort_held_aw", abort_held_aw},
      {"abort_idle", abort_idle},
      {"abort_random", abort_random},
      {"reset_mid_traffic", reset_mid_traffic},
      {"slots_full", slots_full},
      {"rate_120", rate_120},
  };
  return cases;
}

}  // namespace bp_wr_tb
