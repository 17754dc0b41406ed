// Engine abort

#include <algorithm>
#include <climits>
#include <functional>
#include <map>
#include <vector>

#include "control_kit.h"
#include "job_builder.h"
#include "job_runner.h"
#include "lhj_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kAbort = LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT;
constexpr unsigned kQuietCycles = 100;
constexpr unsigned kReleaseLead = 48;
constexpr unsigned kRepeats = 4;

using Trigger = std::function<bool(const Flow&, uint64_t)>;

// Tests named paged_ run on the paged build, the others on the contiguous one
Kit& expect_build(Kit& kit) {
  const bool paged = kit.h.test.rfind("paged_", 0) == 0;
  if (kit.paged != paged)
    kit.h.fail(format("test %s needs the %s build, BUILD_INFO says %s", kit.h.test.c_str(),
                      paged ? "paged" : "contiguous", kit.paged ? "paged" : "contiguous"));
  return kit;
}

void expect_build(Kit& kit, bool paged) {
  if (kit.paged != paged)
    kit.h.fail(format("this test needs the %s build, BUILD_INFO says %s", paged ? "paged" : "contiguous",
                      kit.paged ? "paged" : "contiguous"));
}

uint64_t pass_bursts(const lhj::Job& j) {
  if (j.length == 0) return 0;
  const uint64_t last = j.in_addr + j.in_bytes() - 1;
  return last / 512 - j.in_addr / 512 + 1;
}

// How an abort trial is set up and what it must end with
struct Plan {
  Trigger trigger;
  std::function<void(Probe&)> wait;
  std::function<uint8_t(const Flow&)> status;
  bool watch_error = false;
};

// Run job A to its completion with the abort of the plan, and job B behind it
// when given (contiguous build). Checks the rules on requests after the abort,
// the completion bound, the record, EVENTS and the bytes written.
Flow run_abort(Kit& kit, JobCase& a, JobCase* b, const Plan& plan) {
  Harness& h = kit.h;
  a.job.irq = true;
  a.error_injected = true;
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);
  kit.begin(b ? std::vector<const JobCase*>{&a, b} : std::vector<const JobCase*>{&a});
  h.checker.watch_abort = plan.watch_error;
  const size_t pages_before = kit.ring.queued();

  Flow flow;
  {
    Probe probe(h, a.job, kit.paged);
    if (b) {
      probe.exclude({b->job.in_addr & ~uint64_t(kBeatBytes - 1), b->job.in_addr + b->job.in_bytes()});
      probe.exclude({b->job.out_addr, b->job.out_addr + b->job.in_bytes()});
      probe.exclude({b->job.meta_addr, b->job.meta_addr + b->job.meta_bytes()});
    }
    h.submit(a.job);
    progress(format("[%llu] submit '%s': %s", (unsigned long long)h.cycle(), a.label.c_str(), describe(a.job).c_str()));
    if (b) {
      h.submit(b->job);
      progress(format("[%llu] submit '%s' behind it", (unsigned long long)h.cycle(), b->label.c_str()));
    }

    // Abort on the trigger, or where the wait decides
    h.set_deadline(h.cycle() + kit.bound(a.job), format("job '%s'", a.label.c_str()));
    if (plan.wait)
      plan.wait(probe);
    else
      probe.arm(plan.trigger, kAbort);
    while (!probe.flow.irq_rise || !probe.writes_done()) h.step();
    h.step(8);
    h.clear_deadline();
    flow = probe.flow;
    if (probe.abort_index() == ~size_t(0))
      throw TestFailure(format("test setup: job '%s' completed before its abort point", a.label.c_str()));
  }
  h.checker.watch_abort = false;

  // Decide the status from where the abort landed
  a.expect_status = plan.status(flow);
  a.expect_count = a.expect_status == LHJ_STATUS_OK ? a.job.length : 0;
  a.error_injected = a.expect_status != LHJ_STATUS_OK;
  progress(format("  abort handshake at %llu, first error at %llu, last response at %llu, irq_o rose at %llu",
                  (unsigned long long)flow.abort_handshake, (unsigned long long)flow.error_cycle,
                  (unsigned long long)flow.last_response, (unsigned long long)flow.irq_rise));
  kit.wait_records(1, 4000, "the record of " + a.label);
  kit.pop_expect(a);

  // Check the requests and the completion bound of an aborted job
  if (a.expect_status != LHJ_STATUS_OK) {
    if (flow.new_requests)
      h.fail(format("job '%s': %s, after the abort write handshake of cycle %llu (%llu new requests)",
                    a.label.c_str(), flow.first_new_request.c_str(), (unsigned long long)flow.abort_handshake,
                    (unsigned long long)flow.new_requests));
    if (flow.open_at_irq)
      h.fail(format("job '%s': completion seen at cycle %llu with %llu requests of the job still open",
                    a.label.c_str(), (unsigned long long)flow.irq_rise, (unsigned long long)flow.open_at_irq));
    uint64_t stop = flow.abort_handshake;
    if (flow.error && flow.error_cycle < stop) stop = flow.error_cycle;
    const uint64_t reference = std::max(stop, flow.last_response);
    if (flow.irq_rise > reference + kAbortBound + kIrqLag)
      h.fail(format("job '%s': irq_o rose at cycle %llu, %llu cycles after cycle %llu, the later of the abort and "
                    "the last response, where %u + %u is the bound",
                    a.label.c_str(), (unsigned long long)flow.irq_rise,
                    (unsigned long long)(flow.irq_rise - reference), (unsigned long long)reference, kAbortBound,
                    kIrqLag));
    progress(format("  completion seen %llu cycles after cycle %llu", (unsigned long long)(flow.irq_rise - reference),
                    (unsigned long long)reference));
  }
  const uint32_t want = LHJ_EVENT_COMPLETION | (a.expect_status != LHJ_STATUS_OK ? LHJ_EVENT_JOB_ERROR : 0);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_COMPLETION | LHJ_EVENT_JOB_ERROR, want, "EVENTS after job '" + a.label + "'");
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);

  // Check the bytes of both jobs
  std::vector<JobCase> jobs{a};
  std::vector<uint64_t> taken{0};
  if (kit.paged) taken[0] = pages_before - kit.ring.count();
  if (b) {
    kit.wait_records(1, kit.bound(b->job), "the job behind " + a.label);
    kit.pop_expect(*b);
    jobs.push_back(*b);
    taken.push_back(b->expected.pages_needed);
  }
  kit.check(jobs, taken);
  return flow;
}

