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
void expect_held(Kit& kit, unsigned waiting, unsigned records, const std::string& when) {
  Harness& h = kit.h;
  const size_t reads = h.hbm.reads().size(), writes = h.hbm.writes().size();
  const uint64_t valid = h.checker.request_valid_cycles;
  h.step(kHeldCycles);
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, waiting, "RING_COUNT " + when);
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, records, "CPL_COUNT " + when);
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, 0, "STATUS " + when);
  if (h.hbm.reads().size() != reads || h.hbm.writes().size() != writes || h.checker.request_valid_cycles != valid)
    h.fail(format("memory requests %s (%zu reads and %zu writes)", when.c_str(), h.hbm.reads().size() - reads,
                  h.hbm.writes().size() - writes));
  progress(format("[%llu] held for %u cycles %s, %u descriptors waiting", (unsigned long long)h.cycle(), kHeldCycles,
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

const RegisterTests registration{
    {"enable_hold", "descriptors held while ENABLE is clear, then run in order", test_enable_hold},
    {"enable_clear", "ENABLE cleared while a job runs, alone and with ABORT", test_enable_clear},
    {"enable_meet_take", "ENABLE cleared in the cycle the engine takes a descriptor", test_enable_meet_take},
    {"paged_enable_meet_take", "paged build: ENABLE cleared in the cycle the engine takes a descriptor",
     test_enable_meet_take},
    {"paged_enable_hold", "paged build: descriptors held while ENABLE is clear", test_enable_hold},
    {"paged_enable_clear", "paged build: ENABLE cleared while a job runs, alone and with ABORT", test_enable_clear},
};

}  // namespace

}  // namespace tb
