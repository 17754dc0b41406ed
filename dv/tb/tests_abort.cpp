// Engine abort

#include <algorithm>
#include <climits>
#include <functional>
#include <map>
#include <memory>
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
constexpr long kNoAbort = LONG_MIN;

using Trigger = std::function<bool(const Flow&, uint64_t)>;

// Tests named paged_ run on the paged build, the others on the contiguous one
void expect_build(Kit& kit) {
  const bool paged = kit.h.test.rfind("paged_", 0) == 0;
  if (kit.paged != paged)
    kit.h.fail(format("test %s needs the %s build, BUILD_INFO says %s", kit.h.test.c_str(),
                      paged ? "paged" : "contiguous", kit.paged ? "paged" : "contiguous"));
}

uint64_t pass_bursts(const lhj::Job& j) {
  if (j.length == 0) return 0;
  const uint64_t last = j.in_addr + j.in_bytes() - 1;
  return last / 512 - j.in_addr / 512 + 1;
}

// Rule violations of aborted jobs, kept so that one run shows every phase
std::vector<std::string> findings;

void note(Harness& h, const std::string& what) {
  findings.push_back(format("%s at cycle %llu", what.c_str(), (unsigned long long)h.cycle()));
  progress("  finding: " + findings.back());
}

void report_findings() {
  if (findings.empty()) return;
  progress(format("%zu findings in all", findings.size()));
  throw TestFailure(format("%s (first of %zu findings)", findings.front().c_str(), findings.size()));
}

// How an abort trial is set up and what it must end with
struct Plan {
  Trigger trigger;
  std::function<void(Probe&)> wait;
  std::function<lhj::AbortPoint(const Flow&)> point;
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

  // Ask the model for the outcome where the abort landed
  kit.expect_abort(a, plan.point(flow),
                   flow.error ? (flow.read_error ? LHJ_STATUS_READ_ERROR : LHJ_STATUS_WRITE_ERROR) : 0);
  progress(format("  abort handshake at %llu, first error at %llu, last response at %llu, irq_o rose at %llu",
                  (unsigned long long)flow.abort_handshake, (unsigned long long)flow.error_cycle,
                  (unsigned long long)flow.last_response, (unsigned long long)flow.irq_rise));
  kit.wait_records(1, 4000, "the record of " + a.label);
  kit.pop_expect(a);

  // Check the requests and the completion bound of an aborted job
  if (a.expect_status != LHJ_STATUS_OK) {
    if (flow.new_requests)
      note(h, format("job '%s': %s, after the abort write handshake of cycle %llu (%llu new requests)", a.label.c_str(),
                     flow.first_new_request.c_str(), (unsigned long long)flow.abort_handshake,
                     (unsigned long long)flow.new_requests));
    if (flow.open_at_irq)
      note(h, format("job '%s': completion seen at cycle %llu with %llu requests of the job still open",
                     a.label.c_str(), (unsigned long long)flow.irq_rise, (unsigned long long)flow.open_at_irq));
    uint64_t stop = flow.abort_handshake;
    if (flow.error && flow.error_cycle < stop) stop = flow.error_cycle;
    const uint64_t reference = std::max(stop, flow.last_response);
    if (flow.irq_rise > reference + kAbortBound + kIrqLag)
      note(h,
           format("job '%s': irq_o rose at cycle %llu, %llu cycles after cycle %llu, the later of the abort and "
                  "the last response, where %u + %u is the bound",
                  a.label.c_str(), (unsigned long long)flow.irq_rise, (unsigned long long)(flow.irq_rise - reference),
                  (unsigned long long)reference, kAbortBound, kIrqLag));
    progress(format("  completion seen %llu cycles after cycle %llu", (unsigned long long)(flow.irq_rise - reference),
                    (unsigned long long)reference));
  }
  if (!b)
    expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, 0, "STATUS after job '" + a.label + "'");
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

lhj::AbortPoint running(const Flow&) { return lhj::AbortPoint::Running; }

// Phases of a contiguous job

struct Phase {
  const char* name;
  uint32_t length;
  unsigned bits;
};

void abort_phase(Kit& kit, const Phase& phase, Trigger trigger, std::function<void(const Flow&, const lhj::Job&)> hit) {
  Harness& h = kit.h;
  fixed_fabric(h);
  JobCase a = kit.prepare(kit.job(phase.length, LHJ_TUPLE_8, phase.bits), format("abort in the %s", phase.name));
  JobCase b = kit.prepare(kit.job(3000, LHJ_TUPLE_8, phase.bits), format("job after the abort in the %s", phase.name));
  Plan plan;
  plan.trigger = std::move(trigger);
  plan.point = running;
  const Flow flow = run_abort(kit, a, &b, plan);
  hit(flow, a.job);
  progress(format("[%llu] abort in the %s: %llu read beats, %llu output and %llu metadata AWs before it",
                  (unsigned long long)h.cycle(), phase.name, (unsigned long long)flow.at_abort.read_beats,
                  (unsigned long long)flow.at_abort.data_aws, (unsigned long long)flow.at_abort.meta_aws));
}