uint8_t aborted(const Flow&) { return LHJ_STATUS_ABORTED; }

// Phases of a contiguous job

struct Phase {
  const char* name;
  uint32_t length;
  unsigned bits;
};

void abort_phase(Kit& kit, const Phase& phase, Trigger trigger,
                 std::function<void(const Flow&, const lhj::Job&)> hit) {
  Harness& h = kit.h;
  fixed_fabric(h);
  JobCase a = kit.prepare(kit.job(phase.length, LHJ_TUPLE_8, phase.bits), format("abort in the %s", phase.name));
  JobCase b = kit.prepare(kit.job(3000, LHJ_TUPLE_8, phase.bits), format("job after the abort in the %s", phase.name));
  Plan plan;
  plan.trigger = std::move(trigger);
  plan.status = aborted;
  const Flow flow = run_abort(kit, a, &b, plan);
  hit(flow, a.job);
  progress(format("[%llu] abort in the %s: %llu read beats, %llu output and %llu metadata AWs before it",
                  (unsigned long long)h.cycle(), phase.name, (unsigned long long)flow.at_abort.read_beats,
                  (unsigned long long)flow.at_abort.data_aws, (unsigned long long)flow.at_abort.meta_aws));
}

void test_abort_phases(Harness& h) {
  Kit kit(h);
  expect_build(kit, false);

  // Count pass
  {
    const Phase phase{"count pass", 20000, 12};
    const double share = 0.05 + 0.45 * h.rng.unit();
    abort_phase(kit, phase, [=](const Flow& f, uint64_t) { return f.read_beats >= 1 + uint64_t(share * f.beats); },
                [&](const Flow& f, const lhj::Job&) {
                  if (f.at_abort.read_beats >= f.beats) throw TestFailure("test setup: the count pass had ended");
                  if (f.data_aws || f.meta_aws) h.fail("writes issued by a job aborted in its count pass");
                });
  }

  // Prefix, between the last beat of the count pass and the second pass
  {
    const Phase phase{"prefix", 20000, 12};
    abort_phase(kit, phase, [](const Flow& f, uint64_t) { return f.beats && f.read_beats == f.beats; },
                [&](const Flow& f, const lhj::Job& j) {
                  if (f.at_abort.read_beats != f.beats || f.at_abort.ars != pass_bursts(j) || f.at_abort.data_aws)
                    throw TestFailure("test setup: the abort missed the prefix");
                  if (f.ars != f.at_abort.ars) h.fail("second pass requested after an abort in the prefix");
                  if (f.data_aws || f.meta_aws) h.fail("writes issued by a job aborted in its prefix");
                });
  }

  // Scatter pass
  {
    const Phase phase{"scatter pass", 20000, 12};
    const double share = 0.05 + 0.45 * h.rng.unit();
    abort_phase(kit, phase,
                [=](const Flow& f, uint64_t) {
                  return f.read_beats >= f.beats + 1 + uint64_t(share * f.beats) && f.data_aws > 0;
                },
                [&](const Flow& f, const lhj::Job&) {
                  if (f.at_abort.read_beats >= 2 * f.beats || f.at_abort.meta_aws)
                    throw TestFailure("test setup: the scatter pass had ended");
                  if (f.meta_aws) h.fail("metadata written by a job aborted in its scatter pass");
                });
  }

  // Drain, output writes after the last read beat
  {
    const Phase phase{"drain", 20000, 12};
    const uint64_t after = 1 + h.rng.below(8);
    abort_phase(kit, phase,
                [=](const Flow& f, uint64_t) {
                  return f.read_beats == 2 * f.beats && f.data_aws_after_reads >= after && !f.meta_aws;
                },
                [&](const Flow& f, const lhj::Job&) {
                  if (f.at_abort.meta_aws || !f.at_abort.data_aws_after_reads)
                    throw TestFailure("test setup: the abort missed the drain");
                  if (f.meta_aws) h.fail("metadata written by a job aborted in its drain");
                });
  }

  // Settle, from the last output AW to the first metadata AW
  {
    const Phase phase{"settle", 4000, 10};
    lhj::Job probe_job = kit.job(phase.length, LHJ_TUPLE_8, phase.bits);
    uint64_t outputs = 0;
    int64_t gap = 0;
    {
      Probe probe(h, probe_job, false);
      run_checked(h, probe_job, "reference run for the settle");
      outputs = probe.flow.data_aws;
      gap = int64_t(probe.flow.first_meta_aw) - int64_t(probe.flow.last_data_aw);
    }
    progress(format("reference: %llu output AWs, first metadata AW %lld cycles after the last",
                    (unsigned long long)outputs, (long long)gap));
    unsigned before_meta = 0;
    for (uint64_t delay : {0ull, 1ull, 2ull, 3ull, 6ull, 12ull}) {
      lhj::Job again = probe_job;
      again.tag = new_tag();
      JobCase a = kit.prepare(again, format("abort %llu cycles after the last output AW", (unsigned long long)delay));
      JobCase b = kit.prepare(kit.job(3000, LHJ_TUPLE_8, phase.bits), "job after the abort in the settle");
      Plan plan;
      uint64_t last_output = 0;
      plan.trigger = [&](const Flow& f, uint64_t cycle) {
        if (f.data_aws == outputs && !last_output) last_output = cycle;
        return last_output && cycle >= last_output + delay;
      };
      plan.status = aborted;
      const Flow f = run_abort(kit, a, &b, plan);
      if (f.at_abort.data_aws != outputs) throw TestFailure("test setup: the output writes differ from the reference");
      if (!f.at_abort.meta_aws) ++before_meta;
      progress(format("  abort %llu cycles after the last output AW: %s the first metadata AW", (unsigned long long)delay,
                      f.at_abort.meta_aws ? "after" : "before"));
    }
    if (!before_meta) throw TestFailure("test setup: no abort fell between the output and the metadata writes");
  }

  // Metadata writes
  {
    const Phase phase{"metadata writes", 20000, 12};
    const uint64_t target = 1 + h.rng.below(64);
    abort_phase(kit, phase, [=](const Flow& f, uint64_t) { return f.meta_aws >= target; },
                [&](const Flow& f, const lhj::Job&) {
                  if (f.at_abort.meta_aws < target) throw TestFailure("test setup: the abort missed the metadata");
                });
  }
}

