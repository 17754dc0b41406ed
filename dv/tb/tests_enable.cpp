// Engine enable

#include <algorithm>
#include <climits>
#include <map>
#include <vector>

#include "control_kit.h"
#include "job_builder.h"
#include "job_runner.h"
#include "lhj_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr unsigned kHeldCycles = 2000;

void expect_named_build(Kit& kit) {
  const bool paged = kit.h.test.rfind("paged_", 0) == 0;
  if (kit.paged != paged)
    kit.h.fail(format("test %s needs the %s build, BUILD_INFO says %s", kit.h.test.c_str(),
                      paged ? "paged" : "contiguous", kit.paged ? "paged" : "contiguous"));
}

// Check that nothing moves while the engine is held
void expect_held(Kit& kit, unsigned waiting, unsigned records, const std::string& when,
                 unsigned cycles = kHeldCycles) {
  Harness& h = kit.h;
  const size_t reads = h.hbm.reads().size(), writes = h.hbm.writes().size();
  const uint64_t valid = h.checker.request_valid_cycles;
  h.step(cycles);
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, waiting, "RING_COUNT " + when);
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, records, "CPL_COUNT " + when);
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, 0, "STATUS " + when);
  if (h.hbm.reads().size() != reads || h.hbm.writes().size() != writes || h.checker.request_valid_cycles != valid)
    h.fail(format("memory requests %s (%zu reads and %zu writes)", when.c_str(), h.hbm.reads().size() - reads,
                  h.hbm.writes().size() - writes));
  progress(format("[%llu] held for %u cycles %s, %u descriptors waiting", (unsigned long long)h.cycle(), cycles,
                  when.c_str(), waiting));
}

// Pop the records in the order in which the engine model takes the jobs
void take_in_order(Kit& kit, lhj::Engine& engine, const std::vector<JobCase>& jobs) {
  while (const auto next = engine.take()) {
    auto it = std::find_if(jobs.begin(), jobs.end(), [&](const JobCase& c) { return c.job.tag == next->tag; });
    if (it == jobs.end()) throw TestFailure("test setup: the engine model took an unknown job");
    kit.wait_records(1, kit.bound(it->job), it->label);
    kit.pop_expect(*it);
    engine.complete();
    engine.pop();
  }
}

std::vector<uint64_t> pages_of(const std::vector<JobCase>& jobs) {
  std::vector<uint64_t> pages;
  for (const JobCase& c : jobs) pages.push_back(c.expected.pages_needed);
  return pages;
}

void test_enable_hold(Harness& h) {
  Kit kit(h);
  expect_named_build(kit);
  h.auto_enable = false;
  h.hbm.config = HbmConfig{};
  expect_reg(h, LHJ_REG_CONTROL, ~0u, 0, "CONTROL after reset");

  // Submit with ENABLE clear from reset
  std::vector<JobCase> jobs;
  for (unsigned i = 0; i < 4; ++i) {
    const lhj::Job j = kit.job(500 + 700 * i, unsigned(h.rng.below(4)), 2 + i, LHJ_PAGE_4K);
    jobs.push_back(kit.prepare(j, format("job %u submitted with ENABLE clear", i)));
  }
  jobs.push_back(kit.prepare(kit.job(10, LHJ_TUPLE_8, 0), "rejected job submitted with ENABLE clear"));
  for (const JobCase& c : jobs) kit.feed(c);
  std::vector<const JobCase*> group;
  for (const JobCase& c : jobs) group.push_back(&c);
  kit.begin(group);
  lhj::Engine engine;
  for (const JobCase& c : jobs) {
    h.submit(c.job);
    engine.submit(c.job);
    progress(format("[%llu] submit '%s': %s", (unsigned long long)h.cycle(), c.label.c_str(), describe(c.job).c_str()));
  }
  expect_held(kit, unsigned(engine.ring_count()), 0, "with ENABLE clear from reset");
  expect_reg(h, LHJ_REG_CONTROL, ~0u, 0, "CONTROL with descriptors waiting");

  // Start them with one write
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT);
  engine.set_enable(true);
  expect_reg(h, LHJ_REG_CONTROL, kControlBits, LHJ_CONTROL_ENABLE, "CONTROL after ENABLE with ABORT");
  take_in_order(kit, engine, jobs);
  kit.check(jobs, pages_of(jobs));
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT after the jobs");

  // Clear ENABLE again, submit, and release
  h.write_reg(LHJ_REG_CONTROL, 0);
  engine.set_enable(false);
  expect_reg(h, LHJ_REG_CONTROL, kControlBits, 0, "CONTROL after clearing ENABLE");
  std::vector<JobCase> more;
  for (unsigned i = 0; i < 3; ++i)
    more.push_back(kit.prepare(kit.job(1000, LHJ_TUPLE_16, 5, LHJ_PAGE_4K), format("job %u after a clear", i)));
  for (const JobCase& c : more) kit.feed(c);
  kit.begin({&more[0], &more[1], &more[2]});
  for (const JobCase& c : more) {
    h.submit(c.job);
    engine.submit(c.job);
  }
  expect_held(kit, unsigned(engine.ring_count()), 0, "with ENABLE cleared by software");
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  engine.set_enable(true);
  take_in_order(kit, engine, more);
  kit.check(more, pages_of(more));
}

