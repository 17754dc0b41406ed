// Engine enable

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

// Pop the records in submission order, taking each as it comes
void take_in_order(Kit& kit, const std::vector<JobCase>& jobs, size_t first) {
  for (size_t i = first; i < jobs.size(); ++i) {
    kit.wait_records(1, kit.bound(jobs[i].job), jobs[i].label);
    kit.pop_expect(jobs[i]);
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
  for (const JobCase& c : jobs) {
    h.submit(c.job);
    progress(format("[%llu] submit '%s': %s", (unsigned long long)h.cycle(), c.label.c_str(), describe(c.job).c_str()));
  }
  expect_held(kit, unsigned(jobs.size()), 0, "with ENABLE clear from reset");
  expect_reg(h, LHJ_REG_CONTROL, ~0u, 0, "CONTROL with descriptors waiting");

  // Start them with one write
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT);
  expect_reg(h, LHJ_REG_CONTROL, kControlBits, LHJ_CONTROL_ENABLE, "CONTROL after ENABLE with ABORT");
  take_in_order(kit, jobs, 0);
  kit.check(jobs, pages_of(jobs));
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT after the jobs");

  // Clear ENABLE again, submit, and release
  h.write_reg(LHJ_REG_CONTROL, 0);
  expect_reg(h, LHJ_REG_CONTROL, kControlBits, 0, "CONTROL after clearing ENABLE");
  std::vector<JobCase> more;
  for (unsigned i = 0; i < 3; ++i)
    more.push_back(kit.prepare(kit.job(1000, LHJ_TUPLE_16, 5, LHJ_PAGE_4K), format("job %u after a clear", i)));
  for (const JobCase& c : more) kit.feed(c);
  kit.begin({&more[0], &more[1], &more[2]});
  for (const JobCase& c : more) h.submit(c.job);
  expect_held(kit, 3, 0, "with ENABLE cleared by software");
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  take_in_order(kit, more, 0);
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
  h.submit(jobs[0].job);
  h.set_deadline(h.cycle() + 20000, "the first job's reads");
  while (h.hbm.reads().empty()) h.step();
  h.clear_deadline();
  for (size_t i = 1; i < jobs.size(); ++i) h.submit(jobs[i].job);
  h.write_reg(LHJ_REG_CONTROL, 0);
  const uint64_t cleared = h.cycle();
  const bool busy = (h.read_reg(LHJ_REG_STATUS) & LHJ_STATUS_BUSY) != 0;
  progress(format("[%llu] ENABLE cleared with %zu read bursts issued, STATUS busy %d", (unsigned long long)cleared,
                  h.hbm.reads().size(), int(busy)));
  if (!busy) throw TestFailure("test setup: the first job had ended when ENABLE was cleared");

  // The running job completes, and the others wait
  kit.wait_records(1, kit.bound(jobs[0].job), jobs[0].label);
  kit.pop_expect(jobs[0]);
  expect_held(kit, 2, 0, "after the running job completed");
  for (size_t i = 1; i < jobs.size(); ++i)
    for (const ReadRecord& r : h.hbm.reads())
      if (r.addr >= (jobs[i].job.in_addr & ~uint64_t(kBeatBytes - 1)) && r.addr < jobs[i].job.in_addr + jobs[i].job.in_bytes())
        h.fail(format("'%s' read %s at cycle %llu while ENABLE was clear", jobs[i].label.c_str(), hex(r.addr).c_str(),
                      (unsigned long long)r.cycle));

  // Set ENABLE and let the held jobs run in order
  h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  expect_reg(h, LHJ_REG_CONTROL, kControlBits, LHJ_CONTROL_ENABLE, "CONTROL after setting ENABLE");
  take_in_order(kit, jobs, 1);
  kit.check(jobs, pages_of(jobs));
}

const RegisterTests registration{
    {"enable_hold", "descriptors held while ENABLE is clear, then run in order", test_enable_hold},
    {"enable_clear", "ENABLE cleared while a job runs: it completes and the next waits", test_enable_clear},
    {"paged_enable_hold", "paged build: descriptors held while ENABLE is clear", test_enable_hold},
    {"paged_enable_clear", "paged build: ENABLE cleared while a job runs", test_enable_clear},
};

}  // namespace

}  // namespace tb