// Phases of a paged job

void paged_phase(Kit& kit, const char* name, Trigger trigger, std::function<void(const Flow&)> hit) {
  Harness& h = kit.h;
  fixed_fabric(h);
  JobCase a = kit.prepare(kit.job(20000, LHJ_TUPLE_8, 7, LHJ_PAGE_4K), format("abort in the %s", name));
  kit.feed(a);
  Plan plan;
  plan.trigger = std::move(trigger);
  plan.status = aborted;
  const Flow flow = run_abort(kit, a, nullptr, plan);
  hit(flow);
  progress(format("[%llu] abort in the %s: %llu read beats, %llu data and %llu directory AWs before it",
                  (unsigned long long)h.cycle(), name, (unsigned long long)flow.at_abort.read_beats,
                  (unsigned long long)flow.at_abort.data_aws, (unsigned long long)flow.at_abort.meta_aws));
  kit.run_clean(format("clean job after the abort in the %s", name));
}

// Wait until the job stops with no write for a while and STATUS busy
void wait_stalled(Kit& kit, Probe& probe, const char* what) {
  Harness& h = kit.h;
  unsigned quiet = 0;
  uint64_t aws = probe.flow.data_aws + probe.flow.meta_aws;
  while (true) {
    h.step(16);
    const uint64_t now = probe.flow.data_aws + probe.flow.meta_aws;
    quiet = now == aws ? quiet + 16 : 0;
    aws = now;
    if (probe.flow.irq_rise) h.fail(format("job completed while it should wait %s", what));
    if (quiet >= 400 && (h.read_reg(LHJ_REG_STATUS) & LHJ_STATUS_BUSY)) break;
  }
}

