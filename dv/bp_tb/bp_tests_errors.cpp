// Engine errors and aborts in every phase and round

#include <algorithm>

#include "bp_timing.h"
#include "tests.h"

namespace bp {

using tb::format;
using tb::Harness;
using tb::hex;
using tb::progress;

namespace {

constexpr uint32_t kWideCapacity = 262144 / 64;
constexpr unsigned kQuietCycles = 200;

enum class Where { Build, Probe, Wait, Last };
enum class Kind { ReadSlverr, ReadDecerr, WriteSlverr, WriteDecerr, Abort };

struct Case {
  Where where;
  unsigned round;
  Kind kind;
};

const char* where_name(Where where) {
  switch (where) {
    case Where::Build: return "build phase";
    case Where::Probe: return "probe phase";
    case Where::Wait: return "wait for the deferred responses";
    case Where::Last: return "last response";
  }
  return "";
}

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::ReadSlverr: return "read SLVERR";
    case Kind::ReadDecerr: return "read DECERR";
    case Kind::WriteSlverr: return "write SLVERR";
    case Kind::WriteDecerr: return "write DECERR";
    case Kind::Abort: return "ABORT";
  }
  return "";
}

bool is_read(Kind kind) { return kind == Kind::ReadSlverr || kind == Kind::ReadDecerr; }

uint8_t status_of(Kind kind) {
  if (is_read(kind)) return lhj_bp::kStatusReadError;
  if (kind == Kind::Abort) return lhj_bp::kStatusAborted;
  return lhj_bp::kStatusWriteError;
}

// 64-byte build tuples and 8-byte probes, so that a few thousand build tuples need rounds
Plan round_plan(Harness& h, unsigned rounds) {
  const uint32_t build = rounds == 1 ? 2000 : (rounds - 1) * kWideCapacity + 150 + uint32_t(h.rng.below(100));
  Plan plan = make_plan(h, build, 1200, 3, 0, true);
  plan.job.bits = 10;
  plan.job.shift = unsigned(h.rng.below(4));

  // Put the probes that are deferred most often last, so that each round ends on a deferred write
  std::vector<std::vector<bool>> late(rounds);
  for (unsigned r = 0; r + 1 < rounds; ++r) {
    late[r].assign(1u << plan.job.bits, false);
    for (size_t i = size_t(r + 1) * kWideCapacity; i < plan.build.tuples.size(); ++i)
      late[r][lhj_bp::bucket(plan.job, lhj_bp::key_of(plan.job, plan.build.tuples[i].data()))] = true;
  }
  auto depth = [&](const Bytes& tuple) {
    const uint32_t bucket = lhj_bp::bucket(plan.job, lhj_bp::key_of(plan.job, tuple.data()));
    unsigned count = 0;
    while (count + 1 < rounds && late[count][bucket]) ++count;
    return count;
  };
  std::stable_sort(plan.probe.tuples.begin(), plan.probe.tuples.end(),
                   [&](const Bytes& a, const Bytes& b) { return depth(a) < depth(b); });
  return plan;
}

// Start the error or the abort now
void strike(Harness& h, JobChecker& checker, Kind kind) {
  if (kind == Kind::Abort) {
    checker.abort_at(tb::timed_write(h, kRegControl, kControlEnable | kControlAbort));
    return;
  }
  tb::TimedError& timed = h.hbm.timed;
  timed = tb::TimedError{};
  timed.armed = true;
  timed.from_cycle = h.cycle();
  timed.on_read = is_read(kind);
  timed.on_write = !is_read(kind);
  timed.resp = (kind == Kind::ReadDecerr || kind == Kind::WriteDecerr) ? tb::kRespDecerr : tb::kRespSlverr;
}

void wait_for(Harness& h, uint64_t limit, const char* what, const std::function<bool()>& done) {
  const uint64_t end = h.cycle() + limit;
  while (!done()) {
    if (h.cycle() > end) h.fail(format("the job never reached %s", what));
    h.step();
  }
}