void test_abort_phases(Harness& h) {
  Kit kit(h);
  expect_build(kit);

  // Count pass
  {
    const Phase phase{"count pass", 20000, 12};
    const double share = 0.05 + 0.45 * h.rng.unit();
    abort_phase(
        kit, phase, [=](const Flow& f, uint64_t) { return f.read_beats >= 1 + uint64_t(share * f.beats); },
        [&](const Flow& f, const lhj::Job&) {
          if (f.at_abort.read_beats >= f.beats) throw TestFailure("test setup: the count pass had ended");
          if (f.data_aws || f.meta_aws) note(h, "writes issued by a job aborted in its count pass");
        });
  }

  // Prefix, between the last beat of the count pass and the second pass
  {
    const Phase phase{"prefix", 20000, 12};
    abort_phase(
        kit, phase, [](const Flow& f, uint64_t) { return f.beats && f.read_beats == f.beats; },
        [&](const Flow& f, const lhj::Job& j) {
          if (f.at_abort.read_beats != f.beats || f.at_abort.ars != pass_bursts(j) || f.at_abort.data_aws)
            throw TestFailure("test setup: the abort missed the prefix");
          if (f.ars != f.at_abort.ars) note(h, "second pass requested after an abort in the prefix");
          if (f.data_aws || f.meta_aws) note(h, "writes issued by a job aborted in its prefix");
        });
  }

  // Scatter pass
  {
    const Phase phase{"scatter pass", 20000, 12};
    const double share = 0.05 + 0.45 * h.rng.unit();
    abort_phase(
        kit, phase,
        [=](const Flow& f, uint64_t) {
          return f.read_beats >= f.beats + 1 + uint64_t(share * f.beats) && f.data_aws > 0;
        },
        [&](const Flow& f, const lhj::Job&) {
          if (f.at_abort.read_beats >= 2 * f.beats || f.at_abort.meta_aws)
            throw TestFailure("test setup: the scatter pass had ended");
          if (f.meta_aws) note(h, "metadata written by a job aborted in its scatter pass");
        });
  }

  // Drain, output writes after the last read beat
  {
    const Phase phase{"drain", 20000, 12};
    const uint64_t after = 1 + h.rng.below(8);
    abort_phase(
        kit, phase,
        [=](const Flow& f, uint64_t) {
          return f.read_beats == 2 * f.beats && f.data_aws_after_reads >= after && !f.meta_aws;
        },
        [&](const Flow& f, const lhj::Job&) {
          if (f.at_abort.meta_aws || !f.at_abort.data_aws_after_reads)
            throw TestFailure("test setup: the abort missed the drain");
          if (f.meta_aws) note(h, "metadata written by a job aborted in its drain");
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
      plan.point = running;
      const Flow f = run_abort(kit, a, &b, plan);
      if (f.at_abort.data_aws != outputs) throw TestFailure("test setup: the output writes differ from the reference");
      if (!f.at_abort.meta_aws) ++before_meta;
      progress(format("  abort %llu cycles after the last output AW: %s the first metadata AW",
                      (unsigned long long)delay, f.at_abort.meta_aws ? "after" : "before"));
    }
    if (!before_meta) throw TestFailure("test setup: no abort fell between the output and the metadata writes");
  }

  // Metadata writes
  {
    const Phase phase{"metadata writes", 20000, 12};
    const uint64_t target = 1 + h.rng.below(64);
    abort_phase(
        kit, phase, [=](const Flow& f, uint64_t) { return f.meta_aws >= target; },
        [&](const Flow& f, const lhj::Job&) {
          if (f.at_abort.meta_aws < target) throw TestFailure("test setup: the abort missed the metadata");
        });
  }
  report_findings();
}

// Phases of a paged job

void paged_phase(Kit& kit, const char* name, Trigger trigger, std::function<void(const Flow&)> hit) {
  Harness& h = kit.h;
  fixed_fabric(h);
  JobCase a = kit.prepare(kit.job(20000, LHJ_TUPLE_8, 7, LHJ_PAGE_4K), format("abort in the %s", name));
  kit.feed(a);
  Plan plan;
  plan.trigger = std::move(trigger);
  plan.point = running;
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
  expect_build(kit);

  paged_phase(
      kit, "pass", [&](const Flow& f, uint64_t) { return f.read_beats >= f.beats / 2 && f.data_aws > 0; },
      [&](const Flow& f) {
        if (f.at_abort.read_beats >= f.beats) throw TestFailure("test setup: the pass had ended");
        if (f.meta_aws) note(h, "directory written by a job aborted in its pass");
      });
  const uint64_t after = 1 + h.rng.below(4);
  paged_phase(
      kit, "drain",
      [=](const Flow& f, uint64_t) {
        return f.read_beats == f.beats && f.data_aws_after_reads >= after && !f.meta_aws;
      },
      [&](const Flow& f) {
        if (f.at_abort.meta_aws || !f.at_abort.data_aws_after_reads)
          throw TestFailure("test setup: the abort missed the drain");
        if (f.meta_aws) note(h, "directory written by a job aborted in its drain");
      });
  const uint64_t target = 1 + h.rng.below(8);
  paged_phase(
      kit, "directory writes", [=](const Flow& f, uint64_t) { return f.meta_aws >= target; },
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
    plan.point = running;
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
    plan.point = running;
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
    if (!(head == odd))
      h.fail(format("PAGE_HEAD reads %s after the abort, expected the 8K page", hex(head.addr).c_str()));
    kit.ring.discard_head();
    kit.run_clean("clean job after the abort behind an 8K page");
  }
  report_findings();
}

// Two jobs back to back

// Job A runs with the completion interrupt and the probe. Job B is a
// zero-length job behind it, so it takes no page and its writes are the only
// requests after A's completion. An abort that lands in B ends it, so B shows
// whether an abort planned after A's end had any effect.
struct PairTrial {
  Flow a;
  std::vector<PlannedWrite> writes;
  Completion first{};
  Completion second{};
  uint64_t second_first_request = 0;
  std::vector<uint64_t> second_fresh;
  std::string second_first_fresh;
  bool second_requests = false;
  uint64_t pages_taken = 0;
};

JobCase zero_length_job(Kit& kit, const std::string& label) {
  lhj::Job j = kit.job(0, LHJ_TUPLE_8, 4, LHJ_PAGE_4K);
  j.irq = false;
  return kit.prepare(j, label);
}

// A's post, from the rise of irq_o two cycles after it
uint64_t post_of(const Flow& f) { return f.irq_rise - kIrqLag; }

using PairSetup = std::function<void(Probe&, PairTrial&)>;

// Submit A and B, let setup plan the register writes, and run both to their
// records. With held set, both wait in the ring with ENABLE clear, and setup
// must plan the ENABLE write. A's expected record comes from point, and B's
// from where the abort landed.
PairTrial run_pair(Kit& kit, JobCase& a, JobCase& b, bool held, bool watch_error, const PairSetup& setup,
                   const std::function<lhj::AbortPoint(const Flow&)>& point) {
  Harness& h = kit.h;
  a.job.irq = true;
  h.write_reg(LHJ_REG_CONTROL, held ? 0 : LHJ_CONTROL_ENABLE);
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);
  kit.feed(a);
  kit.begin({&a, &b});
  h.checker.watch_abort = watch_error;
  const size_t pages_before = kit.ring.queued();

  PairTrial t;
  {
    Probe probe(h, a.job, kit.paged);
    h.submit(a.job);
    h.submit(b.job);
    progress(format("[%llu] submit '%s' and '%s' behind it", (unsigned long long)h.cycle(), a.label.c_str(),
                    b.label.c_str()));
    setup(probe, t);

    // Follow B, which can only make requests once A has posted
    auto previous = std::make_shared<PortSample>();
    std::function<void(const Flow&, uint64_t)> inner = probe.extra;
    probe.extra = [&h, &t, previous, inner](const Flow& f, uint64_t cycle) {
      const PortSample& s = h.sample();
      const PortSample& p = *previous;
      if (f.irq_rise) {
        h.checker.watch_abort = false;
        const bool new_ar = s.ar_valid && !(p.ar_valid && !p.ar_ready);
        const bool new_aw = s.aw_valid && !(p.aw_valid && !p.aw_ready);
        if (s.ar_valid || s.aw_valid) t.second_requests = true;
        if (new_ar || new_aw) {
          if (!t.second_first_request) t.second_first_request = cycle;
          if (t.second_fresh.empty())
            t.second_first_fresh = format("%sVALID %s newly asserted at cycle %llu", new_ar ? "AR" : "AW",
                                          hex(new_ar ? s.ar_addr : s.aw_addr).c_str(), (unsigned long long)cycle);
          t.second_fresh.push_back(cycle);
        }
      }
      *previous = s;
      if (inner) inner(f, cycle);
    };

    h.set_deadline(h.cycle() + kit.bound(a.job) + 20000, format("jobs '%s' and '%s'", a.label.c_str(),
                                                                 b.label.c_str()));
    while (!probe.flow.irq_rise || !probe.writes_done() || h.completions_waiting() < 2) h.step(4);
    if (h.hbm.reads_outstanding() || h.hbm.writes_outstanding())
      h.fail(format("job '%s' completed with %zu reads and %zu writes outstanding", b.label.c_str(),
                    h.hbm.reads_outstanding(), h.hbm.writes_outstanding()));
    h.step(8);
    h.clear_deadline();
    t.a = probe.flow;
    for (size_t i = 0; i < probe.writes_planned(); ++i) t.writes.push_back(probe.write(i));
  }
  h.checker.watch_abort = false;

  // Check A's record
  const Flow& f = t.a;
  kit.expect_abort(a, point(f), f.error ? (f.read_error ? LHJ_STATUS_READ_ERROR : LHJ_STATUS_WRITE_ERROR) : 0);
  t.first = h.pop_completion();
  if (t.first.tag != a.job.tag || t.first.status != a.expect_status || t.first.count != a.expect_count)
    h.fail(format("job '%s': completion tag %u status 0x%02x count %u, expected tag %u status 0x%02x (%s) count %u",
                  a.label.c_str(), t.first.tag, t.first.status, t.first.count, a.job.tag, a.expect_status,
                  status_name(a.expect_status), a.expect_count));

  // Check B's record against the model for where the abort landed
  t.second = h.pop_completion();
  lhj::AbortPoint second_point = lhj::AbortPoint::Idle;
  if (t.second.status == LHJ_STATUS_ABORTED)
    second_point = t.second_requests ? lhj::AbortPoint::Running : lhj::AbortPoint::Fetch;
  kit.expect_abort(b, second_point, 0);
  if (t.second.tag != b.job.tag || t.second.status != b.expect_status || t.second.count != b.expect_count)
    h.fail(format("job '%s': completion tag %u status 0x%02x (%s) count %u, expected tag %u status 0x%02x (%s) or "
                  "ABORTED, count %u",
                  b.label.c_str(), t.second.tag, t.second.status, status_name(t.second.status), t.second.count,
                  b.job.tag, b.expect_status, status_name(b.expect_status), b.expect_count));

  // Check A's requests and completion after its abort or error
  if (a.expect_status == LHJ_STATUS_READ_ERROR || a.expect_status == LHJ_STATUS_WRITE_ERROR ||
      a.expect_status == LHJ_STATUS_ABORTED) {
    if (f.new_requests && f.abort_handshake < f.irq_rise)
      note(h, format("job '%s': %s, after the abort write handshake of cycle %llu", a.label.c_str(),
                     f.first_new_request.c_str(), (unsigned long long)f.abort_handshake));
    if (f.open_at_irq)
      note(h, format("job '%s': completion seen at cycle %llu with %llu requests of the job still open",
                     a.label.c_str(), (unsigned long long)f.irq_rise, (unsigned long long)f.open_at_irq));
    uint64_t stop = f.abort_handshake && f.abort_handshake < f.irq_rise ? f.abort_handshake : f.irq_rise;
    if (f.error && f.error_cycle < stop) stop = f.error_cycle;
    const uint64_t reference = std::max(stop, f.last_response);
    if (f.irq_rise > reference + kAbortBound + kIrqLag)
      note(h, format("job '%s': irq_o rose at cycle %llu, %llu cycles after cycle %llu, where %u + %u is the bound",
                     a.label.c_str(), (unsigned long long)f.irq_rise,
                     (unsigned long long)(f.irq_rise - reference), (unsigned long long)reference, kAbortBound,
                     kIrqLag));
  }

  // Check that an aborted B made no new request from the second cycle after the handshake
  if (t.second.status == LHJ_STATUS_ABORTED) {
    const uint64_t handshake = f.abort_handshake;
    if (!handshake) h.fail(format("job '%s' ABORTED without an abort write", b.label.c_str()));
    const uint64_t late = uint64_t(
        std::count_if(t.second_fresh.begin(), t.second_fresh.end(), [&](uint64_t c) { return c > handshake + 1; }));
    if (late)
      note(h, format("job '%s': %llu requests newly asserted from the second cycle after the abort handshake of cycle "
                     "%llu, first %s",
                     b.label.c_str(), (unsigned long long)late, (unsigned long long)handshake,
                     t.second_first_fresh.c_str()));
  }
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_COMPLETION | LHJ_EVENT_JOB_ERROR, LHJ_EVENT_COMPLETION | LHJ_EVENT_JOB_ERROR,
             "EVENTS after '" + a.label + "'");
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, 0, "STATUS after both jobs");
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);

  // Check the bytes of both jobs
  if (kit.paged) t.pages_taken = pages_before - kit.ring.count();
  std::vector<JobCase> jobs{a, b};
  kit.check(jobs, {t.pages_taken, 0});
  return t;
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

  // Place the abort from the record and the requests, then ask the model
  const Completion record = h.pop_completion();
  t.status = record.status;
  lhj::AbortPoint point = lhj::AbortPoint::Fetch;
  if (delay < 0 || record.status == LHJ_STATUS_OK)
    point = lhj::AbortPoint::Idle;
  else if (t.requests)
    point = lhj::AbortPoint::Running;
  kit.expect_abort(a, point, 0);
  if (record.tag != a.job.tag || record.status != a.expect_status || record.count != a.expect_count)
    h.fail(
        format("job '%s': completion tag %u status 0x%02x count %u, the model gives tag %u status 0x%02x (%s) count %u",
               a.label.c_str(), record.tag, record.status, record.count, a.job.tag, a.expect_status,
               status_name(a.expect_status), a.expect_count));
  const bool ok = record.status == LHJ_STATUS_OK;
  if (!ok && flow.new_requests)
    note(h, format("%s, after the abort write handshake of cycle %llu", flow.first_new_request.c_str(),
                   (unsigned long long)flow.abort_handshake));
  const uint64_t taken = kit.paged ? pages_before - kit.ring.count() : 0;
  if (!ok && !t.requests && taken)
    h.fail(format("a job aborted before any memory access took %llu pages", (unsigned long long)taken));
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
      note(h, format("abort at offset %ld left the job OK after an earlier offset aborted it", offset));
    if (t.status != LHJ_STATUS_OK && t.status != LHJ_STATUS_ABORTED)
      note(h, format("abort at offset %ld gave status 0x%02x", offset, t.status));
    if (t.status == LHJ_STATUS_ABORTED && !t.requests) ++quiet_aborts;
    if (t.status == LHJ_STATUS_ABORTED && offset + 1 < first.offset && t.requests)
      note(h, format("abort at offset %ld, two or more cycles before the first read at %ld, let the job make requests",
                     offset, first.offset));
  }
  progress(format("outcome by offset from the SUBMIT handshake:%s", line.c_str()));
  if (!quiet_aborts) note(h, "no abort between the submit and the first read gave ABORTED without memory access");
  progress(format("[%llu] %u aborts met the fetch or validation", (unsigned long long)h.cycle(), quiet_aborts));
  kit.run_clean("clean job after the fetch aborts");
  report_findings();
}