void test_paged_abort_phases(Harness& h) {
  Kit kit(h);
  expect_build(kit, true);

  paged_phase(kit, "pass",
              [&](const Flow& f, uint64_t) { return f.read_beats >= f.beats / 2 && f.data_aws > 0; },
              [&](const Flow& f) {
                if (f.at_abort.read_beats >= f.beats) throw TestFailure("test setup: the pass had ended");
                if (f.meta_aws) h.fail("directory written by a job aborted in its pass");
              });
  const uint64_t after = 1 + h.rng.below(4);
  paged_phase(kit, "drain",
              [=](const Flow& f, uint64_t) {
                return f.read_beats == f.beats && f.data_aws_after_reads >= after && !f.meta_aws;
              },
              [&](const Flow& f) {
                if (f.at_abort.meta_aws || !f.at_abort.data_aws_after_reads)
                  throw TestFailure("test setup: the abort missed the drain");
                if (f.meta_aws) h.fail("directory written by a job aborted in its drain");
              });
  const uint64_t target = 1 + h.rng.below(8);
  paged_phase(kit, "directory writes", [=](const Flow& f, uint64_t) { return f.meta_aws >= target; },
              [&](const Flow& f) {
                if (f.at_abort.meta_aws < target) throw TestFailure("test setup: the abort missed the directory");
              });

  // Empty ring
  {
    fixed_fabric(h);
    while (kit.ring.queued()) kit.ring.discard_head();
    JobCase a = kit.prepare(kit.job(20000, LHJ_TUPLE_8, 5, LHJ_PAGE_4K), "abort while waiting on an empty ring");
    if (a.expected.pages_needed <= 4) throw TestFailure("test setup: the job fits in four pages");
    for (int i = 0; i < 4; ++i) kit.ring.push_new(LHJ_PAGE_4K);
    Plan plan;
    plan.status = aborted;
    plan.wait = [&](Probe& probe) {
      wait_stalled(kit, probe, "on an empty ring");
      if (kit.ring.count() != 0) throw TestFailure("test setup: the job stopped with pages in the ring");
      progress(format("[%llu] job waits on an empty ring", (unsigned long long)h.cycle()));
      probe.plan_abort(h.cycle(), kAbort);
    };
    run_abort(kit, a, nullptr, plan);
    expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, 0, "STATUS after the abort");

    // Push a page, which no write may take now
    kit.begin({});
    kit.ring.push_new(LHJ_PAGE_4K);
    h.step(200);
    if (!h.hbm.writes().empty() || !h.hbm.reads().empty())
      h.fail(format("%zu writes and %zu reads after the aborted job, with a page pushed", h.hbm.writes().size(),
                    h.hbm.reads().size()));
    expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, 1, "PAGE_COUNT after a push behind the aborted job");
    kit.run_clean("clean job after the abort on an empty ring");
  }

  // Head page of another size
  {
    fixed_fabric(h);
    while (kit.ring.queued()) kit.ring.discard_head();
    JobCase a = kit.prepare(kit.job(20000, LHJ_TUPLE_8, 5, LHJ_PAGE_4K), "abort while waiting behind an 8K page");
    for (int i = 0; i < 4; ++i) kit.ring.push_new(LHJ_PAGE_4K);
    const lhj::RingPage odd = kit.ring.push_new(LHJ_PAGE_8K);
    Plan plan;
    plan.status = aborted;
    plan.wait = [&](Probe& probe) {
      wait_stalled(kit, probe, "behind an 8K page");
      expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT,
                 "STATUS with the job behind an 8K page");
      expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH, LHJ_EVENT_PAGE_MISMATCH, "EVENTS bit 5 while waiting");
      progress(format("[%llu] job waits behind an 8K page", (unsigned long long)h.cycle()));
      probe.plan_abort(h.cycle(), kAbort);
    };
    run_abort(kit, a, nullptr, plan);
    expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, 0, "STATUS after the abort");
    h.write_reg(LHJ_REG_EVENTS, kEventsAll);
    h.step(8);
    expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_PAGE_MISMATCH, 0, "EVENTS bit 5 after the abort and a clear");
    const lhj::RingPage head = kit.ring.head();
    if (!(head == odd)) h.fail(format("PAGE_HEAD reads %s after the abort, expected the 8K page", hex(head.addr).c_str()));
    kit.ring.discard_head();
    kit.run_clean("clean job after the abort behind an 8K page");
  }
}

// Abort during fetch and validation

// Submit a staged descriptor and write ABORT delay cycles after the submit's handshake
struct FetchTrial {
  long offset = 0;
  uint8_t status = 0;
  uint64_t requests = 0;
};