// Hold the write responses from the cycle in which the last write of a round
// has its data, so that the round waits for its responses
void hold_round_writes(Harness& h, PhaseWatch& watch, const Plan& plan, const lhj_bp::Outcome& expected,
                       unsigned round) {
  uint64_t records = 0;
  for (unsigned r = 0; r <= round; ++r) records += expected.round_counts.at(r);
  const uint64_t want_output = records * plan.job.record_bytes();
  const uint64_t deferred = round < expected.deferred.size() ? expected.deferred[round].size() : 0;
  const uint64_t want_region = deferred * plan.job.probe_bytes();
  const uint64_t beats = watch.probe_beats(round, expected);
  const uint64_t limit = h.cycle() + 400000;
  const bool last = round + 1 == expected.rounds;
  wait_for(h, 400000, "the last write of the round", [&] {
    watch.count_writes(h);
    if (h.cycle() == limit)
      progress(format("round %d phase %d, %llu of %llu probe beats, %u reads open, %llu of %llu output bytes, "
                      "%llu of %llu deferred bytes", watch.round, int(watch.phase),
                      (unsigned long long)watch.beats_in_phase, (unsigned long long)beats, h.checker.reads_in_flight(),
                      (unsigned long long)watch.output_written, (unsigned long long)want_output,
                      (unsigned long long)watch.region_written[round % 2], (unsigned long long)want_region));
    return watch.round == int(round) && watch.phase == PhaseWatch::Phase::Probe && watch.beats_in_phase == beats &&
           h.checker.reads_in_flight() == 0 && watch.region_written[round % 2] >= want_region &&
           (!last || watch.output_written >= want_output);
  });
  h.hbm.hold_b = true;
  if (!last && !watch.deferred_open) h.fail(format("round %u had every deferred write answered before the hold", round));
  if ((last && watch.output_written != want_output) || watch.region_written[round % 2] != want_region)
    h.fail(format("round %u sent %llu output and %llu deferred bytes, expected %llu and %llu", round,
                  (unsigned long long)watch.output_written, (unsigned long long)watch.region_written[round % 2],
                  (unsigned long long)want_output, (unsigned long long)want_region));
  if (!h.checker.writes_in_flight()) h.fail(format("round %u has no write left to answer", round));
  h.step(unsigned(h.rng.below(kQuietCycles)));
  progress(format("[%llu] round %u waits for %u write responses", (unsigned long long)h.cycle(), round,
                  h.checker.writes_in_flight()));
}

// Run a clean job over the buckets of a failed one, whose probes carry its build keys
void run_clean_after(Harness& h, const Plan& failed) {
  Plan clean = make_plan(h, 900, 1500, 3, 0, true);
  clean.job.bits = failed.job.bits;
  clean.job.shift = failed.job.shift;
  for (size_t i = 0; i < clean.probe.tuples.size(); i += 2) {
    const Bytes& old_tuple = failed.build.tuples[h.rng.below(failed.build.tuples.size())];
    std::copy(old_tuple.begin(), old_tuple.begin() + 8, clean.probe.tuples[i].begin());
  }
  place(h, clean);
  run_plan(h, clean);
}