// Invalid descriptor A held in the ring with the zero-length job B behind it.
// ENABLE is written on a planned cycle and ABORT delay cycles after its
// handshake, so the abort sweeps A's fetch and validation, the gap between
// the jobs and B's first writes.
struct InvalidTrial {
  long offset = 0;
  long post = 0;
  long second_request = 0;
  uint8_t second_status = 0;
};

InvalidTrial invalid_trial(Kit& kit, const lhj::Job& job, const char* name, long delay, unsigned lag) {
  Harness& h = kit.h;
  JobCase a = kit.prepare(job, delay < 0 ? format("%s without abort", name)
                                         : format("%s, abort %ld cycles after ENABLE", name, delay));
  JobCase b = zero_length_job(kit, "zero-length job behind it");
  size_t enable = 0;
  const PairTrial t = run_pair(
      kit, a, b, true, false,
      [&](Probe& probe, PairTrial&) {
        const uint64_t present = h.cycle() + 2;
        enable = probe.plan(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE, present);
        if (delay >= 0) probe.plan_abort(present + lag + uint64_t(delay), kAbort);
      },
      [](const Flow&) { return lhj::AbortPoint::Fetch; });
  if (h.checker.request_valid_cycles && !t.second_requests) h.fail(format("%s made memory requests", name));
  InvalidTrial r;
  const long start = long(t.writes[enable].handshake);
  r.offset = delay < 0 ? LONG_MAX : long(t.a.abort_handshake) - start;
  r.post = long(post_of(t.a)) - start;
  r.second_request = t.second_first_request ? long(t.second_first_request) - start : LONG_MAX;
  r.second_status = t.second.status;
  return r;
}