void test_enable_clear(Harness& h) {
  Kit kit(h);
  expect_named_build(kit);
  fixed_fabric(h);

  // Clear ENABLE while the first of three jobs runs
  std::vector<JobCase> jobs;
  jobs.push_back(kit.prepare(kit.job(20000, LHJ_TUPLE_8, 6, LHJ_PAGE_4K), "job running when ENABLE clears"));
  jobs.push_back(kit.prepare(kit.job(2000, LHJ_TUPLE_8, 4, LHJ_PAGE_4K), "first job held by the clear"));
  jobs.push_back(kit.prepare(kit.job(2000, LHJ_TUPLE_32, 5, LHJ_PAGE_4K), "second job held by the clear"));
  for (const JobCase& c : jobs) kit.feed(c);
  kit.begin({&jobs[0], &jobs[1], &jobs[2]});
  lhj::Engine engine;
  engine.set_enable(true);
  h.submit(jobs[0].job);
  engine.submit(jobs[0].job);
  const auto running = engine.take();
  h.set_deadline(h.cycle() + 20000, "the first job's reads");
  while (h.hbm.reads().empty()) h.step();
  h.clear_deadline();
  for (size_t i = 1; i < jobs.size(); ++i) {
    h.submit(jobs[i].job);
    engine.submit(jobs[i].job);
  }
  h.write_reg(LHJ_REG_CONTROL, 0);
  engine.set_enable(false);
  const uint64_t cleared = h.cycle();
  const bool busy = (h.read_reg(LHJ_REG_STATUS) & LHJ_STATUS_BUSY) != 0;
  progress(format("[%llu] ENABLE cleared with %zu read bursts issued, STATUS busy %d", (unsigned long long)cleared,
                  h.hbm.reads().size(), int(busy)));
  if (!busy) throw TestFailure("test setup: the first job had ended when ENABLE was cleared");

  // The running job completes, and the others wait
  if (!running || running->tag != jobs[0].job.tag) throw TestFailure("test setup: the engine model runs another job");
  kit.wait_records(1, kit.bound(jobs[0].job), jobs[0].label);
  kit.pop_expect(jobs[0]);
  engine.complete();
  engine.pop();
  if (engine.can_take()) throw TestFailure("test setup: the engine model takes a job with ENABLE clear");
  expect_held(kit, unsigned(engine.ring_count()), 0, "after the running job completed");
  for (size_t i = 1; i < jobs.size(); ++i)
    for (const ReadRecord& r : h.hbm.reads())
      if (r.addr >= (jobs[i].job.in_addr & ~uint64_t(kBeatBytes - 1)) &&
          r.addr < jobs[i].job.in_addr + jobs[i].job.in_bytes())
        h.fail(format("'%s' read %s at cycle %llu while ENABLE was clear", jobs[i].label.c_str(), hex(r.addr).c_str(),
                      (unsigned long long)r.cycle));

  // Set ENABLE and let the held jobs run in order
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  engine.set_enable(true);
  expect_reg(h, LHJ_REG_CONTROL, kControlBits, LHJ_CONTROL_ENABLE, "CONTROL after setting ENABLE");
  take_in_order(kit, engine, jobs);
  kit.check(jobs, pages_of(jobs));

  // Abort a running job with ENABLE cleared in the same write
  JobCase c = kit.prepare(kit.job(20000, LHJ_TUPLE_8, 6, LHJ_PAGE_4K), "job aborted by a write that clears ENABLE");
  JobCase d = kit.prepare(kit.job(2000, LHJ_TUPLE_16, 4, LHJ_PAGE_4K), "job held by that write");
  kit.feed(c);
  kit.feed(d);
  kit.begin({&c, &d});
  const size_t pages_before = kit.ring.queued();
  h.submit(c.job);
  h.set_deadline(h.cycle() + 20000, "the reads of the job to abort");
  while (h.hbm.reads().empty()) h.step();
  h.clear_deadline();
  h.submit(d.job);
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ABORT);
  kit.expect_abort(c, lhj::AbortPoint::Running, 0);
  kit.wait_records(1, kit.bound(c.job), c.label);
  kit.pop_expect(c);
  expect_reg(h, LHJ_REG_CONTROL, kControlBits, 0, "CONTROL after ABORT with ENABLE clear");
  expect_held(kit, 1, 0, "after an abort that cleared ENABLE");
  const uint64_t taken = kit.paged ? pages_before - kit.ring.count() : 0;
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  kit.wait_records(1, kit.bound(d.job), d.label);
  kit.pop_expect(d);
  std::vector<JobCase> last{c, d};
  kit.check(last, {taken, d.expected.pages_needed});
}