// Run one case and the clean job after it
void run_case(Harness& h, const Case& c) {
  unsigned rounds = std::max(c.round + 1, 2u);
  if (c.where == Where::Wait) rounds = c.round + 2;
  if (c.where == Where::Last) rounds = c.round + 1;
  Plan plan = round_plan(h, rounds);
  place(h, plan);
  const lhj_bp::Outcome expected = lhj_bp::run(plan.job, [&](uint64_t addr) { return h.memory.read(addr); });
  if (expected.rounds != rounds) h.fail(format("the plan runs %u rounds, expected %u", expected.rounds, rounds));
  plan.forced_status = status_of(c.kind);
  const uint32_t want_rounds = c.round + 1;
  plan.rounds_low = plan.rounds_high = int(want_rounds);
  progress(format("[%llu] case: %s in the %s of round %u", (unsigned long long)h.cycle(), kind_name(c.kind),
                  where_name(c.where), c.round));

  PhaseWatch watch(plan);
  plan.after_submit = [&](Harness& harness, JobChecker& checker) {
    auto checker_monitor = harness.monitor;
    harness.monitor = [&, checker_monitor](const tb::PortSample& s, uint64_t cycle) {
      checker_monitor(s, cycle);
      watch.observe(s, cycle);
    };
    const unsigned reads = 1 + unsigned(harness.rng.below(4));
    if (c.where == Where::Build || c.where == Where::Probe) {
      const auto phase = c.where == Where::Build ? PhaseWatch::Phase::Build : PhaseWatch::Phase::Probe;
      uint64_t aws_before = 0;
      wait_for(harness, 400000, where_name(c.where), [&] {
        if (watch.round != int(c.round) || watch.phase != phase) return aws_before = watch.aws, false;
        if (watch.reads_in_phase < reads) return false;
        return is_read(c.kind) || c.kind == Kind::Abort || watch.aws > aws_before + 1;
      });
    } else {
      hold_round_writes(harness, watch, plan, expected, c.round);
      if (c.where == Where::Last) {
        // Let the responses go one at a time until one is left
        while (harness.checker.writes_in_flight() > 1) {
          harness.hbm.hold_b = false;
          harness.step();
          harness.hbm.hold_b = true;
          harness.step(unsigned(harness.rng.below(3)));
        }
      }
    }
    progress(format("[%llu] %s in the %s of round %u, %u reads and %u writes open", (unsigned long long)harness.cycle(),
                    kind_name(c.kind), where_name(c.where), c.round, harness.checker.reads_in_flight(),
                    harness.checker.writes_in_flight()));
    strike(harness, checker, c.kind);
    harness.hbm.hold_b = false;
  };
  const RunResult result = run_plan(h, plan);
  const bool fired = h.hbm.timed.fired;
  h.hbm.timed = tb::TimedError{};
  if (c.kind != Kind::Abort && !fired) h.fail("the error response was never sent");
  if (result.completion.rounds != want_rounds)
    h.fail(format("completion gives %u rounds, expected %u", result.completion.rounds, want_rounds));
  if (h.checker.reads_in_flight() || h.checker.writes_in_flight())
    h.fail("reads or writes still open after the completion");

  run_clean_after(h, plan);
}

// Every kind in every phase of one round
void errors_in_round(Harness& h, unsigned round) {
  start_engine(h);
  const Kind kinds[] = {Kind::ReadSlverr, Kind::ReadDecerr, Kind::WriteSlverr, Kind::WriteDecerr, Kind::Abort};
  for (Where where : {Where::Build, Where::Probe, Where::Wait, Where::Last})
    for (Kind kind : kinds) {
      if (is_read(kind) && where != Where::Build && where != Where::Probe) continue;
      if (!is_read(kind) && kind != Kind::Abort && where == Where::Build) continue;
      if (where == Where::Last && kind == Kind::Abort) continue;
      run_case(h, {where, round, kind});
    }
}

void test_errors_round0(Harness& h) { errors_in_round(h, 0); }
void test_errors_round1(Harness& h) { errors_in_round(h, 1); }

