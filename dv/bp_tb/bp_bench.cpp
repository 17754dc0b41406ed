// Engine testbench helpers

#include "bp_bench.h"

#include <algorithm>
#include <unordered_map>

namespace bp {

using tb::format;
using tb::hex;
using tb::progress;

Plan make_plan(tb::Harness& h, uint32_t build_count, uint32_t probe_count, unsigned build_code, unsigned probe_code,
               bool key64) {
  Plan plan;
  lhj_bp::Job& job = plan.job;
  job.build_code = build_code;
  job.probe_code = probe_code;
  job.key64 = key64;
  job.hash_mode = false;
  job.bits = 10;
  job.shift = 0;
  job.hash_const = h.rng.next() | 1;
  job.tag = uint16_t(h.rng.next());
  job.irq = true;

  KeySpec keys;
  keys.salt = h.rng.below(1u << 10);
  plan.build.tuples = make_tuples(h.rng, build_count, build_code, key64, keys);
  plan.probe.tuples = probe_from(h.rng, plan.build.tuples, probe_count, probe_code, key64);
  return plan;
}

uint64_t join_count(const std::vector<Bytes>& build, const std::vector<Bytes>& probe, bool key64) {
  auto key = [&](const Bytes& tuple) {
    uint64_t value = 0;
    for (unsigned i = 0; i < (key64 ? 8u : 4u); ++i) value |= uint64_t(tuple[i]) << (8 * i);
    return value;
  };
  std::unordered_map<uint64_t, uint64_t> counts;
  for (const Bytes& tuple : build) ++counts[key(tuple)];
  uint64_t total = 0;
  for (const Bytes& tuple : probe) {
    auto found = counts.find(key(tuple));
    if (found != counts.end()) total += found->second;
  }
  return total;
}

void add_guard(tb::Harness& h, Plan& plan, uint64_t addr) {
  GuardBand guard{addr, Bytes(plan.guard_bytes)};
  for (auto& byte : guard.pattern) byte = uint8_t(h.rng.next());
  h.memory.write_block(addr, guard.pattern.data(), guard.pattern.size());
  plan.guards.push_back(guard);
}

void place(tb::Harness& h, Plan& plan) {
  lhj_bp::Job& job = plan.job;
  const unsigned build_size = job.build_bytes(), probe_size = job.probe_bytes();
  Arena arena(h.rng, 0x0000'1000'0000'0000ull + h.rng.below(1u << 20) * 4096);

  // Store the sources
  if (!plan.build.chain && !plan.build.offset) plan.build.offset = h.rng.below(4096);
  if (!plan.probe.chain && !plan.probe.offset) plan.probe.offset = h.rng.below(4096);
  place_side(h.memory, h.rng, arena, plan.build, build_size);
  place_side(h.memory, h.rng, arena, plan.probe, probe_size);
  set_sources(plan);
  place_areas(h, plan, arena);
}

void set_sources(Plan& plan) {
  lhj_bp::Job& job = plan.job;
  job.build_addr = plan.build.addr;
  job.probe_addr = plan.probe.addr;
  job.build_count = uint32_t(plan.build.tuples.size());
  job.probe_count = uint32_t(plan.probe.tuples.size());
  job.build_chain = plan.build.chain;
  job.probe_chain = plan.probe.chain;
}

void place_areas(tb::Harness& h, Plan& plan, Arena& arena) {
  lhj_bp::Job& job = plan.job;

  // Size the output range
  const uint64_t record = job.record_bytes();
  const uint64_t count = join_count(plan.build.tuples, plan.probe.tuples, job.key64);
  switch (plan.output) {
    case Output::Ample: job.out_capacity = (count + 1 + h.rng.below(8)) * record + 64 * h.rng.below(4); break;
    case Output::Exact: job.out_capacity = count * record; break;
    case Output::Partial: job.out_capacity = plan.partial_records * record + 1 + h.rng.below(record - 1); break;
    case Output::Zero: job.out_capacity = 0; break;
  }
  job.out_addr = arena.take(job.out_capacity + plan.guard_bytes + 4096) + 64 * h.rng.below(32);
  add_guard(h, plan, job.out_addr + job.out_capacity);

  // Give every job an overflow area, so that a stray deferred write is caught
  if (plan.overflow) {
    job.ovf_length = 2 * job.region_bytes();
    job.ovf_addr = arena.take(job.ovf_length + plan.guard_bytes + 4096) + 64 * h.rng.below(32);
    add_guard(h, plan, job.ovf_addr + job.ovf_length);
  }
  progress(format("job %u: N %u x %u B, M %u x %u B%s%s, %s keys, %s %u bits shift %u, %llu pairs, capacity %llu",
                  job.tag, job.build_count, job.build_bytes(), job.probe_count, job.probe_bytes(), job.build_chain ? ", R chained" : "",
                  job.probe_chain ? ", S chained" : "", job.key64 ? "64-bit" : "32-bit",
                  job.hash_mode ? "multiply-shift" : "radix", job.bits, job.shift, (unsigned long long)count,
                  (unsigned long long)job.out_capacity));
}

void submit_words(tb::Harness& h, const std::array<uint32_t, 16>& words) {
  for (unsigned word = 0; word < 16; ++word) h.write_reg(kRegDesc0 + 4 * word, words[word]);
  h.write_reg(kRegSubmit, 1);
}

std::array<uint32_t, 16> invalid_descriptor(uint16_t tag, bool irq) {
  lhj_bp::Job job;
  job.bits = 0;
  job.tag = tag;
  job.irq = irq;
  return job.descriptor();
}

// Descriptor words as the bench encodes them, to cross-check the model's encoder
static std::array<uint32_t, 16> encode(const lhj_bp::Job& job) {
  std::array<uint32_t, 16> words{};
  words[0] = uint32_t(job.build_addr);
  words[1] = uint32_t(job.build_addr >> 32) & 0xFFFF;
  words[2] = uint32_t(job.probe_addr);
  words[3] = uint32_t(job.probe_addr >> 32) & 0xFFFF;
  words[4] = job.build_count;
  words[5] = job.probe_count;
  words[6] = (job.build_code & 7) | (job.probe_code & 7) << 4 | uint32_t(job.key64) << 8 | uint32_t(job.hash_mode) << 9 |
             uint32_t(job.build_chain) << 10 | uint32_t(job.probe_chain) << 11 | (job.bits & 0xF) << 16 |
             (job.shift & 0x3F) << 24 | uint32_t(job.irq) << 31;
  words[7] = uint32_t(job.hash_const);
  words[8] = uint32_t(job.hash_const >> 32);
  words[9] = uint32_t(job.out_addr);
  words[10] = (uint32_t(job.out_addr >> 32) & 0xFFFF) | uint32_t(job.tag) << 16;
  words[11] = uint32_t(job.out_capacity);
  words[12] = uint32_t(job.out_capacity >> 32) & 0xFFFF;
  words[13] = uint32_t(job.ovf_addr);
  words[14] = (uint32_t(job.ovf_addr >> 32) & 0xFFFF) | (uint32_t(job.ovf_length >> 32) & 0xFFFF) << 16;
  words[15] = uint32_t(job.ovf_length);
  return words;
}

void submit(tb::Harness& h, const lhj_bp::Job& job) {
  const std::array<uint32_t, 16> words = job.descriptor();
  const std::array<uint32_t, 16> mine = encode(job);
  for (unsigned word = 0; word < 16; ++word)
    if (words[word] != mine[word])
      h.fail(format("descriptor word %u: the model encodes %s, the bench %s", word, hex(words[word]).c_str(),
                    hex(mine[word]).c_str()));
  submit_words(h, words);
}

unsigned completions_waiting(tb::Harness& h) { return h.read_reg(kRegCplCount) & 0x7F; }

Completion pop_completion(tb::Harness& h) {
  Completion c;
  const uint32_t low = h.read_reg(kRegCplHeadLo);
  c.tag = uint16_t(low & 0xFFFF);
  c.status = uint8_t(low >> 16);
  c.rounds = h.read_reg(kRegCplHeadRounds);
  c.count = h.read_reg(kRegCplCountLo);
  c.count |= uint64_t(h.read_reg(kRegCplCountHi)) << 32;
  h.write_reg(kRegCplPop, 1);
  return c;
}

Completion wait_completion(tb::Harness& h, uint64_t timeout, const std::string& what) {
  const uint64_t limit = h.cycle() + timeout;
  while (completions_waiting(h) == 0) {
    if (h.cycle() > limit) h.fail(format("no completion for %s within %llu cycles", what.c_str(),
                                         (unsigned long long)timeout));
    h.step(32);
  }
  return pop_completion(h);
}

void apply_rules(tb::Harness& h) {
  tb::WriteRules& rules = h.checker.write_rules;
  rules.max_len = 15;
  rules.align_to_length = false;
  rules.boundary = 512;
  rules.max_outstanding = 16;
  rules.ids = 16;
  h.checker.check_read_windows = false;
}

void start_engine(tb::Harness& h) {
  apply_rules(h);
  if (h.plusarg("busy", 0)) busy_fabric(h);
  h.write_reg(kRegControl, kControlEnable);
  h.write_reg(kRegIrqEnable, kEventCompletion);
  const uint64_t limit = h.cycle() + kSweepLimit;
  while (h.read_reg(kRegStatus) & kStatusSweeping)
    if (h.cycle() > limit) h.fail("head table sweep after reset did not end");
}

void fixed_fabric(tb::Harness& h) {
  h.hbm.config = tb::HbmConfig{};
  h.hbm.config.fixed_latency = true;
  h.hbm.config.fixed_cycles = 120;
  h.lite_random = false;
}

void busy_fabric(tb::Harness& h) {
  h.hbm.config = tb::HbmConfig{};
  h.hbm.config.backpressure = true;
  h.hbm.config.gaps = true;
  h.hbm.config.interleave_reads = true;
}

uint64_t job_budget(const Plan& plan, uint64_t count) {
  const lhj_bp::Job& job = plan.job;

  // Count the chain steps of the probes, which grow with the square of a crowded bucket
  uint64_t steps = 0;
  if (lhj_bp::validate(job) == lhj_bp::kStatusOk) {
    std::unordered_map<uint32_t, uint64_t> bucket_sizes;
    for (const Bytes& tuple : plan.build.tuples) ++bucket_sizes[lhj_bp::bucket(job, lhj_bp::key_of(job, tuple.data()))];
    for (const Bytes& tuple : plan.probe.tuples) {
      auto found = bucket_sizes.find(lhj_bp::bucket(job, lhj_bp::key_of(job, tuple.data())));
      if (found != bucket_sizes.end()) steps += found->second;
    }
  }

  const uint64_t rounds = job.build_count / std::max<uint32_t>(1, job.node_capacity()) + 1;
  const uint64_t beats = (uint64_t(job.build_count) * job.build_bytes() + uint64_t(job.probe_count) * job.probe_bytes() +
                          count * job.record_bytes()) / 32;
  return 50000 + 8 * beats * rounds * rounds + 16 * (uint64_t(job.build_count) + job.probe_count) * rounds + 4 * steps;
}

RunResult run_plan(tb::Harness& h, Plan& plan) {
  const lhj_bp::Job& job = plan.job;
  RunResult result;

  // Run the model before the job writes memory
  result.expected = lhj_bp::run(job, [&](uint64_t addr) { return h.memory.read(addr); });
  progress(format("job %u: model %s", job.tag, lhj_bp::summary(result.expected).c_str()));
  const uint64_t independent = join_count(plan.build.tuples, plan.probe.tuples, job.key64);
  const bool joined = result.expected.status == lhj_bp::kStatusOk || result.expected.status == lhj_bp::kStatusOutputFull;
  if (joined && result.expected.count != independent)
    h.fail(format("model counts %llu records, the bench %llu", (unsigned long long)result.expected.count,
                  (unsigned long long)independent));

  JobChecker checker(h, job, plan.build, plan.probe, result.expected);
  checker.guards = plan.guards;
  checker.ends_in_error = plan.forced_status >= 0 || result.expected.status == lhj_bp::kStatusChainError;

  // Submit and wait
  h.hbm.clear_logs();
  result.submit_cycle = h.cycle();
  const bool irq_enabled = h.read_reg(kRegIrqEnable) & kEventCompletion;
  submit(h, job);
  if (plan.after_submit) plan.after_submit(h, checker);
  const uint64_t budget = job_budget(plan, independent);
  h.set_deadline(h.cycle() + budget + 20000, format("job %u", job.tag));
  result.completion = wait_completion(h, budget, format("job %u", job.tag));
  h.clear_deadline();
  result.end_cycle = h.cycle();
  const Completion& c = result.completion;
  progress(format("[%llu] job %u: completion %s", (unsigned long long)h.cycle(), job.tag, describe(c).c_str()));

  // Compare the completion with the model
  const uint8_t status = plan.forced_status >= 0 ? uint8_t(plan.forced_status) : result.expected.status;
  const bool error_end = plan.forced_status >= 0;
  const uint32_t rounds_low = plan.rounds_low >= 0 ? uint32_t(plan.rounds_low) : 1;
  const uint32_t rounds_high = plan.rounds_high >= 0 ? uint32_t(plan.rounds_high) : result.expected.rounds;
  if (c.tag != job.tag || c.status != status || c.count != (error_end ? 0 : result.expected.count) ||
      (error_end ? (c.rounds < rounds_low || c.rounds > rounds_high) : c.rounds != result.expected.rounds))
    h.fail(format("completion %s, expected tag %u status 0x%02x rounds %u count %llu", describe(c).c_str(), job.tag,
                  status, result.expected.rounds, (unsigned long long)(error_end ? 0 : result.expected.count)));
  if (job.irq && irq_enabled && !checker.irq_cycle) h.fail("no interrupt for a job that asks for one");

  checker.finish(c);
  h.write_reg(kRegEvents, 0x7);

  // Measure the phase windows
  if (checker.saw_build_read && checker.saw_probe_read) {
    result.build_cycles = checker.first_probe_read - checker.first_build_read;
    const uint64_t end = checker.saw_b ? checker.last_b : checker.last_r;
    if (end > checker.first_probe_read) result.probe_cycles = end - checker.first_probe_read;
  }
  progress(format("job %u: checked, %llu reads, %llu writes, build phase %llu cycles, probe phase %llu cycles",
                  job.tag, (unsigned long long)checker.reads, (unsigned long long)checker.writes,
                  (unsigned long long)result.build_cycles, (unsigned long long)result.probe_cycles));
  return result;
}

}  // namespace bp