void test_abort_invalid(Harness& h) {
  Kit kit(h);
  expect_build(kit);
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
    auto invalid = [&]() {
      lhj::Job j = kit.job(300, LHJ_TUPLE_8, 4);
      fault.apply(j);
      return j;
    };

    // Find A's post and B's first write without an abort
    const InvalidTrial reference = invalid_trial(kit, invalid(), fault.name, -1, lag);
    if (reference.second_status != LHJ_STATUS_OK) h.fail("the job behind the invalid one failed without an abort");
    progress(format("%s: post %ld and first write of the next job %ld cycles after the ENABLE handshake", fault.name,
                    reference.post, reference.second_request));

    // Sweep the abort over A and the take of B, then place it around B's first write
    std::vector<long> delays;
    for (long delay = 0; delay <= reference.post + 8; ++delay) delays.push_back(delay);
    for (long delay = reference.second_request - 2; delay <= reference.second_request + 2; ++delay)
      if (delay > reference.post + 8) delays.push_back(delay);
    std::string line;
    bool aborted = false;
    for (long delay : delays) {
      const InvalidTrial t = invalid_trial(kit, invalid(), fault.name, delay, lag);
      line += format(" %ld:%s", t.offset, t.second_status == LHJ_STATUS_OK ? "ok" : "ABORTED");
      if (t.post != reference.post || (t.second_request != reference.second_request && t.second_request != LONG_MAX))
        throw TestFailure(format("test setup: post at %ld and first write at %ld, the reference gave %ld and %ld",
                                 t.post, t.second_request, reference.post, reference.second_request));
      if (t.offset <= t.post && t.second_status != LHJ_STATUS_OK)
        note(h, format("%s: ABORT %ld cycles after ENABLE, in or before the post at %ld, ended the job behind it",
                       fault.name, t.offset, t.post));
      if (t.offset >= reference.second_request && t.second_status != LHJ_STATUS_ABORTED)
        note(h, format("%s: ABORT %ld cycles after ENABLE, after the next job's first write at %ld, left it %s",
                       fault.name, t.offset, reference.second_request, status_name(t.second_status)));
      if (aborted && t.second_status == LHJ_STATUS_OK)
        note(h, format("%s: ABORT at %ld left the next job OK after an earlier offset ended it", fault.name, t.offset));
      aborted = aborted || t.second_status == LHJ_STATUS_ABORTED;
    }
    progress(format("%s, next job's outcome by abort offset from ENABLE:%s", fault.name, line.c_str()));
  }
  kit.run_clean("clean job after the invalid descriptors");
  report_findings();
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
    if (abort_after != kNoAbort) probe.plan_abort(uint64_t(long(error_at) + abort_after - long(lag)), kAbort);
  };
}

// Hold the write responses once the job has issued some writes, then release
// them with an error on the first, which goes out in the release cycle
void arm_write_error(Harness& h, Probe& probe, long abort_after, unsigned lag) {
  auto release = std::make_shared<uint64_t>(0);
  probe.extra = [&h, &probe, abort_after, lag, release](const Flow& f, uint64_t cycle) {
    if (!*release && f.data_aws >= 50) {
      *release = cycle + 40;
      h.hbm.hold_b = true;
      h.hbm.timed = TimedError{};
      h.hbm.timed.armed = true;
      h.hbm.timed.from_cycle = *release;
      h.hbm.timed.on_write = true;
      h.hbm.timed.resp = kRespDecerr;
      if (abort_after != kNoAbort) probe.plan_abort(uint64_t(long(*release) + abort_after - long(lag)), kAbort);
    }
    if (*release && cycle + 1 == *release) h.hbm.hold_b = false;
  };
}

void test_abort_meet_error(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  const unsigned lag = write_lag(h);
  std::vector<long> offsets;
  for (long d = -3; d <= 3; ++d) offsets.push_back(d);
  for (unsigned i = 0; i < kRepeats; ++i) offsets.push_back(0);
  for (const bool on_read : {true, false}) {
    const char* kind = on_read ? "read" : "write";
    std::map<long, unsigned> hits;
    for (long planned : offsets) {
      fixed_fabric(h);
      JobCase a = kit.prepare(kit.job(8000, LHJ_TUPLE_8, 6, LHJ_PAGE_4K),
                              format("%s error with ABORT planned %+ld cycles from it", kind, planned));
      kit.feed(a);
      const uint64_t beats = input_beats(a.job);
      long offset = 0;
      Plan plan;
      plan.watch_error = true;
      plan.wait = [&](Probe& probe) {
        if (on_read)
          arm_read_error(h, probe, beats / 4, planned, lag);
        else
          arm_write_error(h, probe, planned, lag);
      };
      plan.point = [&](const Flow& f) {
        if (!h.hbm.timed.fired || !f.error || f.read_error != on_read)
          throw TestFailure(format("test setup: the %s error was never sent", kind));
        offset = long(f.abort_handshake) - long(h.hbm.timed.fired_cycle);
        return offset < 0    ? lhj::AbortPoint::Running
               : offset == 0 ? lhj::AbortPoint::WithError
                             : lhj::AbortPoint::AfterError;
      };
      run_abort(kit, a, nullptr, plan);
      h.hbm.timed = TimedError{};
      h.hbm.hold_b = false;
      ++hits[offset];
      progress(format("  abort handshake %+ld cycles from the %s error response", offset, kind));
      if (kit.paged) kit.run_clean("clean job after the meeting");
    }
    std::string line;
    for (const auto& [offset, count] : hits) line += format(" %ld:%u", offset, count);
    progress(format("trials by offset of the abort from the %s error response:%s", kind, line.c_str()));
    if (hits[0] < 2)
      throw TestFailure(format("test setup: the abort met the %s error response in fewer than two trials", kind));
  }
  kit.run_clean("clean job after the meetings");
  report_findings();
}