// Build chain headers changed between rounds, so that round 1 reads each kind
// of malformed header that round 0 read intact
void test_chain_round1(Harness& h) {
  start_engine(h);
  enum class Change { ResumeShort, ResumeOne, ZeroCount, OverCount, SizeCode, EarlyLast, NextUnaligned, NextPastEnd };
  const std::pair<Change, const char*> changes[] = {
      {Change::ResumeShort, "resume page count ends before the resume point"},
      {Change::ResumeOne, "resume page count of one"},
      {Change::ZeroCount, "tuple count zero after the resume page"},
      {Change::OverCount, "count above the page capacity after the resume page"},
      {Change::SizeCode, "size code 5 after the resume page"},
      {Change::EarlyLast, "last-page flag after the resume page"},
      {Change::NextUnaligned, "unaligned next page on the resume page"},
      {Change::NextPastEnd, "next page at 2^48 on the resume page"}};
  for (const auto& [change, name] : changes) {
    Plan plan = round_plan(h, 2);
    plan.build.chain = true;
    place(h, plan);

    // Find the page that holds tuple C and the page after it
    size_t resume = plan.build.pages.size();
    for (size_t i = 0; i < plan.build.pages.size(); ++i) {
      const Page& page = plan.build.pages[i];
      if (page.first <= kWideCapacity && kWideCapacity < page.first + page.count) resume = i;
    }
    if (resume + 2 >= plan.build.pages.size()) h.fail("the chain ends too soon after the resume page");
    const bool on_resume = change == Change::ResumeShort || change == Change::ResumeOne ||
                           change == Change::NextUnaligned || change == Change::NextPastEnd;
    const Page page = plan.build.pages[on_resume ? resume : resume + 1];
    if (change == Change::ResumeShort && page.first == kWideCapacity) h.fail("the resume point starts its page");
    plan.forced_status = lhj_bp::kStatusChainError;
    plan.rounds_low = plan.rounds_high = 2;
    progress(format("[%llu] case: %s, page %s, changed after round 0", (unsigned long long)h.cycle(), name,
                    hex(page.addr).c_str()));

    // Write the header fields of the change
    auto write_le = [&](Harness& harness, uint64_t addr, uint64_t value, unsigned bytes) {
      for (unsigned i = 0; i < bytes; ++i) harness.memory.write(addr + i, uint8_t(value >> (8 * i)));
    };
    auto spoil = [&](Harness& harness) {
      const uint64_t next = uint64_t(harness.memory.read(page.addr)) | uint64_t(harness.memory.read(page.addr + 1)) << 8 |
                            uint64_t(harness.memory.read(page.addr + 2)) << 16 |
                            uint64_t(harness.memory.read(page.addr + 3)) << 24 |
                            uint64_t(harness.memory.read(page.addr + 4)) << 32 |
                            uint64_t(harness.memory.read(page.addr + 5)) << 40;
      const uint32_t capacity = ((4096u << page.size_code) - 64) / 64;
      switch (change) {
        case Change::ResumeShort: write_le(harness, page.addr + 8, kWideCapacity - page.first, 4); break;
        case Change::ResumeOne: write_le(harness, page.addr + 8, 1, 4); break;
        case Change::ZeroCount: write_le(harness, page.addr + 8, 0, 4); break;
        case Change::OverCount: write_le(harness, page.addr + 8, capacity + 1, 4); break;
        case Change::SizeCode: harness.memory.write(page.addr + 15, 5); break;
        case Change::EarlyLast: harness.memory.write(page.addr + 14, harness.memory.read(page.addr + 14) | 1); break;
        case Change::NextUnaligned: write_le(harness, page.addr, next + 64, 8); break;
        case Change::NextPastEnd: write_le(harness, page.addr, 1ull << 48, 8); break;
      }
    };

    PhaseWatch watch(plan);
    plan.after_submit = [&](Harness& harness, JobChecker&) {
      auto checker_monitor = harness.monitor;
      harness.monitor = [&, checker_monitor](const tb::PortSample& s, uint64_t cycle) {
        checker_monitor(s, cycle);
        watch.observe(s, cycle);
      };
      wait_for(harness, 400000, "the probe phase of round 0",
               [&] { return watch.round == 0 && watch.phase == PhaseWatch::Phase::Probe; });
      spoil(harness);
      plan.build.bad_header = page.addr;
    };
    run_plan(h, plan);

    Plan clean = make_plan(h, 900, 1500, 3, 0, true);
    clean.build.chain = true;
    place(h, clean);
    run_plan(h, clean);
  }
}