FetchTrial fetch_trial(Kit& kit, JobCase& a, long delay, unsigned lag) {
  Harness& h = kit.h;
  const auto words = a.job.descriptor();
  for (unsigned word = 0; word < LHJ_DESC_WORDS; ++word) h.write_reg(LHJ_REG_DESC(word), words[word]);
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  kit.feed(a);
  kit.begin({&a});
  const size_t pages_before = kit.ring.queued();

  FetchTrial t;
  Flow flow;
  {
    Probe probe(h, a.job, kit.paged);
    const uint64_t present = h.cycle() + 2;
    const size_t submit = probe.plan(LHJ_REG_SUBMIT, 1, present);
    if (delay >= 0) probe.plan_abort(present + lag + uint64_t(delay), kAbort);
    h.set_deadline(h.cycle() + kit.bound(a.job), "fetch trial");
    while (!probe.writes_done() || h.completions_waiting() == 0) h.step(4);
    h.step(8);
    h.clear_deadline();
    flow = probe.flow;
    t.offset = delay < 0 ? LONG_MAX : long(flow.abort_handshake) - long(probe.write(submit).handshake);
    t.requests = h.checker.request_valid_cycles;
    if (delay < 0) t.offset = long(flow.first_ar) - long(probe.write(submit).handshake);
  }

  // Take the record, whatever it is, and check it against the offset later
  const Completion record = h.pop_completion();
  t.status = record.status;
  if (record.tag != a.job.tag) h.fail(format("completion tag %u, expected %u", record.tag, a.job.tag));
  a.expect_status = record.status;
  a.expect_count = record.count;
  const bool ok = record.status == LHJ_STATUS_OK;
  a.error_injected = !ok;
  if (ok && record.count != a.job.length) h.fail(format("OK completion with count %u", record.count));
  if (!ok && record.count != 0) h.fail(format("completion status 0x%02x with count %u", record.status, record.count));
  if (!ok && flow.new_requests)
    h.fail(format("%s, after the abort write handshake of cycle %llu", flow.first_new_request.c_str(),
                  (unsigned long long)flow.abort_handshake));
  const uint64_t taken = kit.paged ? pages_before - kit.ring.count() : 0;
  if (!ok && !t.requests && taken) h.fail(format("a job aborted before any memory access took %llu pages",
                                                 (unsigned long long)taken));
  std::vector<JobCase> jobs{a};
  kit.check(jobs, {taken});
  return t;
}

void test_abort_fetch(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  const unsigned lag = write_lag(h);
  h.hbm.config = HbmConfig{};
  h.hbm.config.fixed_latency = true;

  // Find the first read after the submit
  JobCase reference = kit.prepare(kit.job(300, LHJ_TUPLE_8, 4), "reference without abort");
  const FetchTrial first = fetch_trial(kit, reference, -1, lag);
  if (first.status != LHJ_STATUS_OK) h.fail("reference job without abort did not complete OK");
  progress(format("first ARVALID %ld cycles after the SUBMIT handshake", first.offset));

  // Sweep the abort from the submit to past the first read
  std::map<long, FetchTrial> trials;
  for (long delay = 0; delay <= first.offset + 2; ++delay) {
    JobCase a = kit.prepare(kit.job(300, LHJ_TUPLE_8, 4), format("abort %ld cycles after the submit", delay));
    const FetchTrial t = fetch_trial(kit, a, delay, lag);
    trials[t.offset] = t;
  }
  std::string line;
  bool aborted_seen = false;
  unsigned quiet_aborts = 0;
  for (const auto& [offset, t] : trials) {
    line += format(" %ld:%s%s", offset, status_name(t.status), t.requests ? "+mem" : "");
    if (t.status == LHJ_STATUS_ABORTED) aborted_seen = true;
    if (t.status == LHJ_STATUS_OK && aborted_seen)
      h.fail(format("abort at offset %ld left the job OK after an earlier offset aborted it", offset));
    if (t.status != LHJ_STATUS_OK && t.status != LHJ_STATUS_ABORTED)
      h.fail(format("abort at offset %ld gave status 0x%02x", offset, t.status));
    if (t.status == LHJ_STATUS_ABORTED && !t.requests) ++quiet_aborts;
    if (t.status == LHJ_STATUS_ABORTED && offset < first.offset && t.requests)
      h.fail(format("abort at offset %ld, before the first read at %ld, let the job make requests", offset,
                    first.offset));
  }
  progress(format("outcome by offset from the SUBMIT handshake:%s", line.c_str()));
  if (!quiet_aborts) h.fail("no abort between the submit and the first read gave ABORTED without memory access");
  progress(format("[%llu] %u aborts met the fetch or validation", (unsigned long long)h.cycle(), quiet_aborts));
  kit.run_clean("clean job after the fetch aborts");
}