// A timed error in job A, then ABORT in A's ending, around its post, or once
// the zero-length job B behind it has written. Only the last can end a job,
// so an abort that the block ignores leaves B OK there and fails the test.
void test_abort_after_error(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  const unsigned lag = write_lag(h);
  enum class Place { Error, Post, Next };
  struct Trial {
    bool on_read;
    Place place;
    long delay;
  };
  const std::vector<Trial> trials{
      {true, Place::Error, 1},  {true, Place::Error, 2},  {true, Place::Error, 16}, {true, Place::Error, 64},
      {true, Place::Post, -3},  {true, Place::Post, -2},  {true, Place::Post, -1},  {true, Place::Post, 0},
      {true, Place::Post, 1},   {true, Place::Post, 2},   {true, Place::Post, 3},   {true, Place::Next, 1},
      {false, Place::Error, 1}, {false, Place::Error, 64}, {false, Place::Post, -2}, {false, Place::Post, 0},
      {false, Place::Post, 2},  {false, Place::Next, 1}};
  const char* places[] = {"after the error", "from the expected post", "after the next job's first write"};

  // Cycles from the error to A's post in the last trial of each kind
  long gap[2] = {0, 0};
  std::map<long, std::string> near_post[2];
  for (const Trial& trial : trials) {
    fixed_fabric(h);
    const char* kind = trial.on_read ? "read" : "write";
    JobCase a = kit.prepare(kit.job(4000, LHJ_TUPLE_8, 6, LHJ_PAGE_4K),
                            format("ABORT %+ld cycles %s of a %s error", trial.delay, places[int(trial.place)], kind));
    JobCase b = zero_length_job(kit, "zero-length job behind it");
    const uint64_t beats = input_beats(a.job);
    long abort_after = kNoAbort;
    if (trial.place == Place::Error) abort_after = trial.delay;
    if (trial.place == Place::Post) abort_after = gap[trial.on_read] + trial.delay;
    PairSetup setup = [&](Probe& probe, PairTrial& t) {
      if (trial.on_read)
        arm_read_error(h, probe, kit.paged ? beats / 2 : beats + beats / 3, abort_after, lag);
      else
        arm_write_error(h, probe, abort_after, lag);
      if (trial.place != Place::Next) return;
      std::function<void(const Flow&, uint64_t)> inner = probe.extra;
      auto planned = std::make_shared<bool>(false);
      probe.extra = [&, inner, planned](const Flow& f, uint64_t cycle) {
        if (inner) inner(f, cycle);
        if (*planned || !t.second_first_request) return;
        probe.plan_abort(uint64_t(long(cycle) + trial.delay - long(lag)), kAbort);
        *planned = true;
      };
    };
    const PairTrial t = run_pair(kit, a, b, false, true, setup, [&](const Flow& f) {
      if (!h.hbm.timed.fired || !f.error || f.read_error != trial.on_read)
        throw TestFailure(format("test setup: the %s error was never sent", kind));
      if (f.abort_handshake <= h.hbm.timed.fired_cycle) throw TestFailure("test setup: the abort came first");
      return lhj::AbortPoint::AfterError;
    });
    h.hbm.timed = TimedError{};
    h.hbm.hold_b = false;

    // Place the abort against the error, A's post and B's first write
    const Flow& f = t.a;
    const long from_error = long(f.abort_handshake) - long(f.error_cycle);
    const long from_post = long(f.abort_handshake) - long(post_of(f));
    gap[trial.on_read] = long(post_of(f)) - long(f.error_cycle);
    progress(format("  abort %ld cycles after the error and %+ld from the post, next job %s", from_error, from_post,
                    status_name(t.second.status)));
    if (trial.place == Place::Error && from_error != trial.delay)
      throw TestFailure(format("test setup: abort %ld cycles after the error, planned %ld", from_error, trial.delay));
    if (from_post <= 0 && t.second.status != LHJ_STATUS_OK)
      note(h, format("ABORT %ld cycles after a %s error and %+ld from the post ended the job behind it", from_error,
                     kind, from_post));
    if (trial.place == Place::Next && t.second.status != LHJ_STATUS_ABORTED)
      note(h, format("ABORT after the first write of the job behind the %s error left that job %s", kind,
                     status_name(t.second.status)));
    if (trial.place == Place::Post) near_post[trial.on_read][from_post] += status_name(t.second.status)[0];
    if (trial.place == Place::Next) kit.run_clean(format("clean job after the %s error", kind));
  }

  // Near the post the next job may only change from OK to ABORTED once, as the abort moves later
  for (const bool on_read : {true, false}) {
    std::string line;
    bool aborted = false;
    for (const auto& [offset, outcomes] : near_post[on_read]) {
      line += format(" %+ld:%s", offset, outcomes.c_str());
      if (aborted && outcomes.find('O') != std::string::npos)
        note(h, format("ABORT %+ld cycles from the post of a job ended by an error left the next job OK after an "
                       "earlier offset ended it",
                       offset));
      aborted = aborted || outcomes.find('A') != std::string::npos;
    }
    progress(format("next job by abort offset from the post of the %s error job (O for OK, A for ABORTED):%s",
                    on_read ? "read" : "write", line.c_str()));
  }
  report_findings();
}

// Abort meeting the completion post

struct PostTrial {
  long offset = 0;
  long irq = 0;
  uint8_t status = 0;
  uint8_t model_status = 0;
  unsigned left = 0;
};