// Reset in each phase of a job, with a register write in the first cycle after it
void test_reset_phases(Harness& h) {
  start_engine(h);
  struct Point {
    const char* name;
    Where where;
    unsigned round;
    unsigned rounds;
  };
  const Point points[] = {{"fetch and validation", Where::Build, 0, 1},
                          {"build phase of round 0", Where::Build, 0, 2},
                          {"probe phase of round 0", Where::Probe, 0, 2},
                          {"wait for the deferred responses of round 0", Where::Wait, 0, 2},
                          {"build phase of round 1", Where::Build, 1, 2},
                          {"probe phase of round 1", Where::Probe, 1, 2},
                          {"wait for the last response", Where::Last, 0, 1}};
  for (const Point& point : points) {
    Plan plan = round_plan(h, point.rounds);
    place(h, plan);
    const lhj_bp::Outcome expected = lhj_bp::run(plan.job, [&](uint64_t addr) { return h.memory.read(addr); });
    progress(format("[%llu] case: reset in the %s", (unsigned long long)h.cycle(), point.name));
    PhaseWatch watch(plan);
    h.hbm.clear_logs();
    h.monitor = [&](const tb::PortSample& s, uint64_t cycle) { watch.observe(s, cycle); };
    const bool fetch = point.where == Where::Build && point.rounds == 1;
    if (fetch) {
      // Take the descriptor on an ENABLE write and reset a few cycles after the take
      h.write_reg(kRegControl, 0);
      submit(h, plan.job);
      const unsigned lag = lite_lag(h);
      const uint64_t enable = write_at(h, kRegControl, kControlEnable, h.cycle() + lag + 2, lag);
      h.step(unsigned(enable + 3 + h.rng.below(3) - h.cycle()));
      if (watch.saw_ar) h.fail("the job read memory before the planned reset");
    } else {
      submit(h, plan.job);
      if (point.where == Where::Build || point.where == Where::Probe) {
        const auto phase = point.where == Where::Build ? PhaseWatch::Phase::Build : PhaseWatch::Phase::Probe;
        const unsigned reads = 1 + unsigned(h.rng.below(4));
        wait_for(h, 400000, point.name,
                 [&] { return watch.round == int(point.round) && watch.phase == phase && watch.reads_in_phase >= reads; });
      } else {
        hold_round_writes(h, watch, plan, expected, point.round);
        h.step(unsigned(h.rng.below(20)));
      }
    }
    progress(format("[%llu] reset with %u reads and %u writes open", (unsigned long long)h.cycle(),
                    h.checker.reads_in_flight(), h.checker.writes_in_flight()));
    h.monitor = nullptr;
    h.reset(2 + unsigned(h.rng.below(6)));
    h.hbm.hold_b = false;

    // Write in the first cycle after the reset, then read the reset state
    h.write_reg(kRegIrqEnable, kEventCompletion, 0xF, true);
    const uint32_t status = h.read_reg(kRegStatus);
    if ((status & kStatusBusy) || !(status & kStatusSweeping))
      h.fail(format("STATUS reads %s after the reset, expected the sweep bit alone", hex(status).c_str()));
    const std::pair<uint32_t, const char*> zeros[] = {
        {kRegControl, "CONTROL"}, {kRegEvents, "EVENTS"}, {kRegRingCount, "RING_COUNT"}, {kRegCplCount, "CPL_COUNT"}};
    for (const auto& [offset, name] : zeros)
      if (h.read_reg(offset)) h.fail(format("%s is not zero after the reset", name));
    if (h.read_reg(kRegIrqEnable) != kEventCompletion) h.fail("the write in the first cycle after the reset was lost");

    start_engine(h);
    run_clean_after(h, plan);
  }
}