void test_abort_invalid(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  const unsigned lag = write_lag(h);
  h.hbm.config = HbmConfig{};
  struct Fault {
    const char* name;
    uint8_t status;
    std::function<void(lhj::Job&)> apply;
  };
  const std::vector<Fault> faults{
      {"bits 0", LHJ_STATUS_BAD_BITS, [](lhj::Job& j) { j.bits = 0; }},
      {"metadata misaligned", LHJ_STATUS_BAD_META_ADDR, [](lhj::Job& j) { j.meta_addr += 8; }},
      {"input past 2^48", LHJ_STATUS_BAD_RANGE, [](lhj::Job& j) {
         j.in_addr = lhj::kAddressLimit - 16;
         j.length = 3;
       }}};
  for (const Fault& fault : faults) {
    std::string line;
    for (long delay = 0; delay <= 12; ++delay) {
      lhj::Job j = kit.job(300, LHJ_TUPLE_8, 4);
      fault.apply(j);
      JobCase a = kit.prepare(j, format("%s, abort %ld cycles after the submit", fault.name, delay));
      if (a.expect_status != fault.status) throw TestFailure(format("test setup: the model gives 0x%02x", a.expect_status));
      const FetchTrial t = fetch_trial(kit, a, delay, lag);
      line += format(" %ld:%s", t.offset, status_name(t.status));
      if (t.status != fault.status)
        h.fail(format("%s with ABORT at offset %ld completed with 0x%02x (%s), expected its validation code 0x%02x",
                      fault.name, t.offset, t.status, status_name(t.status), fault.status));
      if (t.requests) h.fail(format("%s made memory requests", fault.name));
    }
    progress(format("%s, outcome by offset:%s", fault.name, line.c_str()));
  }
  kit.run_clean("clean job after the invalid descriptors");
}

// Abort with no job running

void test_abort_idle(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  h.hbm.config = HbmConfig{};

  // Abort with nothing submitted
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  kit.begin({});
  h.write_reg(LHJ_REG_CONTROL, kAbort);
  h.step(300);
  expect_reg(h, LHJ_REG_CONTROL, kControlBits, LHJ_CONTROL_ENABLE, "CONTROL after ABORT");
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS after ABORT on the idle block");
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after ABORT on the idle block");
  expect_reg(h, LHJ_REG_EVENTS, kEventsAll, 0, "EVENTS after ABORT on the idle block");
  if (h.checker.request_valid_cycles) h.fail("memory requests after ABORT on the idle block");
  kit.run_clean("clean job after an idle abort");

  // Abort right after a completion
  h.write_reg(LHJ_REG_CONTROL, kAbort);
  h.step(50);
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after ABORT behind a completed job");
  kit.run_clean("clean job after an abort behind a completed job");

  // Abort with descriptors waiting and ENABLE clear, which leaves them waiting
  h.write_reg(LHJ_REG_CONTROL, 0);
  std::vector<JobCase> jobs;
  for (int i = 0; i < 2; ++i) jobs.push_back(kit.prepare(kit.job(2000, LHJ_TUPLE_8, 5), format("waiting job %d", i)));
  for (const JobCase& c : jobs) kit.feed(c);
  kit.begin({&jobs[0], &jobs[1]});
  for (const JobCase& c : jobs) h.submit(c.job);
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ABORT);
  h.step(500);
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 2, "RING_COUNT after ABORT with ENABLE clear");
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after ABORT with ENABLE clear");
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS after ABORT with ENABLE clear");
  expect_reg(h, LHJ_REG_CONTROL, kControlBits, 0, "CONTROL after ABORT with ENABLE clear");
  if (h.checker.request_valid_cycles) h.fail("memory requests with ENABLE clear");
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  for (const JobCase& c : jobs) {
    kit.wait_records(1, kit.bound(c.job), c.label);
    kit.pop_expect(c);
  }
  kit.check(jobs, {jobs[0].expected.pages_needed, jobs[1].expected.pages_needed});
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_JOB_ERROR, 0, "EVENTS bit 1 after the idle aborts");
}

// Abort meeting an error response

// Arm a read error from cycle error_at, once the job streams read data
void arm_read_error(Harness& h, Probe& probe, uint64_t beats_before, long abort_after, unsigned lag) {
  probe.extra = [&h, &probe, beats_before, abort_after, lag](const Flow& f, uint64_t cycle) {
    if (h.hbm.timed.armed || f.read_beats < beats_before) return;
    const uint64_t error_at = cycle + 12;
    h.hbm.timed = TimedError{};
    h.hbm.timed.armed = true;
    h.hbm.timed.from_cycle = error_at;
    h.hbm.timed.on_read = true;
    probe.plan_abort(uint64_t(long(error_at) + abort_after - long(lag)), kAbort);
  };
}