// Zero-length job whose write responses are held and then released one per
// cycle, with a register write handed over offset cycles after the last one
PostTrial post_trial(Kit& kit, unsigned lag, uint32_t addr, uint32_t data, long offset, long post = LONG_MIN) {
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
    t.irq = long(flow.irq_rise) - long(last_seen);
    if (last_seen != last || t.offset != offset)
      throw TestFailure(format("test setup: write handshake at %llu and last response at %llu, planned %llu and %llu",
                               (unsigned long long)probe.write(index).handshake, (unsigned long long)last_seen,
                               (unsigned long long)(long(last) + offset), (unsigned long long)last));
  }
  t.left = h.completions_waiting();
  if (t.left > 1) h.fail(format("CPL_COUNT %u after one job", t.left));

  // An abort before the post ends the job, and one at the post or later leaves it
  if (addr == LHJ_REG_CONTROL) {
    kit.expect_abort(a, offset < post ? lhj::AbortPoint::Running : lhj::AbortPoint::AtPost, 0);
    if (!t.left) h.fail(format("no completion for the job with ABORT at %+ld", offset));
  }
  t.model_status = a.expect_status;
  if (t.left) {
    const Completion record = h.pop_completion();
    t.status = record.status;

    // Leave a wrong status of an abort to the caller, which prints the whole sweep
    if (addr == LHJ_REG_CONTROL && record.status != a.expect_status) {
      a.expect_status = record.status;
      a.error_injected = true;
    }
    if (record.tag != j.tag || record.status != a.expect_status || record.count != a.expect_count)
      h.fail(
          format("write %s at %+ld, with the post at %+ld: completion tag %u status 0x%02x (%s) count %u, the model "
                 "gives tag %u status 0x%02x (%s) count %u",
                 hex(addr).c_str(), offset, post, record.tag, record.status, status_name(record.status), record.count,
                 j.tag, a.expect_status, status_name(a.expect_status), a.expect_count));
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
  std::map<long, long> irq;
  for (long offset = -4; offset <= 32; ++offset) {
    const PostTrial t = post_trial(kit, lag, LHJ_REG_CPL_POP, 1, offset);
    left[offset] = t.left == 1;
    irq[offset] = t.irq;
  }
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
  progress(format("[%llu] the pop that meets the post has its handshake %ld cycles after the last write response, so "
                  "the post is %ld cycles after it",
                  (unsigned long long)h.cycle(), post, post + 2));

  // The post acts two cycles after the pop handshake that meets it, and irq_o
  // rises two cycles after the post, through EVENTS and its own register
  for (const auto& [offset, rise] : irq)
    if (rise != post + 2 + long(kIrqLag))
      note(h, format("irq_o rose %ld cycles after the last write response with the pop at %+ld, and the post at %+ld "
                     "gives %ld",
                     rise, offset, post + 2, post + 2 + long(kIrqLag)));

  // Abort around the post, where an abort before it gives ABORTED
  std::vector<long> offsets;
  for (long offset = post - 4; offset <= post + 3; ++offset) offsets.push_back(offset);
  for (unsigned i = 0; i < kRepeats; ++i) offsets.push_back(post);
  line.clear();
  std::string wrong;
  for (long offset : offsets) {
    const PostTrial t = post_trial(kit, lag, LHJ_REG_CONTROL, kAbort, offset, post);
    line += format(" %ld:%s", offset, status_name(t.status));
    if (t.status != t.model_status && wrong.empty())
      wrong = format("ABORT %+ld cycles after the last write response, with the post at %+ld, gave %s, the model %s",
                     offset, post, status_name(t.status), status_name(t.model_status));
  }
  progress(format("status by abort offset:%s", line.c_str()));
  if (!wrong.empty()) h.fail(wrong);
  kit.run_clean("clean job after the meetings");
  report_findings();
}

// Abort with the oldest read burst returned last

// The fabric holds back the first read burst of the count pass, so the 15
// bursts behind it return and wait behind it in the read reorder buffer. The
// trial then aborts while that burst is held, aborts one cycle before its last
// beat, or answers its last beat with SLVERR and aborts a cycle later.
enum class OldestLast { AbortHeld, AbortBeforeLastBeat, ErrorOnLastBeat };

void oldest_trial(Kit& kit, OldestLast kind, const char* name) {
  Harness& h = kit.h;
  fixed_fabric(h);
  h.hbm.config.oldest_read_last = true;
  JobCase a = kit.prepare(kit.job(20000, LHJ_TUPLE_8, 6), name);
  JobCase b = kit.prepare(kit.job(3000, LHJ_TUPLE_8, 6), format("job after '%s'", name));

  // Fabric records at the abort or the error
  struct Meeting {
    uint64_t cycle = 0;
    size_t oldest = SIZE_MAX;
    size_t younger = 0;
    size_t younger_open = 0;
  };
  auto meeting = std::make_shared<Meeting>();
  auto take_records = [&h, meeting](uint64_t cycle) {
    const std::vector<ReadRecord>& reads = h.hbm.reads();
    meeting->cycle = cycle;
    for (size_t i = 0; i < reads.size(); ++i) {
      const bool open = !reads[i].done_cycle || reads[i].done_cycle >= cycle;
      if (meeting->oldest == SIZE_MAX) {
        if (open) meeting->oldest = i;
        continue;
      }
      if (reads[i].cycle > cycle) continue;
      ++meeting->younger;
      if (open) ++meeting->younger_open;
    }
  };

  Plan plan;
  plan.watch_error = kind == OldestLast::ErrorOnLastBeat;
  plan.wait = [&](Probe& probe) {
    // Wait until the first burst is the only read outstanding, with 15 returned behind it
    h.set_deadline(h.cycle() + 20000, "15 read bursts returned behind the held one");
    while (true) {
      const std::vector<ReadRecord>& reads = h.hbm.reads();
      if (reads.size() >= kReadIds && !reads[0].done_cycle && h.hbm.reads_outstanding() == 1) break;
      h.step();
    }
    h.set_deadline(h.cycle() + kit.bound(a.job), format("job '%s'", name));
    const uint64_t now = h.cycle();
    progress(format("[%llu] first read burst held with %zu returned behind it", (unsigned long long)now,
                    h.hbm.reads().size() - 1));

    // The held burst streams its 16 beats from the release, one per cycle
    const uint64_t release = kind == OldestLast::AbortHeld ? now + 40 : now + 8;
    const uint64_t last_beat = release + h.hbm.reads()[0].len;
    if (kind == OldestLast::AbortHeld) probe.plan_abort(now + 8, kAbort);
    if (kind == OldestLast::AbortBeforeLastBeat) probe.plan_abort(last_beat - 1, kAbort);
    if (kind == OldestLast::ErrorOnLastBeat) {
      // The abort follows the error, which keeps its code
      probe.plan_abort(last_beat + 1, kAbort);
      h.hbm.timed = TimedError{};
      h.hbm.timed.armed = true;
      h.hbm.timed.from_cycle = last_beat;
      h.hbm.timed.on_read = true;
    }
    probe.extra = [&h, release, meeting, take_records, kind](const Flow& f, uint64_t cycle) {
      if (cycle + 1 == release) h.hbm.hold_oldest_read = false;
      const bool abort_now = f.abort_handshake == cycle && kind != OldestLast::ErrorOnLastBeat;
      const bool error_now = f.error && f.error_cycle == cycle && kind == OldestLast::ErrorOnLastBeat;
      if ((abort_now || error_now) && !meeting->cycle) take_records(cycle);
    };
  };
  plan.point = [&](const Flow& f) {
    if (kind != OldestLast::ErrorOnLastBeat) return lhj::AbortPoint::Running;
    if (!f.error || !f.read_error) throw TestFailure("test setup: the read error was never sent");
    return lhj::AbortPoint::AfterError;
  };
  h.hbm.hold_oldest_read = true;
  const Flow flow = run_abort(kit, a, &b, plan);
  h.hbm.config.oldest_read_last = false;
  h.hbm.hold_oldest_read = false;
  h.hbm.timed = TimedError{};

  // Show from the fabric records that the meeting happened
  const std::vector<ReadRecord>& reads = h.hbm.reads();
  if (!meeting->cycle) throw TestFailure("test setup: no abort or error seen");
  progress(format("  at cycle %llu: burst %zu open, %zu younger bursts issued of which %zu open, burst 0 returned at "
                  "%llu, last R beat at %llu",
                  (unsigned long long)meeting->cycle, meeting->oldest, meeting->younger, meeting->younger_open,
                  (unsigned long long)reads[0].done_cycle, (unsigned long long)flow.last_read));
  if (meeting->oldest != 0 || meeting->younger != kReadIds - 1 || meeting->younger_open)
    throw TestFailure("test setup: the oldest burst was not the only one outstanding behind 15 returned bursts");
  for (const ReadRecord& r : reads)
    if (r.done_cycle > reads[0].done_cycle && r.cycle < reads[0].done_cycle)
      throw TestFailure("test setup: a burst issued before the oldest returned came back after it");
  if (kind == OldestLast::ErrorOnLastBeat && flow.error_cycle != reads[0].done_cycle)
    throw TestFailure(format("test setup: the error went out at cycle %llu, the last beat of the oldest burst at %llu",
                             (unsigned long long)flow.error_cycle, (unsigned long long)reads[0].done_cycle));
  if (kind == OldestLast::AbortBeforeLastBeat && flow.abort_handshake + 1 != reads[0].done_cycle)
    throw TestFailure(format("test setup: abort handshake at cycle %llu, the last beat of the oldest burst at %llu",
                             (unsigned long long)flow.abort_handshake, (unsigned long long)reads[0].done_cycle));
  if (flow.ars != kReadIds) note(h, format("'%s' issued %llu read bursts, the 16 of the meeting expected", name,
                                           (unsigned long long)flow.ars));
}

