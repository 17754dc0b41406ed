// Engine random regression

#include <algorithm>

#include "bp_bench.h"
#include "tests.h"

namespace bp {

namespace {

using tb::format;
using tb::Harness;
using tb::progress;

constexpr uint64_t kBurstBytes = 512;
constexpr uint64_t kMaxSteps = 60000;
constexpr uint64_t kMaxPairs = 30000;

enum class Event { Clean, Invalid, ReadError, WriteError, ChainFault, Abort, Reset };

const char* event_name(Event event) {
  switch (event) {
    case Event::Clean: return "clean";
    case Event::Invalid: return "invalid descriptor";
    case Event::ReadError: return "read error";
    case Event::WriteError: return "write error";
    case Event::ChainFault: return "malformed chain";
    case Event::Abort: return "abort";
    case Event::Reset: return "reset";
  }
  return "";
}

Event draw_event(Harness& h) {
  const unsigned roll = unsigned(h.rng.below(100));
  if (roll < 50) return Event::Clean;
  if (roll < 58) return Event::Invalid;
  if (roll < 66) return Event::ReadError;
  if (roll < 74) return Event::WriteError;
  if (roll < 82) return Event::ChainFault;
  if (roll < 92) return Event::Abort;
  return Event::Reset;
}

// Keys of one side: duplicates, Zipf, one hot key or unique
KeySpec draw_keys(Harness& h, uint32_t distinct, uint64_t salt) {
  KeySpec keys;
  keys.salt = salt;
  const unsigned roll = unsigned(h.rng.below(10));
  if (roll < 5) {
    keys.kind = Keys::Duplicates;
    keys.distinct = distinct;
  } else if (roll < 8) {
    keys.kind = Keys::Zipf;
    keys.distinct = std::max<uint32_t>(distinct, 50);
    keys.zipf_s = h.rng.below(2) ? 1.0 : 1.5;
  } else if (roll < 9) {
    keys.kind = Keys::Hot;
    keys.hot_index = h.rng.below(distinct);
  } else {
    keys.kind = Keys::Unique;
  }
  return keys;
}

uint64_t pairs_of(const Plan& plan) { return join_count(plan.build.tuples, plan.probe.tuples, plan.job.key64); }

// Chain steps of every probe, as the bench's budget counts them
uint64_t chain_steps(const Plan& plan) {
  std::vector<uint32_t> sizes(1u << plan.job.bits, 0);
  for (const Bytes& tuple : plan.build.tuples) ++sizes[lhj_bp::bucket(plan.job, lhj_bp::key_of(plan.job, tuple.data()))];
  uint64_t steps = 0;
  for (const Bytes& tuple : plan.probe.tuples)
    steps += sizes[lhj_bp::bucket(plan.job, lhj_bp::key_of(plan.job, tuple.data()))];
  return steps;
}

// A job of random sizes, keys, buckets, layouts and capacity, with N above C in about one job of eight
Plan draw_plan(Harness& h) {
  const unsigned b = unsigned(h.rng.below(4)), p = unsigned(h.rng.below(4));
  const bool key64 = h.rng.below(2);
  const uint32_t capacity = 262144u >> (3 + b);
  const bool rounds = h.rng.below(5) == 0 && (b >= 2 || h.rng.below(3) == 0);
  const uint32_t n = rounds ? capacity + 1 + uint32_t(h.rng.below(capacity / 2)) : uint32_t(h.rng.below(3000));
  const uint32_t m = uint32_t(h.rng.below(rounds ? 1000 : 3000));

  // Draw the keys, then redraw the build keys with more distinct values while the join is too large
  Plan plan = make_plan(h, 0, 0, b, p, key64);
  const uint64_t salt = h.rng.below(1024);
  uint32_t distinct = 1 + uint32_t(h.rng.below(2 * std::max<uint32_t>(n, 1)));
  KeySpec keys = draw_keys(h, distinct, salt);
  plan.probe.tuples = make_tuples(h.rng, m, p, key64, keys);
  for (unsigned attempt = 0;; ++attempt) {
    plan.build.tuples = make_tuples(h.rng, n, b, key64, keys);
    if (pairs_of(plan) <= kMaxPairs || attempt == 6) break;
    keys.kind = Keys::Duplicates;
    keys.distinct = std::max<uint32_t>(keys.distinct, 64) * 4;
  }
  if (pairs_of(plan) > kMaxPairs) {
    keys.kind = Keys::Disjoint;
    plan.build.tuples = make_tuples(h.rng, n, b, key64, keys);
  }

  // Pick the bucket function, with enough bits to keep the chains short
  plan.job.hash_mode = h.rng.below(2);
  plan.job.bits = 1 + unsigned(h.rng.below(15));
  plan.job.shift = plan.job.hash_mode ? unsigned(h.rng.below(64 - plan.job.bits)) : unsigned(h.rng.below(8));
  while (plan.job.bits < 15 && chain_steps(plan) > kMaxSteps) {
    ++plan.job.bits;
    plan.job.shift = 0;
  }

  // Pick the layouts and the output capacity
  plan.build.chain = h.rng.below(3) == 0;
  plan.probe.chain = h.rng.below(3) == 0;
  plan.build.chain_spec = ChainSpec{unsigned(h.rng.below(5)), bool(h.rng.below(2))};
  plan.probe.chain_spec = ChainSpec{unsigned(h.rng.below(5)), bool(h.rng.below(2))};
  const unsigned output = unsigned(h.rng.below(8));
  plan.output = output == 0 ? Output::Zero : output == 1 ? Output::Partial : output == 2 ? Output::Exact : Output::Ample;
  plan.partial_records = h.rng.below(1 + pairs_of(plan));
  return plan;
}

// Spoil one field so that the descriptor fails validation, and name it
const char* spoil(Harness& h, lhj_bp::Job& job) {
  switch (h.rng.below(8)) {
    case 0:
      job.bits = 0;
      return "zero bucket bits";
    case 1:
      job.build_code = 4 + unsigned(h.rng.below(4));
      return "build size code above 3";
    case 2:
      job.out_addr += 8 * (1 + h.rng.below(7));
      return "unaligned output";
    case 3:
      job.ovf_addr += 16 * (1 + h.rng.below(3));
      return "unaligned overflow";
    case 4:
      job.hash_mode = true;
      job.hash_const &= ~1ull;
      return "even constant";
    case 5:
      job.out_addr = (1ull << 48) - 64;
      job.out_capacity = 65 + h.rng.below(4096);
      return "output range past 2^48";
    case 6:
      job.probe_chain = true;
      job.probe_addr = (job.probe_addr & ~0xFFFull) + 64 * (1 + h.rng.below(63));
      return "unaligned probe chain";
    default:
      // Raise the counts in the descriptor alone, because the job must not start
      job.build_count = std::max(job.build_count, job.node_capacity() + 1);
      job.probe_count = std::max<uint32_t>(job.probe_count, 1);
      job.ovf_length = 2 * job.region_bytes() - 1 - h.rng.below(64);
      return "overflow area short";
  }
}

// Bursts that a side needs at the least, read or written 512 bytes at a time
uint64_t least_bursts(uint64_t bytes) { return bytes / kBurstBytes; }

// Read bursts of every round of a joined job at the least: the build side
// from r * C to its end, then S or the deferred list of the round before
uint64_t least_read_bursts(const lhj_bp::Job& job, const lhj_bp::Outcome& outcome) {
  uint64_t bursts = 0;
  for (uint32_t round = 0; round < outcome.rounds; ++round) {
    const uint64_t build = uint64_t(job.build_count) - uint64_t(round) * job.node_capacity();
    const uint64_t probe = round ? outcome.deferred[round - 1].size() : job.probe_count;
    bursts += least_bursts(build * job.build_bytes()) + least_bursts(probe * job.probe_bytes());
  }
  return bursts;
}

// Abort a few cycles after one of the job's reads that another follows, so that
// the job is still waiting for data when the abort arrives
void abort_after_reads(Plan& plan, uint64_t reads) {
  plan.forced_status = lhj_bp::kStatusAborted;
  plan.after_submit = [reads](Harness& harness, JobChecker& checker) {
    const uint64_t limit = harness.cycle() + 400000;
    while (checker.reads < reads) {
      if (harness.cycle() > limit) harness.fail("the job never reached the read at which it is aborted");
      harness.step();
    }
    harness.step(unsigned(harness.rng.below(8)));
    checker.abort_at(tb::timed_write(harness, kRegControl, kControlEnable | kControlAbort));
  };
}

// Run a job and reset the block at a random cycle while it runs, checking its writes until then
void run_with_reset(Harness& h, Plan& plan, uint64_t cycles) {
  const lhj_bp::Outcome expected = lhj_bp::run(plan.job, [&](uint64_t addr) { return h.memory.read(addr); });
  {
    JobChecker checker(h, plan.job, plan.build, plan.probe, expected);
    checker.ends_in_error = true;
    h.hbm.clear_logs();
    submit(h, plan.job);
    h.step(unsigned(20 + h.rng.below(cycles)));
    progress(format("[%llu] reset after %llu reads and %llu writes of job %u", (unsigned long long)h.cycle(),
                    (unsigned long long)checker.reads, (unsigned long long)checker.writes, plan.job.tag));
  }
  h.reset(2 + unsigned(h.rng.below(6)));
  start_engine(h);
  if (completions_waiting(h) || (h.read_reg(kRegStatus) & kStatusBusy))
    h.fail("the reset left a completion or a busy engine");
  for (const GuardBand& guard : plan.guards)
    for (size_t k = 0; k < guard.pattern.size(); ++k)
      if (h.memory.read(guard.addr + k) != guard.pattern[k]) h.fail("guard byte changed by the job cut by the reset");
}

// Pick the busy fabric or a random latency without backpressure, and name it
const char* set_fabric(Harness& h) {
  if (h.rng.below(4)) {
    busy_fabric(h);
    return "busy fabric";
  }
  h.hbm.config = tb::HbmConfig{};
  return "random latency";
}

// Random jobs, each with one event drawn from clean, invalid, read error,
// write error, malformed chain, abort and reset
void test_random_mix(Harness& h) {
  start_engine(h);
  const unsigned jobs = unsigned(h.plusarg("jobs", 25));
  unsigned counts[7] = {};
  for (unsigned i = 0; i < jobs; ++i) {
    const char* fabric = set_fabric(h);
    Plan plan = draw_plan(h);
    Event event = draw_event(h);
    const uint64_t build_bytes = uint64_t(plan.build.tuples.size()) * plan.job.build_bytes();
    const uint64_t probe_bytes = uint64_t(plan.probe.tuples.size()) * plan.job.probe_bytes();
    const bool reads = !plan.build.tuples.empty() && !plan.probe.tuples.empty();

    // Put the fault in a header that the engine must read and act on
    if (event == Event::ChainFault) {
      Side& side = h.rng.below(2) ? plan.build : plan.probe;
      const unsigned size = &side == &plan.build ? plan.job.build_bytes() : plan.job.probe_bytes();
      side.chain = true;
      side.chain_spec.partial = false;
      const uint32_t per_page = uint32_t(((4096ull << side.chain_spec.size_code) - 64) / size);
      const uint32_t pages = uint32_t((side.tuples.size() + per_page - 1) / per_page);
      const ChainFault faults[] = {ChainFault::ZeroCount, ChainFault::OverCount, ChainFault::SizeCode,
                                   ChainFault::EarlyLast, ChainFault::NextUnaligned, ChainFault::NextPastEnd};
      side.chain_spec.fault = faults[h.rng.below(pages > 1 ? 6 : 3)];
      const bool needs_next = side.chain_spec.fault >= ChainFault::EarlyLast;
      side.chain_spec.fault_page = unsigned(h.rng.below(needs_next ? pages - 1 : std::max<uint32_t>(pages, 1)));
      if (!reads) event = Event::Clean;
    }
    place(h, plan);

    // Aim the injected error or the abort at a burst that the job must make, in any round
    const lhj_bp::Outcome outcome = lhj_bp::run(plan.job, [&](uint64_t addr) { return h.memory.read(addr); });
    const uint64_t read_bursts = least_read_bursts(plan.job, outcome);
    if (event == Event::ReadError && read_bursts == 0) event = Event::Clean;
    if (event == Event::Abort && read_bursts < 2) event = Event::Clean;
    uint64_t written = std::min<uint64_t>(outcome.count, plan.job.writable_records()) * plan.job.record_bytes();
    for (const auto& list : outcome.deferred) written += list.size() * plan.job.probe_bytes();
    if (event == Event::WriteError && (least_bursts(written) == 0 || outcome.status != lhj_bp::kStatusOk))
      event = Event::Clean;
    if ((event == Event::ReadError || event == Event::Abort) && outcome.status != lhj_bp::kStatusOk &&
        outcome.status != lhj_bp::kStatusOutputFull)
      event = Event::Clean;
    if (event == Event::ReadError) {
      h.hbm.config.errors = {{false, h.rng.below(2) ? tb::kRespSlverr : tb::kRespDecerr, {},
                              long(h.rng.below(read_bursts))}};
      plan.forced_status = lhj_bp::kStatusReadError;
    } else if (event == Event::WriteError) {
      h.hbm.config.errors = {{true, h.rng.below(2) ? tb::kRespSlverr : tb::kRespDecerr, {},
                              long(h.rng.below(least_bursts(written)))}};
      plan.forced_status = lhj_bp::kStatusWriteError;
    } else if (event == Event::Abort) {
      abort_after_reads(plan, 1 + h.rng.below(read_bursts - 1));
    } else if (event == Event::Invalid) {
      progress(format("spoiled field: %s", spoil(h, plan.job)));
    }
    ++counts[unsigned(event)];

    progress(format("[%llu] case: random job %u of %u, %s, %s", (unsigned long long)h.cycle(), i + 1, jobs,
                    event_name(event), fabric));
    if (event == Event::Reset) {
      run_with_reset(h, plan, 200 + (build_bytes + probe_bytes) / 16);
    } else {
      const RunResult result = run_plan(h, plan);
      if (event == Event::Invalid && (result.completion.status == lhj_bp::kStatusOk ||
                                      result.completion.status > lhj_bp::kStatusBadOverflow))
        h.fail("a spoiled descriptor passed validation");
    }
    h.hbm.config.errors.clear();
  }

  std::string tally;
  for (unsigned e = 0; e < 7; ++e) tally += format("%s%s %u", e ? ", " : "", event_name(Event(e)), counts[e]);
  progress(format("%u random jobs: %s", jobs, tally.c_str()));
}

const tb::RegisterTests registration{
    {"random_mix", "random jobs with errors, malformed chains, aborts and resets", test_random_mix},
};

}  // namespace

}  // namespace bp