// Clearing ENABLE in the cycle the engine takes a descriptor

constexpr unsigned kQuietCycles = 100;
constexpr unsigned kReleaseLead = 48;

// Zero-length jobs, each held on its write responses until the next trial
class TakeMeeting {
 public:
  TakeMeeting(Kit& kit, unsigned lag) : kit_(kit), h_(kit.h), lag_(lag) {}

  lhj::Job queue_job(const std::string& label) {
    const lhj::Job j = kit_.job(0, LHJ_TUPLE_8, 1);
    jobs.push_back(kit_.prepare(j, label));
    return j;
  }

  // Hand a register write over offset cycles after the last held response of
  // the running job, then hold the responses of the next job at once
  void meet(uint32_t addr, uint32_t data, long offset) {
    h_.set_deadline(h_.cycle() + 20000, "the held zero-length job");
    unsigned quiet = 0;
    while (quiet < kQuietCycles) {
      h_.step();
      const PortSample& s = h_.sample();
      const bool settled =
          h_.hbm.writes_outstanding() > 0 && !h_.checker.aw_without_data() && !h_.hbm.unmatched_w_beats();
      quiet = s.ar_valid || s.aw_valid || s.w_valid || !settled ? 0 : quiet + 1;
    }
    const unsigned held = unsigned(h_.hbm.writes_outstanding());
    const uint64_t release = h_.cycle() + kReleaseLead;
    const uint64_t last = release + held - 1;
    uint64_t handshake = 0, last_seen = 0;
    {
      Probe probe(h_, jobs.back().job, kit_.paged);
      const size_t index = probe.plan(addr, data, uint64_t(long(last) + offset - long(lag_)));
      unsigned responses = 0;
      while (!probe.writes_done() || responses < held) {
        if (h_.cycle() == release) h_.hbm.hold_b = false;
        h_.step();
        const PortSample& s = h_.sample();
        if (s.b_valid && s.b_ready && ++responses == held) {
          last_seen = h_.cycle() - 1;
          h_.hbm.hold_b = true;
        }
      }
      handshake = probe.write(index).handshake;
    }
    h_.step(200);
    h_.clear_deadline();
    if (last_seen != last || long(handshake) - long(last_seen) != offset)
      throw TestFailure(format("test setup: write handshake at %llu and last response at %llu, planned %llu and %llu",
                               (unsigned long long)handshake, (unsigned long long)last_seen,
                               (unsigned long long)(long(last) + offset), (unsigned long long)last));
  }