void test_abort_oldest_last(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  oldest_trial(kit, OldestLast::AbortHeld, "abort with the oldest read burst held");
  oldest_trial(kit, OldestLast::AbortBeforeLastBeat, "abort one cycle before the last beat of the oldest burst");
  oldest_trial(kit, OldestLast::ErrorOnLastBeat, "SLVERR on the last beat of the oldest burst");
  report_findings();
}

// Abort in the first cycle of the scatter pass

// The scatter pass starts in a cycle after the last beat of the count pass
// and no later than its first read, so a sweep of the abort handshake over
// every cycle from the last beat to that read meets the start in exactly one
// trial. The fabric is fixed and the input ends on a burst boundary, so the
// last burst's beats arrive back to back and the last beat is known 15 cycles
// ahead.
void test_abort_phase_start(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  const unsigned lag = write_lag(h);
  const unsigned bits = unsigned(h.plusarg("bits", 4));
  fixed_fabric(h);
  lhj::Job base = kit.job(2048, LHJ_TUPLE_8, bits);
  base.in_addr &= ~uint64_t(511);
  fill(h, base);
  const uint64_t bursts = pass_bursts(base);

  // Find the first read of the scatter pass after the last beat of the count pass
  long first_read = 0;
  {
    Probe probe(h, base, false);
    uint64_t scatter_ar = 0, count_end = 0;
    probe.extra = [&](const Flow& f, uint64_t cycle) {
      if (!count_end && f.read_beats == f.beats) count_end = cycle;
      if (!scatter_ar && f.ars > bursts) scatter_ar = cycle;
    };
    run_checked(h, base, "reference run for the scatter start");
    first_read = long(scatter_ar) - long(count_end);
    if (!scatter_ar || !count_end || first_read < 1)
      throw TestFailure("test setup: the reference run shows no second pass after the first");
  }
  progress(format("reference: first read of the scatter pass %ld cycles after the last beat of the count pass",
                  first_read));

  // Sweep the abort from one cycle before the last beat to one cycle after the first scatter read
  std::string line;
  for (long offset = -1; offset <= first_read + 1; ++offset) {
    lhj::Job again = base;
    again.tag = new_tag();
    JobCase a = kit.prepare(again, format("abort %+ld cycles from the last beat of the count pass", offset));
    JobCase b = kit.prepare(kit.job(256, LHJ_TUPLE_8, bits), "job after the abort at the scatter start");
    uint64_t planned_last = 0;
    uint64_t scatter_ar = 0, count_end = 0;
    Plan plan;
    plan.point = running;
    plan.wait = [&](Probe& probe) {
      probe.extra = [&](const Flow& f, uint64_t cycle) {
        if (!count_end && f.read_beats == f.beats) count_end = cycle;
        if (!scatter_ar && f.ars > bursts) scatter_ar = cycle;
        if (planned_last || f.read_beats + 15 != f.beats) return;
        planned_last = cycle + 15;
        probe.plan_abort(uint64_t(long(planned_last) + offset - long(lag)), kAbort);
      };
    };
    const Flow f = run_abort(kit, a, &b, plan);
    if (count_end != planned_last)
      throw TestFailure(format("test setup: last beat of the count pass at %llu, expected at %llu",
                               (unsigned long long)count_end, (unsigned long long)planned_last));
    const long measured = long(f.abort_handshake) - long(count_end);
    if (measured != offset)
      throw TestFailure(format("test setup: abort %ld cycles from the last beat, planned %ld", measured, offset));
    const long read_at = scatter_ar ? long(scatter_ar) - long(count_end) : LONG_MAX;
    if (scatter_ar && read_at != first_read)
      throw TestFailure(format("test setup: first scatter read %ld cycles after the last beat, the reference gave %ld",
                               read_at, first_read));

    // A read of the scatter pass may only follow an abort in the cycle before it
    if (scatter_ar && offset + 1 < first_read)
      note(h, format("abort %+ld cycles from the last beat: scatter read presented %ld cycles after it", offset,
                     read_at - offset));
    if (offset + 1 == first_read && !scatter_ar)
      progress("  abort one cycle before the first scatter read: that read was withheld");
    if (f.data_aws || f.meta_aws)
      note(h, format("abort %+ld cycles from the last beat of the count pass: %llu writes issued", offset,
                     (unsigned long long)(f.data_aws + f.meta_aws)));
    line += format(" %+ld:%s/%llu", offset, scatter_ar ? "read" : "none",
                   (unsigned long long)(f.irq_rise - f.abort_handshake));
  }
  progress(format("scatter read and cycles from abort to irq_o, by abort offset from the last beat:%s", line.c_str()));
  progress(format("[%llu] the scatter pass starts in one of the %ld cycles after the last beat swept above, so one "
                  "abort met its first cycle",
                  (unsigned long long)h.cycle(), first_read));
  report_findings();
}