// ABORT in the head table sweeps that a job runs before a round, on the bench
// built with few table numbers, each followed by a job submitted while the sweep
// runs, if it still does
void test_abort_sweep(Harness& h) {
  start_engine(h);
  bool between = false, before = false;
  for (unsigned attempt = 0; attempt < 8 && !(between && before); ++attempt) {
    Plan plan = round_plan(h, 3);
    place(h, plan);
    bool hit = false;
    PhaseWatch watch(plan);
    plan.after_submit = [&](Harness& harness, JobChecker& checker) {
      auto checker_monitor = harness.monitor;
      harness.monitor = [&, checker_monitor](const tb::PortSample& s, uint64_t cycle) {
        checker_monitor(s, cycle);
        watch.observe(s, cycle);
      };

      // Poll STATUS until the job sweeps or ends
      while (true) {
        const uint32_t status = harness.read_reg(kRegStatus);
        if ((status & kStatusBusy) && (status & kStatusSweeping)) break;
        if (completions_waiting(harness)) return;
      }
      hit = true;
      const bool first = !checker.saw_build_read;
      (first ? before : between) = true;

      // A round has started once its build phase has, so the rounds before the sweep count
      const int started = watch.round + 1;
      if (first != (started == 0)) harness.fail("the build reads and the phases of the job disagree");
      plan.forced_status = lhj_bp::kStatusAborted;
      plan.rounds_low = plan.rounds_high = started;
      checker.ends_in_error = true;
      progress(format("[%llu] the job sweeps %s, %d round%s started; ABORT", (unsigned long long)harness.cycle(),
                      first ? "before its first round" : "between rounds", started, started == 1 ? "" : "s"));
      checker.abort_at(tb::timed_write(harness, kRegControl, kControlEnable | kControlAbort));

      // The sweep between rounds runs to its end before the job posts, so no
      // read may show the job ended while the sweep runs
      const uint64_t limit = harness.cycle() + 2 * kSweepLimit;
      uint64_t last_sweeping = 0;
      while (true) {
        const uint32_t status = harness.read_reg(kRegStatus);
        if (status & kStatusSweeping) {
          last_sweeping = harness.cycle();
          if (!(status & kStatusBusy)) {
            if (!first) harness.fail("the aborted job posted while the sweep between rounds ran");
            progress("note: the job aborted before its first round posted while the sweep ran");
          }
        } else if (!(status & kStatusBusy)) {
          break;
        }
        if (harness.cycle() > limit) harness.fail("the aborted job did not post");
      }
      progress(format("[%llu] the job posted; STATUS last read the sweep running at %llu",
                      (unsigned long long)harness.cycle(), (unsigned long long)last_sweeping));
      if (watch.round + 1 != started) harness.fail("the aborted job started a round after the sweep");
    };
    run_plan(h, plan);
    if (!hit) {
      progress("the job ran without a sweep");
      continue;
    }

    // A job submitted during the sweep waits for its end
    Plan next = make_plan(h, 900, 1500, 3, 0, true);
    place(h, next);
    next.after_submit = [&](Harness& harness, JobChecker& checker) {
      if (!(harness.read_reg(kRegStatus) & kStatusSweeping)) {
        progress("the sweep ended before the next job was submitted");
        return;
      }
      while (harness.read_reg(kRegStatus) & kStatusSweeping) {
      }
      if (checker.reads) harness.fail("the next job read memory before the sweep ended");
      progress(format("[%llu] the next job waited for the end of the sweep", (unsigned long long)harness.cycle()));
    };
    run_plan(h, next);
  }
  if (!between || !before) h.fail("no sweep met an abort both before a first round and between rounds");
}

const tb::RegisterTests registration{
    {"errors_round0", "read and write errors and aborts in each phase of round 0", test_errors_round0},
    {"errors_round1", "read and write errors and aborts in each phase of round 1", test_errors_round1},
    {"reset_phases", "reset in each phase of both rounds, then a job over the stale buckets", test_reset_phases},
    {"abort_sweep", "ABORT in the sweep between rounds, on the bench with few table numbers", test_abort_sweep},
    {"chain_round1", "each kind of malformed build header, changed between rounds and read in round 1", test_chain_round1},
};

}  // namespace

}  // namespace bp