  unsigned ring_count() { return h_.read_reg(LHJ_REG_RING_COUNT) & 0x7F; }

  // Pop every record waiting
  void pop_all() {
    while (h_.completions_waiting()) {
      if (popped_ >= jobs.size()) h_.fail("more records than jobs");
      kit_.pop_expect(jobs[popped_++]);
    }
  }

  std::vector<JobCase> jobs;

 private:
  Kit& kit_;
  Harness& h_;
  unsigned lag_;
  size_t popped_ = 0;
};

void test_enable_meet_take(Harness& h) {
  Kit kit(h);
  expect_named_build(kit);
  fixed_fabric(h, 40);
  const unsigned lag = write_lag(h);
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  TakeMeeting m(kit, lag);
  kit.begin({});

  // Fill the ring behind a held job
  h.hbm.hold_b = true;
  h.submit(m.queue_job("first held job"));
  for (unsigned i = 0; i < kRingDepth; ++i) h.submit(m.queue_job(format("ring job %u", i)));
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, kRingDepth, "RING_COUNT with the ring full");

  // Find the take as the last offset where a submit into the full ring is dropped
  std::vector<lhj::Job> dropped;
  std::map<long, bool> drops;
  for (long offset = -4; offset <= 32; ++offset) {
    const lhj::Job j = kit.job(0, LHJ_TUPLE_8, 1);
    const auto words = j.descriptor();
    for (unsigned word = 0; word < LHJ_DESC_WORDS; ++word) h.write_reg(LHJ_REG_DESC(word), words[word]);
    h.write_reg(LHJ_REG_EVENTS, kEventsAll);
    m.meet(LHJ_REG_SUBMIT, 1, offset);
    const bool drop = (h.read_reg(LHJ_REG_EVENTS) & LHJ_EVENT_SUBMIT_OVERFLOW) != 0;
    drops[offset] = drop;
    m.pop_all();
    if (drop) {
      dropped.push_back(j);
      h.submit(m.queue_job(format("refill after the drop at %+ld", offset)));
    } else {
      m.jobs.push_back(kit.prepare(j, format("submit into the full ring at %+ld", offset)));
    }
  }
  long take = LONG_MIN;
  bool accepted = false;
  std::string line;
  for (const auto& [offset, drop] : drops) {
    line += format(" %ld:%c", offset, drop ? '1' : '0');
    if (drop && accepted) h.fail(format("submit at %+ld dropped after an earlier one was accepted", offset));
    if (drop) take = offset;
    accepted = accepted || !drop;
  }
  progress(format("submit dropped by the full ring, by offset:%s", line.c_str()));
  if (take == LONG_MIN || !accepted) throw TestFailure("test setup: the submit sweep found no take");
  progress(format("[%llu] the take is %ld cycles after the last write response", (unsigned long long)h.cycle(), take));

  // Clear ENABLE around the take, where a clear before it holds the descriptor
  line.clear();
  std::string wrong;
  std::vector<long> offsets;
  for (long offset = take - 4; offset <= take + 3; ++offset) offsets.push_back(offset);
  for (unsigned i = 0; i < 4; ++i) offsets.push_back(take);
  for (long offset : offsets) {
    const unsigned before = m.ring_count();
    m.meet(LHJ_REG_CONTROL, 0, offset);
    const unsigned after = m.ring_count();
    const bool taken = after + 1 == before;
    if (after != before && !taken) h.fail(format("RING_COUNT went from %u to %u after one clear", before, after));
    line += format(" %ld:%s", offset, taken ? "taken" : "held");
    if (taken != (offset >= take) && wrong.empty())
      wrong = format("ENABLE cleared %+ld cycles after the last response, with the take at %+ld, %s the descriptor",
                     offset, take, taken ? "let the engine take" : "held");

    // Check that no further descriptor is taken, then enable again and refill
    h.step(500);
    if (m.ring_count() != after)
      h.fail(format("a descriptor was taken with ENABLE clear after the clear at %+ld", offset));
    m.pop_all();
    h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
    h.submit(m.queue_job(format("refill after the clear at %+ld", offset)));
  }
  progress(format("next descriptor by offset of the ENABLE clear:%s", line.c_str()));
  if (!wrong.empty()) h.fail(wrong);

  // Drain and check that no dropped descriptor ran
  h.hbm.hold_b = false;
  kit.wait_records(1, 20000, "the drain");
  for (unsigned quiet = 0; quiet < 4;) {
    h.step(500);
    const unsigned waiting = h.completions_waiting();
    quiet = waiting || m.ring_count() ? 0 : quiet + 1;
    m.pop_all();
  }
  for (const lhj::Job& j : dropped)
    for (const WriteRecord& w : h.hbm.writes())
      if (w.addr >= j.meta_addr && w.addr < j.meta_addr + j.meta_bytes())
        h.fail(format("dropped descriptor with tag %u wrote its metadata", j.tag));
  std::vector<uint64_t> pages(m.jobs.size(), 0);
  kit.check(m.jobs, pages);
}