// Abort meeting a page push

// A job with four 4 KB pages waits for a fifth on an empty ring, or behind an
// 8 KB head page. A planned PAGE_PUSH_LO, or a PAGE_DISCARD of the 8 KB page,
// then puts a usable page at the head, and ABORT follows 1 to 32 cycles after
// its handshake. The job may take that page or leave it, and PAGE_COUNT after
// the completion says which.
struct PushTrial {
  long offset = 0;
  bool taken = false;
  bool written = false;
};

PushTrial push_trial(Kit& kit, bool discard, long delay, unsigned lag) {
  Harness& h = kit.h;
  fixed_fabric(h);
  while (kit.ring.queued()) kit.ring.discard_head();
  const char* how = discard ? "discard" : "push";
  JobCase a = kit.prepare(kit.job(2000, LHJ_TUPLE_8, 5, LHJ_PAGE_4K),
                          format("abort %ld cycles after the %s that ends a page wait", delay, how));
  if (a.expected.pages_needed <= 5) throw TestFailure("test setup: the job fits in five pages");
  for (int i = 0; i < 4; ++i) kit.ring.push_new(LHJ_PAGE_4K);

  // The page that ends the wait is in the mirror from the start, and the 8 KB page never is
  lhj::RingPage odd{};
  lhj::RingPage page{};
  if (discard) {
    odd = kit.ring.push_new(LHJ_PAGE_8K);
    page = kit.ring.push_new(LHJ_PAGE_4K);
    kit.ring.forget(odd);
  } else {
    page = kit.ring.reserve(LHJ_PAGE_4K);
    kit.ring.record(page);
  }

  // Place the abort against the handshake that ends the wait
  size_t release = 0;
  uint64_t ended = 0;
  Plan plan;
  plan.point = running;
  plan.wait = [&](Probe& probe) {
    wait_stalled(kit, probe, discard ? "behind an 8K page" : "on an empty ring");
    const uint32_t status = h.read_reg(LHJ_REG_STATUS);
    const unsigned count = kit.ring.count();
    if (!(status & LHJ_STATUS_BUSY) || bool(status & LHJ_STATUS_PAGE_WAIT) != discard || count != (discard ? 2u : 0u))
      throw TestFailure(format("test setup: the job waits with STATUS %s and PAGE_COUNT %u", hex(status).c_str(),
                               count));
    const uint64_t now = h.cycle();
    if (discard) {
      release = probe.plan(LHJ_REG_PAGE_DISCARD, 1, now + 8);
    } else {
      probe.plan(LHJ_REG_PAGE_PUSH_HI, LHJ_PAGE_PUSH_HI(page.addr), now + 2);
      release = probe.plan(LHJ_REG_PAGE_PUSH_LO, LHJ_PAGE_PUSH_LO(page.addr, page.size_code), now + 8);
    }
    probe.plan_abort(now + 8 + lag + uint64_t(delay), kAbort);
    probe.extra = [&](const Flow&, uint64_t) {
      if (!ended && probe.write(release).accepted) ended = probe.write(release).handshake;
    };
  };
  const Flow f = run_abort(kit, a, nullptr, plan);
  PushTrial t;
  t.offset = long(f.abort_handshake) - long(ended);
  for (const WriteRecord& w : h.hbm.writes())
    if (w.addr >= page.addr && w.addr < page.addr + 4096) t.written = true;
  t.taken = kit.ring.count() == 0;
  if (!ended || t.offset < 1 || t.offset > 32)
    throw TestFailure(format("test setup: abort %ld cycles after the %s handshake", t.offset, how));
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, 0, "STATUS after the abort");
  return t;
}

void test_paged_abort_push(Harness& h) {
  Kit kit(h);
  expect_build(kit);
  const unsigned lag = write_lag(h);
  for (const bool discard : {false, true}) {
    std::vector<long> delays;
    if (discard)
      delays = {1, 2, 4, 8, 16, 24, 32};
    else
      for (long delay = 1; delay <= 32; ++delay) delays.push_back(delay);
    std::string line;
    unsigned taken = 0, written = 0, trials = 0;
    for (long delay : delays) {
      const PushTrial t = push_trial(kit, discard, delay, lag);
      line += format(" %ld:%s", t.offset, t.written ? "written" : t.taken ? "taken" : "left");
      taken += t.taken;
      written += t.written;
      if (++trials % 8 == 0) kit.run_clean("clean job after aborts that met a page push");
    }
    progress(format("page after an abort by cycles from the %s handshake:%s", discard ? "PAGE_DISCARD" : "PAGE_PUSH_LO",
                    line.c_str()));
    progress(format("[%llu] %zu aborts within 32 cycles of the %s that ended the wait: page taken %u times, written %u "
                    "times",
                    (unsigned long long)h.cycle(), delays.size(), discard ? "discard" : "push", taken, written));
  }
  kit.run_clean("clean job after the aborts that met a page push");
  report_findings();
}

const RegisterTests registration{
    {"abort_phases", "ABORT in the count pass, prefix, scatter, drain, settle and metadata", test_abort_phases},
    {"abort_fetch", "ABORT swept over the fetch and validation of a job", test_abort_fetch},
    {"abort_invalid", "ABORT during the fetch of descriptors that fail validation", test_abort_invalid},
    {"abort_idle", "ABORT with no job running", test_abort_idle},
    {"abort_meet_error", "ABORT in the cycle of a read or write error response", test_abort_meet_error},
    {"abort_after_error", "ABORT while a job ends after a read or write error", test_abort_after_error},
    {"abort_meet_post", "ABORT in the cycle of the completion post", test_abort_meet_post},
    {"abort_phase_start", "ABORT swept over the start of the scatter pass", test_abort_phase_start},
    {"abort_oldest_last", "ABORT and an error with the oldest read burst returned last", test_abort_oldest_last},
    {"paged_abort_phases", "paged build: ABORT in the pass, drain, directory and page waits", test_paged_abort_phases},
    {"paged_abort_fetch", "paged build: ABORT swept over the fetch and validation", test_abort_fetch},
    {"paged_abort_invalid", "paged build: ABORT during the fetch of invalid descriptors", test_abort_invalid},
    {"paged_abort_idle", "paged build: ABORT with no job running", test_abort_idle},
    {"paged_abort_meet_error", "paged build: ABORT in the cycle of a read or write error response",
     test_abort_meet_error},
    {"paged_abort_after_error", "paged build: ABORT while a job ends after a read or write error",
     test_abort_after_error},
    {"paged_abort_meet_post", "paged build: ABORT in the cycle of the completion post", test_abort_meet_post},
    {"paged_abort_push", "paged build: ABORT within 32 cycles of a push or discard that ends a page wait",
     test_paged_abort_push},
};

}  // namespace

}  // namespace tb