void test_abort_meet_error(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  const unsigned lag = write_lag(h);
  std::map<long, unsigned> hits;
  std::vector<long> offsets;
  for (long d = -3; d <= 3; ++d) offsets.push_back(d);
  for (unsigned i = 0; i < kRepeats; ++i) offsets.push_back(0);
  for (long planned : offsets) {
    fixed_fabric(h);
    JobCase a = kit.prepare(kit.job(8000, LHJ_TUPLE_8, 6, LHJ_PAGE_4K),
                            format("read error with ABORT planned %+ld cycles from it", planned));
    kit.feed(a);
    const uint64_t beats = input_beats(a.job);
    long offset = 0;
    Plan plan;
    plan.watch_error = true;
    plan.wait = [&](Probe& probe) { arm_read_error(h, probe, beats / 4, planned, lag); };
    plan.status = [&](const Flow& f) {
      if (!h.hbm.timed.fired || !f.error) throw TestFailure("test setup: the read error was never sent");
      offset = long(f.abort_handshake) - long(h.hbm.timed.fired_cycle);
      return offset < 0 ? LHJ_STATUS_ABORTED : LHJ_STATUS_READ_ERROR;
    };
    run_abort(kit, a, nullptr, plan);
    h.hbm.timed = TimedError{};
    ++hits[offset];
    progress(format("  abort handshake %+ld cycles from the error response", offset));
    if (kit.paged) kit.run_clean("clean job after the meeting");
  }
  std::string line;
  for (const auto& [offset, count] : hits) line += format(" %ld:%u", offset, count);
  progress(format("trials by offset of the abort from the error response:%s", line.c_str()));
  if (hits[0] < 2) throw TestFailure("test setup: the abort met the error response in fewer than two trials");
  kit.run_clean("clean job after the meetings");
}

void test_abort_after_error(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  const unsigned lag = write_lag(h);
  for (long after : {1l, 2l, 4l, 16l, 64l}) {
    fixed_fabric(h);
    JobCase a = kit.prepare(kit.job(8000, LHJ_TUPLE_8, 6, LHJ_PAGE_4K),
                            format("ABORT %ld cycles after a read error", after));
    kit.feed(a);
    const uint64_t beats = input_beats(a.job);
    Plan plan;
    plan.watch_error = true;
    plan.wait = [&](Probe& probe) { arm_read_error(h, probe, kit.paged ? beats / 2 : beats + beats / 3, after, lag); };
    plan.status = [&](const Flow& f) {
      if (!h.hbm.timed.fired || !f.error) throw TestFailure("test setup: the read error was never sent");
      if (f.abort_handshake <= h.hbm.timed.fired_cycle) throw TestFailure("test setup: the abort came first");
      progress(format("  abort %llu cycles after the error, %s the completion",
                      (unsigned long long)(f.abort_handshake - h.hbm.timed.fired_cycle),
                      f.abort_handshake < f.irq_rise ? "before" : "after"));
      return uint8_t(LHJ_STATUS_READ_ERROR);
    };
    run_abort(kit, a, nullptr, plan);
    h.hbm.timed = TimedError{};
    kit.run_clean("clean job after the error");
  }
}

// Abort meeting the completion post

struct PostTrial {
  long offset = 0;
  uint8_t status = 0;
  unsigned left = 0;
};

// Zero-length job whose write responses are held and then released one per
// cycle, with a register write handed over offset cycles after the last one
PostTrial post_trial(Kit& kit, unsigned lag, uint32_t addr, uint32_t data, long offset) {
  Harness& h = kit.h;
  lhj::Job j = kit.job(0, LHJ_TUPLE_8, 1);
  j.irq = true;
  JobCase a = kit.prepare(j, format("zero-length job, write %s at %+ld", hex(addr).c_str(), offset));
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);
  kit.begin({&a});
  h.hbm.hold_b = true;
  h.submit(j);

  PostTrial t;
  Flow flow;
  {
    Probe probe(h, j, kit.paged);

    // Wait until every write is issued and waits for its response
    h.set_deadline(h.cycle() + 20000, "the held zero-length job");
    unsigned quiet = 0;
    while (quiet < kQuietCycles) {
      h.step();
      const PortSample& s = h.sample();
      const bool settled = h.hbm.writes_outstanding() > 0 && !h.checker.aw_without_data() && !h.hbm.unmatched_w_beats();
      quiet = s.ar_valid || s.aw_valid || s.w_valid || !settled ? 0 : quiet + 1;
    }
    const unsigned held = unsigned(h.hbm.writes_outstanding());
    const uint64_t release = h.cycle() + kReleaseLead;
    const uint64_t last = release + held - 1;
    const uint64_t present = uint64_t(long(last) + offset - long(lag));
    size_t index = 0;
    if (addr == LHJ_REG_CONTROL) {
      probe.plan_abort(present, data);
      index = probe.abort_index();
    } else {
      index = probe.plan(addr, data, present);
    }
    unsigned responses = 0;
    uint64_t last_seen = 0;
    while (!probe.writes_done() || responses < held || !probe.flow.irq_rise) {
      if (h.cycle() == release) h.hbm.hold_b = false;
      h.step();
      const PortSample& s = h.sample();
      if (s.b_valid && s.b_ready && ++responses == held) last_seen = h.cycle() - 1;
    }
    h.step(8);
    h.clear_deadline();
    flow = probe.flow;
    t.offset = long(probe.write(index).handshake) - long(last_seen);
    if (last_seen != last || t.offset != offset)
      throw TestFailure(format("test setup: write handshake at %llu and last response at %llu, planned %llu and %llu",
                               (unsigned long long)probe.write(index).handshake, (unsigned long long)last_seen,
                               (unsigned long long)(long(last) + offset), (unsigned long long)last));
  }
  t.left = h.completions_waiting();
  if (t.left > 1) h.fail(format("CPL_COUNT %u after one job", t.left));
  if (t.left) {
    const Completion record = h.pop_completion();
    t.status = record.status;
    a.expect_status = record.status;
    a.expect_count = 0;
    a.error_injected = record.status != LHJ_STATUS_OK;
    if (record.tag != j.tag || record.count != 0) h.fail(format("completion tag %u count %u", record.tag, record.count));
  }
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  std::vector<JobCase> jobs{a};
  kit.check(jobs, {0});
  return t;
}