// Clearing ENABLE around a take placed by ABORT

constexpr long kNoWrite = LONG_MIN;
constexpr uint32_t kAbortEnabled = LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT;
constexpr uint32_t kTakeLength = 256;
constexpr unsigned kSettleCycles = 300;
constexpr unsigned kTakeHeldCycles = 500;
constexpr unsigned kAbortsPastTake = 3;

// What one trial saw, with offsets counted from the last response of job A
struct TakeTrial {
  long post = 0;
  long first_read = LONG_MAX;
  bool taken = false;
  uint8_t status = 0;
};

// Rule violations, kept so that the whole sweep is printed before the failure
std::vector<std::string> take_findings;

void take_finding(Harness& h, const std::string& what) {
  take_findings.push_back(what);
  progress(format("[%llu]   finding: %s", (unsigned long long)h.cycle(), what.c_str()));
}

// Job A, of zero length, holds the engine on its write responses while job B
// and the zero-length job C wait in the ring. The CONTROL write is handed over
// offset cycles after the last of A's responses, and B's responses are held in
// turn, so a B that was taken still runs when the registers are read. With
// expect_taken at 0 or 1 the write clears ENABLE, which is set again once the
// outcome is checked.
TakeTrial take_trial(Kit& kit, unsigned lag, uint32_t data, long offset, int expect_taken) {
  Harness& h = kit.h;
  const bool clear = expect_taken >= 0;
  const std::string at = offset == kNoWrite ? std::string("no write")
                                            : format("%s at %+ld", clear ? "clear" : "abort", offset);

  // Queue A with its completion interrupt, and B and C behind it
  lhj::Job first = kit.job(0, LHJ_TUPLE_8, 1);
  first.irq = true;
  std::vector<JobCase> jobs;
  jobs.push_back(kit.prepare(first, "held job, " + at));
  jobs.push_back(kit.prepare(kit.job(kTakeLength, LHJ_TUPLE_8, 4, LHJ_PAGE_4K), "job at the take, " + at));
  jobs.push_back(kit.prepare(kit.job(0, LHJ_TUPLE_8, 1), "job behind it, " + at));
  for (const JobCase& c : jobs) kit.feed(c);
  const size_t pages_before = kit.ring.queued();
  h.write_reg(LHJ_REG_EVENTS, kEventsAll);
  kit.begin({&jobs[0], &jobs[1], &jobs[2]});
  lhj::Engine engine;
  engine.set_enable(true);
  h.hbm.hold_b = true;
  for (const JobCase& c : jobs) {
    h.submit(c.job);
    engine.submit(c.job);
  }
  engine.take();

  // Wait until A has presented every write and waits on its responses
  h.set_deadline(h.cycle() + 20000, "the held zero-length job");
  for (unsigned quiet = 0; quiet < kQuietCycles;) {
    h.step();
    const PortSample& s = h.sample();
    const bool settled =
        h.hbm.writes_outstanding() > 0 && !h.checker.aw_without_data() && !h.hbm.unmatched_w_beats();
    quiet = s.ar_valid || s.aw_valid || s.w_valid || !settled ? 0 : quiet + 1;
  }

  // Release A's responses and hand the write over at its offset
  const unsigned held = unsigned(h.hbm.writes_outstanding());
  const uint64_t release = h.cycle() + kReleaseLead;
  const uint64_t last = release + held - 1;
  uint64_t handshake = 0, last_seen = 0, requests_at_last = 0;
  Flow flow;
  {
    Probe probe(h, jobs[1].job, kit.paged);
    probe.exclude({jobs[0].job.meta_addr, jobs[0].job.meta_addr + jobs[0].job.meta_bytes()});
    probe.exclude({jobs[2].job.meta_addr, jobs[2].job.meta_addr + jobs[2].job.meta_bytes()});
    size_t index = 0;
    if (offset != kNoWrite) index = probe.plan(LHJ_REG_CONTROL, data, uint64_t(long(last) + offset - long(lag)));
    unsigned responses = 0;
    while (!probe.writes_done() || responses < held) {
      if (h.cycle() == release) h.hbm.hold_b = false;
      h.step();
      const PortSample& s = h.sample();
      if (s.b_valid && s.b_ready && ++responses == held) {
        last_seen = h.cycle() - 1;
        requests_at_last = h.checker.request_valid_cycles;
        h.hbm.hold_b = true;
      }
    }
    if (offset != kNoWrite) handshake = probe.write(index).handshake;
    h.step(kSettleCycles);
    flow = probe.flow;
  }
  if (last_seen != last || (offset != kNoWrite && long(handshake) - long(last) != offset))
    throw TestFailure(format("test setup: write handshake at %llu and last response at %llu, planned %llu and %llu",
                             (unsigned long long)handshake, (unsigned long long)last_seen,
                             (unsigned long long)(long(last) + (offset == kNoWrite ? 0 : offset)),
                             (unsigned long long)last));
  if (!flow.irq_rise) h.fail(format("held job, %s: irq_o did not rise after its responses", at.c_str()));

  // Read the state while B, if taken, is held on its responses
  TakeTrial t;
  t.post = long(flow.irq_rise) - long(kIrqLag) - long(last);
  if (flow.first_ar) t.first_read = long(flow.first_ar) - long(last);
  const unsigned ring_count = h.read_reg(LHJ_REG_RING_COUNT) & 0x7F;
  const bool busy = (h.read_reg(LHJ_REG_STATUS) & LHJ_STATUS_BUSY) != 0;
  const unsigned records = h.completions_waiting();
  const bool requests = h.checker.request_valid_cycles != requests_at_last;
  t.taken = ring_count < 2;

  // Check the clear against the engine model
  if (clear) {
    engine.complete();
    if (expect_taken) engine.take();
    engine.set_enable(false);
    const std::string where = format("ENABLE cleared at %+ld", offset);
    if (ring_count != engine.ring_count())
      take_finding(h, format("%s: RING_COUNT %u, the model gives %zu", where.c_str(), ring_count,
                             engine.ring_count()));
    if (busy != engine.running())
      take_finding(h, format("%s: STATUS busy %d, the model gives %d", where.c_str(), int(busy),
                             int(engine.running())));
    if (records != 1)
      take_finding(h, format("%s: %u records waiting while the job at the take is held, expected 1", where.c_str(),
                             records));
    if (expect_taken && !flow.first_ar)
      take_finding(h, format("%s: the job at the take made no read request", where.c_str()));
    if (!expect_taken && requests)
      take_finding(h, format("%s: memory requests after the last response of the held job (first read at %+ld)",
                             where.c_str(), t.first_read));
    if (!expect_taken && kit.paged && kit.ring.count() != pages_before)
      take_finding(h, format("%s: PAGE_COUNT %u with the job left in the ring, %zu pages pushed", where.c_str(),
                             kit.ring.count(), pages_before));
  }

  // Release the responses and collect the records
  h.hbm.hold_b = false;
  if (clear) {
    const unsigned done = t.taken ? 2 : 1;
    kit.wait_records(done, 20000, "the jobs taken before the clear, " + at);
    h.step(kSettleCycles);
    expect_held(kit, 3 - done, done, format("after ENABLE cleared at %+ld", offset), kTakeHeldCycles);
    h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  }
  kit.wait_records(3, 40000, "the three jobs, " + at);

  // Check the records in order, B from where an abort landed
  kit.pop_expect(jobs[0]);
  const Completion record = h.pop_completion();
  t.status = record.status;
  if (record.status == LHJ_STATUS_ABORTED && !clear && offset != kNoWrite) {
    const bool ran = flow.first_ar || flow.data_aws || flow.meta_aws;
    kit.expect_abort(jobs[1], ran ? lhj::AbortPoint::Running : lhj::AbortPoint::Fetch, 0);
  }
  progress(format("[%llu] done '%s': status 0x%02x (%s) count %u", (unsigned long long)h.cycle(),
                  jobs[1].label.c_str(), record.status, status_name(record.status), record.count));
  if (record.tag != jobs[1].job.tag || record.status != jobs[1].expect_status || record.count != jobs[1].expect_count)
    h.fail(format("job '%s': completion tag %u status 0x%02x count %u, expected tag %u status 0x%02x (%s) count %u",
                  jobs[1].label.c_str(), record.tag, record.status, record.count, jobs[1].job.tag,
                  jobs[1].expect_status, status_name(jobs[1].expect_status), jobs[1].expect_count));
  kit.pop_expect(jobs[2]);
  const uint64_t taken = kit.paged ? pages_before - kit.ring.count() : 0;
  kit.check(jobs, {0, taken, 0});
  if (clear) {
    const bool right = t.taken == bool(expect_taken);
    progress(format("  ENABLE cleared at %+ld: %s, first read %s", offset, t.taken ? "taken" : "held",
                    t.first_read == LONG_MAX ? "none" : format("%+ld", t.first_read).c_str()));
    if (!right)
      take_finding(h, format("ENABLE cleared %+ld cycles after the last response %s the job, where the interface "
                             "gives %s",
                             offset, t.taken ? "let the engine take" : "left in the ring",
                             expect_taken ? "taken" : "left in the ring"));
  }
  return t;
}

