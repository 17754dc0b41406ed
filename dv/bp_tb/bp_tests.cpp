// Engine join tests

#include <algorithm>

#include "bp_bench.h"
#include "tests.h"

namespace bp {

using tb::format;
using tb::Harness;
using tb::progress;

namespace {

constexpr uint64_t kAddressLimit = 1ull << 48;

// Place, run and check one plan
RunResult run_case(Harness& h, Plan& plan, const std::string& label) {
  progress(format("[%llu] case: %s", (unsigned long long)h.cycle(), label.c_str()));
  place(h, plan);
  return run_plan(h, plan);
}

// Small sides of duplicated keys, so that most probes match a few build tuples
Plan duplicate_plan(Harness& h, uint32_t n, uint32_t m, unsigned b, unsigned p, bool key64, uint32_t distinct) {
  Plan plan = make_plan(h, 0, 0, b, p, key64);
  KeySpec keys;
  keys.kind = Keys::Duplicates;
  keys.distinct = distinct;
  keys.salt = h.rng.below(1024);
  plan.build.tuples = make_tuples(h.rng, n, b, key64, keys);
  plan.probe.tuples = make_tuples(h.rng, m, p, key64, keys);
  return plan;
}

void test_smoke(Harness& h) {
  if (h.read_reg(kRegId) != kIdValue) h.fail("ID does not read 0x4C484A42");
  start_engine(h);
  Plan first = make_plan(h, 2000, 3000, 0, 0, true);
  first.after_submit = [](Harness& harness, JobChecker&) {
    const uint64_t limit = harness.cycle() + 300;
    while (!(harness.read_reg(kRegStatus) & kStatusBusy))
      if (harness.cycle() > limit) harness.fail("STATUS busy never set while the job runs");
  };
  run_case(h, first, "8-byte tuples, each probe matching one build tuple");
  if (h.read_reg(kRegStatus) & kStatusBusy) h.fail("STATUS busy still set after the completion");
  Plan second = duplicate_plan(h, 150, 120, 1, 2, false, 40);
  second.job.hash_mode = true;
  run_case(h, second, "16-byte build, 32-byte probe, duplicate 32-bit keys, multiply-shift");
}

void test_tuple_sizes(Harness& h) {
  start_engine(h);
  for (unsigned b = 0; b < 4; ++b)
    for (unsigned p = 0; p < 4; ++p) {
      Plan plan = duplicate_plan(h, 100 + uint32_t(h.rng.below(200)), 100 + uint32_t(h.rng.below(200)), b, p,
                                 h.rng.below(2), 60);
      plan.job.bits = 1 + unsigned(h.rng.below(15));
      run_case(h, plan, format("build %u bytes, probe %u bytes", 8u << b, 8u << p));
    }
}

// 64-bit keys that agree in their low 32 bits must not match, and 32-bit keys
// ignore the bytes after the key
void test_key_width(Harness& h) {
  start_engine(h);
  for (bool key64 : {false, true}) {
    Plan plan = duplicate_plan(h, 400, 500, 1, 1, key64, 100);
    if (key64) {
      for (size_t i = 0; i < plan.probe.tuples.size(); i += 3) plan.probe.tuples[i][4 + h.rng.below(4)] ^= 0x40;
    } else {
      for (auto& tuple : plan.probe.tuples) tuple[4 + h.rng.below(4)] = uint8_t(h.rng.next());
    }
    plan.job.bits = 12;
    plan.job.shift = key64 ? 30 : 20;
    run_case(h, plan, key64 ? "64-bit keys that differ only above bit 31" : "32-bit keys");
  }
}

void test_bucket_fn(Harness& h) {
  start_engine(h);
  struct Setting {
    bool hash;
    unsigned bits;
    unsigned shift;
    bool key64;
  };
  const Setting settings[] = {
      {false, 1, 0, true},   {false, 15, 0, true},  {false, 7, 63, true}, {false, 15, 49, true},
      {false, 9, 32, false}, {false, 4, 28, false}, {true, 1, 63, true},  {true, 15, 0, true},
      {true, 15, 49, true},  {true, 11, 40, false}, {false, unsigned(2 + h.rng.below(13)), unsigned(h.rng.below(64)), true},
      {true, unsigned(2 + h.rng.below(13)), unsigned(h.rng.below(64)), false}};
  for (const Setting& setting : settings) {
    Plan plan = duplicate_plan(h, 600, 600, 0, 0, setting.key64, 300);
    plan.job.hash_mode = setting.hash;
    plan.job.bits = setting.bits;
    plan.job.shift = setting.shift;
    run_case(h, plan, format("%s, %u bits, shift %u", setting.hash ? "multiply-shift" : "radix", setting.bits,
                             setting.shift));
  }
}

void test_sources(Harness& h) {
  start_engine(h);
  for (unsigned layout = 1; layout < 4; ++layout)
    for (unsigned code : {0u, 4u}) {
      Plan plan = duplicate_plan(h, 2500, 3000, unsigned(h.rng.below(4)), unsigned(h.rng.below(4)), true, 900);
      plan.build.chain = layout & 1;
      plan.probe.chain = layout & 2;
      plan.build.chain_spec.size_code = plan.probe.chain_spec.size_code = code;
      plan.build.chain_spec.partial = plan.probe.chain_spec.partial = h.rng.below(2);
      run_case(h, plan, format("build %s, probe %s, %u KB pages", plan.build.chain ? "chained" : "dense",
                               plan.probe.chain ? "chained" : "dense", 4u << code));
    }

  // Run partly filled pages of every size
  for (unsigned code = 0; code <= 4; ++code) {
    Plan plan = duplicate_plan(h, 1500, 1500, 0, 1, true, 500);
    plan.build.chain = plan.probe.chain = true;
    plan.build.chain_spec = plan.probe.chain_spec = ChainSpec{code, true};
    run_case(h, plan, format("partly filled %u KB pages on both sides", 4u << code));
  }
}

void test_empty_sides(Harness& h) {
  start_engine(h);
  const std::pair<uint32_t, uint32_t> sizes[] = {{0, 100}, {100, 0}, {0, 0}};
  for (const auto& [n, m] : sizes)
    for (bool chain : {false, true}) {
      Plan plan = make_plan(h, n, m, 0, 0, true);
      plan.build.chain = plan.probe.chain = chain;
      run_case(h, plan, format("N %u, M %u, %s", n, m, chain ? "chained" : "dense"));
    }
}

// N = C and N = C + 1 on 64-byte build tuples (C = 4,096)
void test_capacity_edge(Harness& h) {
  start_engine(h);
  for (uint32_t extra : {0u, 1u}) {
    Plan plan = make_plan(h, 4096 + extra, 2000, 3, 0, true);
    plan.job.bits = 12;
    run_case(h, plan, format("N = C%s on 64-byte tuples", extra ? " + 1" : ""));
  }
  for (uint32_t extra : {0u, 1u}) {
    Plan plan = make_plan(h, 32768 + extra, 3000, 0, 0, false);
    plan.job.bits = 15;
    plan.job.hash_mode = true;
    run_case(h, plan, format("N = C%s on 8-byte tuples", extra ? " + 1" : ""));
  }
}

// Three rounds with N = 2.5 C, so that both regions are written and one is written again
void test_rounds(Harness& h) {
  start_engine(h);
  Plan plan = duplicate_plan(h, 10240, 3000, 3, 1, true, 6000);
  plan.job.bits = 6;
  const RunResult result = run_case(h, plan, "N = 2.5 C on 64-byte tuples");
  if (result.completion.rounds != 3) h.fail(format("%u rounds, expected 3", result.completion.rounds));

  Plan chained = duplicate_plan(h, 10240, 2000, 3, 0, false, 3000);
  chained.job.bits = 9;
  chained.build.chain = chained.probe.chain = true;
  chained.build.chain_spec.size_code = 1;
  chained.build.chain_spec.partial = true;
  run_case(h, chained, "N = 2.5 C from a chain of partly filled pages");
}

// A build side of C + 1 tuples of one key joins in two rounds
void test_hot_rounds(Harness& h) {
  start_engine(h);
  Plan plan = make_plan(h, 0, 0, 3, 3, true);
  KeySpec hot;
  hot.kind = Keys::Hot;
  hot.salt = 7;
  plan.build.tuples = make_tuples(h.rng, 4097, 3, true, hot);
  KeySpec mixed;
  mixed.kind = Keys::Duplicates;
  mixed.distinct = 50;
  mixed.salt = 7;
  plan.probe.tuples = make_tuples(h.rng, 100, 3, true, mixed);
  for (size_t i = 0; i < 3; ++i) set_key(plan.probe.tuples[i * 7], key_at(0, 7, true), true);
  plan.job.bits = 8;
  const RunResult result = run_case(h, plan, "C + 1 build tuples of one key");
  if (result.completion.rounds != 2) h.fail(format("%u rounds, expected 2", result.completion.rounds));
}

// M * P off a 64-byte multiple with every probe deferred, so region 1 starts at
// a rounded offset and the guard follows the second region directly
void test_overflow_layout(Harness& h) {
  start_engine(h);
  for (const auto& [m, p] : {std::pair<uint32_t, unsigned>{13, 0}, {7, 1}, {3, 2}, {1, 0}}) {
    Plan plan = make_plan(h, 0, 0, 0, p, true);
    KeySpec unique;
    unique.salt = 3;
    plan.build.tuples = make_tuples(h.rng, 32769, 0, true, unique);
    const uint64_t hot = key_at(32768, 3, true);
    plan.probe.tuples = make_tuples(h.rng, m, p, true, unique);
    for (auto& tuple : plan.probe.tuples) set_key(tuple, hot, true);
    plan.job.bits = 3;
    const RunResult result = run_case(h, plan, format("%u probes of %u bytes, all deferred", m, 8u << p));
    if (result.expected.deferred.empty() || result.expected.deferred[0].size() != m)
      h.fail("the model does not defer every probe, so the case misses its purpose");
  }
}

void test_output_capacity(Harness& h) {
  start_engine(h);
  const Output kinds[] = {Output::Zero, Output::Partial, Output::Exact, Output::Ample};
  for (Output kind : kinds)
    for (unsigned p : {0u, 2u}) {
      Plan plan = duplicate_plan(h, 300, 400, 1, p, true, 80);
      plan.output = kind;
      plan.partial_records = h.rng.below(join_count(plan.build.tuples, plan.probe.tuples, true));
      const char* names[] = {"ample", "exact", "partial", "zero"};
      run_case(h, plan, format("%s output capacity, %u-byte records", names[unsigned(kind)], plan.job.record_bytes()));
    }
}

// One case per validation code, and the table order where two fail
void test_validation(Harness& h) {
  start_engine(h);
  struct Case {
    const char* name;
    uint8_t status;
    void (*spoil)(Harness&, lhj_bp::Job&);
  };
  const Case cases[] = {
      {"zero bucket bits", lhj_bp::kStatusBadBits, [](Harness&, lhj_bp::Job& j) { j.bits = 0; }},
      {"build size code 4", lhj_bp::kStatusBadTuple, [](Harness&, lhj_bp::Job& j) { j.build_code = 4; }},
      {"probe size code 7", lhj_bp::kStatusBadTuple, [](Harness&, lhj_bp::Job& j) { j.probe_code = 7; }},
      {"unaligned build chain", lhj_bp::kStatusBadPage,
       [](Harness& h, lhj_bp::Job& j) { j.build_chain = true, j.build_addr = (j.build_addr & ~0xFFFull) + 64 * (1 + h.rng.below(63)); }},
      {"unaligned probe chain", lhj_bp::kStatusBadPage,
       [](Harness&, lhj_bp::Job& j) { j.probe_chain = true, j.probe_addr = (j.probe_addr & ~0xFFFull) | 0x800; }},
      {"unaligned output", lhj_bp::kStatusBadOutAddr, [](Harness&, lhj_bp::Job& j) { j.out_addr += 32; }},
      {"unaligned overflow", lhj_bp::kStatusBadOvfAddr, [](Harness&, lhj_bp::Job& j) { j.ovf_addr += 8; }},
      {"even constant", lhj_bp::kStatusBadHash,
       [](Harness&, lhj_bp::Job& j) { j.hash_mode = true, j.hash_const &= ~1ull; }},
      {"build range past 2^48", lhj_bp::kStatusBadRange,
       [](Harness&, lhj_bp::Job& j) { j.build_addr = kAddressLimit - 8ull * j.build_count + 1; }},
      {"output range past 2^48", lhj_bp::kStatusBadRange,
       [](Harness&, lhj_bp::Job& j) { j.out_addr = kAddressLimit - 64, j.out_capacity = 65; }},
      {"overflow range past 2^48", lhj_bp::kStatusBadRange,
       [](Harness&, lhj_bp::Job& j) { j.ovf_addr = kAddressLimit - 4096, j.ovf_length = 4097; }},
      {"overflow one byte short", lhj_bp::kStatusBadOverflow,
       [](Harness&, lhj_bp::Job& j) { j.build_count = 32769, j.ovf_length = 2 * j.region_bytes() - 1; }},
      {"bits and hash both bad", lhj_bp::kStatusBadBits,
       [](Harness&, lhj_bp::Job& j) { j.bits = 0, j.hash_mode = true, j.hash_const = 2; }},
      {"page and range both bad", lhj_bp::kStatusBadPage,
       [](Harness&, lhj_bp::Job& j) { j.probe_chain = true, j.probe_addr = (j.probe_addr & ~0xFFFull) + 64, j.out_addr = kAddressLimit - 64, j.out_capacity = 128; }},
  };
  for (const Case& c : cases) {
    Plan plan = make_plan(h, 40, 40, 0, 0, true);
    place(h, plan);
    c.spoil(h, plan.job);
    progress(format("[%llu] case: %s", (unsigned long long)h.cycle(), c.name));
    const RunResult result = run_plan(h, plan);
    if (result.completion.status != c.status)
      h.fail(format("%s completed with 0x%02x, expected 0x%02x", c.name, result.completion.status, c.status));
  }

  // Accept a range that ends exactly at 2^48
  Plan edge = make_plan(h, 40, 40, 0, 0, true);
  place(h, edge);
  edge.job.ovf_addr = kAddressLimit - 4096;
  edge.job.ovf_length = 4096;
  progress("case: overflow range ending at 2^48");
  run_plan(h, edge);
}

// A malformed chain of each kind, each followed by a clean job
void test_chain_errors(Harness& h) {
  start_engine(h);
  const std::pair<ChainFault, const char*> faults[] = {
      {ChainFault::ZeroCount, "tuple count zero"},        {ChainFault::OverCount, "count above the page capacity"},
      {ChainFault::SizeCode, "size code above 4"},        {ChainFault::EarlyLast, "last-page flag too early"},
      {ChainFault::NextUnaligned, "unaligned next page"}, {ChainFault::NextPastEnd, "next page past 2^48"}};
  for (const auto& [fault, name] : faults)
    for (bool build_side : {true, false}) {
      Plan plan = duplicate_plan(h, 1200, 1200, 1, 1, true, 300);
      Side& side = build_side ? plan.build : plan.probe;
      plan.build.chain = plan.probe.chain = true;
      side.chain_spec.fault = fault;
      side.chain_spec.fault_page = unsigned(h.rng.below(4));
      const RunResult result = run_case(h, plan, format("%s side: %s on page %u", build_side ? "build" : "probe", name,
                                                        side.chain_spec.fault_page));
      if (result.completion.status != lhj_bp::kStatusChainError) h.fail("chain error not reported");

      Plan clean = duplicate_plan(h, 300, 300, 0, 0, true, 100);
      clean.build.chain = true;
      run_case(h, clean, "clean job after the chain error");
    }
}

// Zipf keys on both sides, and one hot key shared by every tuple
void test_skew(Harness& h) {
  start_engine(h);
  for (double exponent : {1.0, 1.5}) {
    Plan plan = make_plan(h, 0, 0, 0, 0, true);
    KeySpec zipf;
    zipf.kind = Keys::Zipf;
    zipf.distinct = 2000;
    zipf.zipf_s = exponent;
    zipf.salt = h.rng.below(1024);
    plan.build.tuples = make_tuples(h.rng, 4000, 0, true, zipf);
    plan.probe.tuples = make_tuples(h.rng, 800, 0, true, zipf);
    plan.job.bits = 11;
    plan.job.hash_mode = true;
    run_case(h, plan, format("Zipf %.1f keys on both sides", exponent));
  }

  Plan hot = make_plan(h, 0, 0, 1, 0, false);
  KeySpec one;
  one.kind = Keys::Hot;
  one.hot_index = h.rng.below(1000);
  hot.build.tuples = make_tuples(h.rng, 2000, 1, false, one);
  hot.probe.tuples = make_tuples(h.rng, 40, 0, false, one);
  hot.job.bits = 13;
  run_case(h, hot, "one key in every tuple of both sides");
}

// Jobs submitted together, so that each starts as the previous one completes.
// The job checker follows one job at a time, so these are checked from memory.
void test_back_to_back(Harness& h) {
  start_engine(h);
  const unsigned jobs = 10;
  std::vector<Plan> plans;
  std::vector<lhj_bp::Outcome> outcomes;
  for (unsigned i = 0; i < jobs; ++i) {
    plans.push_back(duplicate_plan(h, 200 + uint32_t(h.rng.below(3000)), 200 + uint32_t(h.rng.below(2000)),
                                   unsigned(h.rng.below(4)), unsigned(h.rng.below(4)), h.rng.below(2), 400));
    Plan& plan = plans.back();
    plan.job.tag = uint16_t(0x7700 + i);
    plan.job.bits = 4 + unsigned(h.rng.below(12));
    plan.job.hash_mode = h.rng.below(2);
    plan.build.chain = h.rng.below(2);
    if (i == 4) plan.output = Output::Zero;
    place(h, plan);
    outcomes.push_back(lhj_bp::run(plan.job, [&](uint64_t addr) { return h.memory.read(addr); }));
  }
  for (const Plan& plan : plans) submit(h, plan.job);
  progress(format("[%llu] %u jobs submitted", (unsigned long long)h.cycle(), jobs));

  for (unsigned i = 0; i < jobs; ++i) {
    const Plan& plan = plans[i];
    const lhj_bp::Outcome& want = outcomes[i];
    const Completion c = wait_completion(h, 400000, format("job %u of the batch", i));
    progress(format("[%llu] completion %s", (unsigned long long)h.cycle(), describe(c).c_str()));
    if (c.tag != plan.job.tag || c.status != want.status || c.rounds != want.rounds || c.count != want.count)
      h.fail(format("completion %s, model %s", describe(c).c_str(), lhj_bp::summary(want).c_str()));

    // Read the records back and compare them with the model's
    const unsigned size = plan.job.record_bytes();
    const uint64_t written = std::min<uint64_t>(c.count, plan.job.writable_records());
    std::vector<Bytes> records(written, Bytes(size));
    for (uint64_t r = 0; r < written; ++r) h.memory.read_block(plan.job.out_addr + r * size, records[r].data(), size);
    std::sort(records.begin(), records.end());
    const bool full = c.count > written;
    if (full ? !std::includes(want.records.begin(), want.records.end(), records.begin(), records.end())
             : records != want.records)
      h.fail(format("records of job %u differ from the model", i));
    for (const GuardBand& guard : plan.guards)
      for (size_t k = 0; k < guard.pattern.size(); ++k)
        if (h.memory.read(guard.addr + k) != guard.pattern[k]) h.fail(format("guard byte of job %u changed", i));
    h.write_reg(kRegEvents, 0x7);
  }
}

// Random jobs on a fabric with random latency, backpressure and gaps on every channel
void test_random(Harness& h) {
  busy_fabric(h);
  start_engine(h);
  const unsigned jobs = unsigned(h.plusarg("jobs", 12));
  for (unsigned i = 0; i < jobs; ++i) {
    const unsigned b = unsigned(h.rng.below(4)), p = unsigned(h.rng.below(4));
    const bool key64 = h.rng.below(2);
    const uint32_t capacity = 262144u >> (3 + b);
    uint32_t n = uint32_t(h.rng.below(3000));
    if (h.rng.below(6) == 0) n = capacity + uint32_t(h.rng.below(capacity / 2));
    const uint32_t m = uint32_t(h.rng.below(3000));

    // Keep the record count and the chain steps of the probes to a few hundred thousand
    const uint64_t pairs = uint64_t(std::max<uint32_t>(n, 1)) * std::max<uint32_t>(m, 1);
    const uint32_t distinct = std::max<uint32_t>(1 + uint32_t(h.rng.below(2 * std::max<uint32_t>(n, 1))),
                                                 uint32_t(pairs / 100000 + 1));
    unsigned fewest_bits = 1;
    while (fewest_bits < 15 && (pairs >> fewest_bits) > 500000) ++fewest_bits;
    Plan plan = duplicate_plan(h, n, m, b, p, key64, distinct);
    if (h.rng.below(4) == 0) {
      KeySpec zipf;
      zipf.kind = Keys::Zipf;
      zipf.distinct = 500;
      zipf.salt = h.rng.below(16);
      plan.build.tuples = make_tuples(h.rng, n, b, key64, zipf);
      plan.probe.tuples = make_tuples(h.rng, m, p, key64, zipf);
    }
    plan.job.hash_mode = h.rng.below(2);
    plan.job.bits = fewest_bits + unsigned(h.rng.below(16 - fewest_bits));
    plan.job.shift = plan.job.hash_mode ? unsigned(h.rng.below(64 - plan.job.bits)) : unsigned(h.rng.below(8));
    plan.build.chain = h.rng.below(3) == 0;
    plan.probe.chain = h.rng.below(3) == 0;
    plan.build.chain_spec = ChainSpec{unsigned(h.rng.below(5)), bool(h.rng.below(2))};
    plan.probe.chain_spec = ChainSpec{unsigned(h.rng.below(5)), bool(h.rng.below(2))};
    const unsigned output = unsigned(h.rng.below(8));
    plan.output = output == 0 ? Output::Zero : output == 1 ? Output::Partial : Output::Ample;
    plan.partial_records = h.rng.below(1 + join_count(plan.build.tuples, plan.probe.tuples, key64));
    run_case(h, plan, format("random job %u of %u", i + 1, jobs));
  }
}

const tb::RegisterTests registration{
    {"smoke", "two small joins", test_smoke},
    {"tuple_sizes", "all 16 pairs of build and probe tuple sizes", test_tuple_sizes},
    {"key_width", "32- and 64-bit keys", test_key_width},
    {"bucket_fn", "radix and multiply-shift, bucket bits and shifts at their ends", test_bucket_fn},
    {"sources", "dense and chained sources on each side, 4 to 64 KB pages", test_sources},
    {"empty_sides", "empty build and probe sides", test_empty_sides},
    {"capacity_edge", "N = C and N = C + 1", test_capacity_edge},
    {"rounds", "three rounds with N = 2.5 C", test_rounds},
    {"hot_rounds", "C + 1 build tuples of one key in two rounds", test_hot_rounds},
    {"overflow_layout", "deferred regions off a 64-byte multiple", test_overflow_layout},
    {"output_capacity", "zero, partial, exact and ample output capacity", test_output_capacity},
    {"validation", "every validation code", test_validation},
    {"chain_errors", "malformed chains of each kind", test_chain_errors},
    {"skew", "Zipf keys and one hot key", test_skew},
    {"back_to_back", "ten jobs submitted together", test_back_to_back},
    {"random", "random jobs with backpressure and random latency", test_random},
};

}  // namespace

}  // namespace bp