void test_abort_meet_post(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  fixed_fabric(h, 40);
  const unsigned lag = write_lag(h);

  // Find the post as the last offset where a pop on the empty queue leaves the record
  std::map<long, bool> left;
  for (long offset = -4; offset <= 32; ++offset)
    left[offset] = post_trial(kit, lag, LHJ_REG_CPL_POP, 1, offset).left == 1;
  long post = LONG_MIN;
  bool cleared = false;
  std::string line;
  for (const auto& [offset, kept] : left) {
    line += format(" %ld:%c", offset, kept ? '1' : '0');
    if (kept && cleared) h.fail(format("record left by a pop at %ld after an earlier pop removed it", offset));
    if (kept) post = offset;
    cleared = cleared || !kept;
  }
  progress(format("record left by a pop on the empty queue, by offset:%s", line.c_str()));
  if (post == LONG_MIN || !cleared) throw TestFailure("test setup: the pop sweep found no post");
  progress(format("[%llu] the post is %ld cycles after the last write response", (unsigned long long)h.cycle(), post));

  // Abort around the post, where an abort before it gives ABORTED
  std::vector<long> offsets;
  for (long offset = post - 4; offset <= post + 3; ++offset) offsets.push_back(offset);
  for (unsigned i = 0; i < kRepeats; ++i) offsets.push_back(post);
  line.clear();
  for (long offset : offsets) {
    const PostTrial t = post_trial(kit, lag, LHJ_REG_CONTROL, kAbort, offset);
    line += format(" %ld:%s", offset, status_name(t.status));
    const uint8_t want = offset < post ? LHJ_STATUS_ABORTED : LHJ_STATUS_OK;
    if (!t.left) h.fail(format("no completion for the job with ABORT at %+ld", offset));
    if (t.status != want)
      h.fail(format("ABORT %+ld cycles from the last response, with the post at %+ld, gave %s, expected %s", offset,
                    post, status_name(t.status), status_name(want)));
  }
  progress(format("status by abort offset:%s", line.c_str()));
  kit.run_clean("clean job after the meetings");
}

const RegisterTests registration{
    {"abort_phases", "ABORT in the count pass, prefix, scatter, drain, settle and metadata", test_abort_phases},
    {"abort_fetch", "ABORT swept over the fetch and validation of a job", test_abort_fetch},
    {"abort_invalid", "ABORT during the fetch of descriptors that fail validation", test_abort_invalid},
    {"abort_idle", "ABORT with no job running", test_abort_idle},
    {"abort_meet_error", "ABORT in the cycle of a read error response", test_abort_meet_error},
    {"abort_after_error", "ABORT while a job ends after a read error", test_abort_after_error},
    {"abort_meet_post", "ABORT in the cycle of the completion post", test_abort_meet_post},
    {"paged_abort_phases", "paged build: ABORT in the pass, drain, directory and page waits",
     test_paged_abort_phases},
    {"paged_abort_fetch", "paged build: ABORT swept over the fetch and validation", test_abort_fetch},
    {"paged_abort_invalid", "paged build: ABORT during the fetch of invalid descriptors", test_abort_invalid},
    {"paged_abort_idle", "paged build: ABORT with no job running", test_abort_idle},
    {"paged_abort_meet_error", "paged build: ABORT in the cycle of a read error response", test_abort_meet_error},
    {"paged_abort_after_error", "paged build: ABORT while a job ends after a read error", test_abort_after_error},
    {"paged_abort_meet_post", "paged build: ABORT in the cycle of the completion post", test_abort_meet_post},
};

}  // namespace

}  // namespace tb