void test_enable_clear_take(Harness& h) {
  Kit kit(h);
  expect_named_build(kit);
  fixed_fabric(h, 40);
  const unsigned lag = write_lag(h);
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);
  take_findings.clear();

  // Find A's post and B's first read without a write
  const TakeTrial reference = take_trial(kit, lag, 0, kNoWrite, -1);
  if (reference.first_read == LONG_MAX) h.fail("the job at the take made no read in the reference run");
  progress(format("[%llu] reference: post at %+ld and first read at %+ld from the last response",
                  (unsigned long long)h.cycle(), reference.post, reference.first_read));

  // Sweep ABORT from two cycles before A's post until it has ended B three times
  std::map<long, uint8_t> outcome;
  auto abort_at = [&](long offset) {
    const TakeTrial t = take_trial(kit, lag, kAbortEnabled, offset, -1);
    if (t.post != reference.post)
      throw TestFailure(format("test setup: post at %+ld, the reference gave %+ld", t.post, reference.post));
    if (t.status != LHJ_STATUS_OK && t.status != LHJ_STATUS_ABORTED)
      h.fail(format("ABORT at %+ld gave status 0x%02x", offset, t.status));
    return t.status;
  };
  unsigned aborted = 0;
  for (long offset = reference.post - 2; offset <= reference.first_read + 1 && aborted < kAbortsPastTake; ++offset) {
    outcome[offset] = abort_at(offset);
    aborted += outcome[offset] == LHJ_STATUS_ABORTED;
  }
  std::string line;
  long take = LONG_MIN;
  for (const auto& [offset, status] : outcome) {
    line += format(" %ld:%s", offset, status_name(status));
    if (status == LHJ_STATUS_ABORTED && take == LONG_MIN) take = offset - 1;
    if (status == LHJ_STATUS_OK && take != LONG_MIN)
      h.fail(format("ABORT at %+ld left the job OK after an earlier offset aborted it", offset));
  }
  progress(format("job at the take by ABORT offset:%s", line.c_str()));
  if (take == LONG_MIN || outcome.begin()->second != LHJ_STATUS_OK)
    throw TestFailure("test setup: the ABORT sweep found no take");
  for (unsigned round = 0; round < 2; ++round) {
    if (abort_at(take) != LHJ_STATUS_OK) h.fail(format("ABORT at the take (%+ld) ended the job", take));
    if (abort_at(take + 1) != LHJ_STATUS_ABORTED) h.fail(format("ABORT after the take (%+ld) left the job", take + 1));
  }
  progress(format("[%llu] the take is %ld cycles after the last response, %ld before the first read",
                  (unsigned long long)h.cycle(), take, reference.first_read - take));

  // Clear ENABLE around the take, where a clear up to one cycle before it lets it go ahead
  std::vector<long> offsets;
  for (long offset = take - 4; offset <= take + 3; ++offset) offsets.push_back(offset);
  for (unsigned round = 0; round < 4; ++round) offsets.push_back(take - 1);
  for (unsigned round = 0; round < 2; ++round) offsets.push_back(take - 2);
  line.clear();
  unsigned before = 0, before_taken = 0, second = 0, second_held = 0;
  for (long offset : offsets) {
    const TakeTrial t = take_trial(kit, lag, 0, offset, offset >= take - 1 ? 1 : 0);
    if (t.post != reference.post)
      throw TestFailure(format("test setup: post at %+ld, the reference gave %+ld", t.post, reference.post));
    line += format(" %ld:%s", offset - take, t.taken ? "taken" : "held");
    if (offset == take - 1) ++before, before_taken += t.taken;
    if (offset == take - 2) ++second, second_held += !t.taken;
  }
  progress(format("job at the take by ENABLE clear offset from the take:%s", line.c_str()));
  progress(format("[%llu] a clear one cycle before the take let it go ahead %u of %u times, one two cycles before "
                  "held the job %u of %u times",
                  (unsigned long long)h.cycle(), before_taken, before, second_held, second));
  kit.run_clean("clean job after the sweeps");
  if (!take_findings.empty())
    throw TestFailure(format("%s (first of %zu findings)", take_findings.front().c_str(), take_findings.size()));
}

const RegisterTests registration{
    {"enable_hold", "descriptors held while ENABLE is clear, then run in order", test_enable_hold},
    {"enable_clear", "ENABLE cleared while a job runs, alone and with ABORT", test_enable_clear},
    {"enable_meet_take", "ENABLE cleared in the cycle the engine takes a descriptor", test_enable_meet_take},
    {"paged_enable_meet_take", "paged build: ENABLE cleared in the cycle the engine takes a descriptor",
     test_enable_meet_take},
    {"paged_enable_hold", "paged build: descriptors held while ENABLE is clear", test_enable_hold},
    {"paged_enable_clear", "paged build: ENABLE cleared while a job runs, alone and with ABORT", test_enable_clear},
    {"enable_clear_take", "ENABLE cleared from four cycles before a take to three after", test_enable_clear_take},
    {"paged_enable_clear_take", "paged build: ENABLE cleared from four cycles before a take to three after",
     test_enable_clear_take},
};

}  // namespace

}  // namespace tb
