// Engine register, reset and error tests

#include <algorithm>

#include "bp_bench.h"
#include "tests.h"

namespace bp {

using tb::format;
using tb::Harness;
using tb::hex;
using tb::progress;

namespace {

void expect(Harness& h, uint32_t addr, uint32_t mask, uint32_t want, const char* name) {
  const uint32_t value = h.read_reg(addr) & mask;
  if (value != want) h.fail(format("%s reads %s, expected %s", name, hex(value).c_str(), hex(want).c_str()));
}

// Wait for irq_o to settle and compare it with EVENTS & IRQ_ENABLE
void expect_irq(Harness& h, bool want, const char* when) {
  h.step(3);
  if (h.sample().irq != want) h.fail(format("irq_o is %d %s", int(h.sample().irq), when));
}

void test_regs(Harness& h) {
  apply_rules(h);

  // Write in the first cycle after the reset, during the sweep
  h.write_reg(kRegDesc0 + 4 * 9, 0x1234'5640, 0xF, true);
  const uint32_t status = h.read_reg(kRegStatus);
  if (!(status & kStatusSweeping) || (status & kStatusBusy))
    h.fail(format("STATUS reads %s after reset, expected the sweep bit alone", hex(status).c_str()));
  const uint64_t start = h.cycle();
  while (h.read_reg(kRegStatus) & kStatusSweeping)
    if (h.cycle() - start > kSweepLimit) h.fail("sweep after reset did not end");
  progress(format("sweep after reset seen for %llu cycles", (unsigned long long)(h.cycle() - start)));
  expect(h, kRegDesc0 + 4 * 9, ~0u, 0x1234'5640, "DESC9 written in the first cycle");

  // Read the identification
  expect(h, kRegId, ~0u, kIdValue, "ID");
  expect(h, kRegVersion, ~0u, kVersionValue, "VERSION");
  const uint32_t info = h.read_reg(kRegBuildInfo);
  if ((info & 0xF) != 15 || ((info >> 16) & 0x7F) != 64 || ((info >> 24) & 0x7F) != 64)
    h.fail(format("BUILD_INFO reads %s", hex(info).c_str()));
  h.write_reg(kRegId, 0);
  expect(h, kRegId, ~0u, kIdValue, "ID after a write");

  // Check reset values and ignored bits
  expect(h, kRegControl, ~0u, 0, "CONTROL after reset");
  expect(h, kRegIrqEnable, ~0u, 0, "IRQ_ENABLE after reset");
  expect(h, kRegEvents, ~0u, 0, "EVENTS after reset");
  expect(h, kRegRingCount, ~0u, 0, "RING_COUNT after reset");
  expect(h, kRegCplCount, ~0u, 0, "CPL_COUNT after reset");
  h.write_reg(kRegIrqEnable, ~0u);
  expect(h, kRegIrqEnable, ~0u, 0x7, "IRQ_ENABLE after writing ones");
  h.write_reg(kRegIrqEnable, 0);
  for (uint32_t offset : {0x01Cu, 0x028u, 0x03Cu, 0x084u, 0x09Cu, 0x0A8u, 0x0FCu, 0xFFCu}) {
    h.write_reg(offset, ~0u);
    expect(h, offset, ~0u, 0, "an unassigned offset");
  }

  // Write staging words with strobes
  std::array<uint32_t, 16> words{};
  for (unsigned word = 0; word < 16; ++word) {
    words[word] = uint32_t(h.rng.next());
    h.write_reg(kRegDesc0 + 4 * word, words[word]);
  }
  for (unsigned word = 0; word < 16; ++word) expect(h, kRegDesc0 + 4 * word, ~0u, words[word], "a staging word");
  h.write_reg(kRegDesc0 + 12, 0, 0xF);
  h.write_reg(kRegDesc0 + 12, ~0u, 0x5);
  expect(h, kRegDesc0 + 12, ~0u, 0x00FF00FF, "DESC3 after a write with strobes 0101");

  // Pop an empty queue and read its zero head record
  h.write_reg(kRegCplPop, 1);
  for (uint32_t offset : {kRegCplHeadLo, kRegCplHeadRounds, kRegCplCountLo, kRegCplCountHi, kRegCplCount})
    expect(h, offset, ~0u, 0, "a head record register on an empty queue");

  // Read ABORT back as zero
  h.write_reg(kRegControl, kControlEnable | kControlAbort);
  expect(h, kRegControl, ~0u, kControlEnable, "CONTROL after ENABLE and ABORT");
  h.write_reg(kRegControl, 0);
  if (!h.hbm.reads().empty() || !h.hbm.writes().empty()) h.fail("memory accessed with no job submitted");
}

void test_events_irq(Harness& h) {
  apply_rules(h);
  h.write_reg(kRegControl, 0);
  h.auto_enable = false;
  const uint64_t sweep_limit = h.cycle() + kSweepLimit;
  while (h.read_reg(kRegStatus) & kStatusSweeping)
    if (h.cycle() > sweep_limit) h.fail("sweep after reset did not end");

  // Fill the ring while disabled, then drop one more submit
  for (unsigned i = 0; i < 64; ++i) submit_words(h, invalid_descriptor(uint16_t(0x100 + i), i % 2));
  expect(h, kRegRingCount, 0x7F, 64, "RING_COUNT with the ring full");
  expect(h, kRegEvents, ~0u, 0, "EVENTS before the dropped submit");
  expect_irq(h, false, "with nothing enabled");
  submit_words(h, invalid_descriptor(0x999, true));
  expect(h, kRegRingCount, 0x7F, 64, "RING_COUNT after a dropped submit");
  expect(h, kRegEvents, ~0u, kEventDropped, "EVENTS after a dropped submit");
  expect_irq(h, false, "with the dropped event masked");
  h.write_reg(kRegIrqEnable, kEventDropped);
  expect_irq(h, true, "with the dropped event enabled");
  h.write_reg(kRegEvents, kEventDropped, 0x0);
  expect(h, kRegEvents, ~0u, kEventDropped, "EVENTS after a clear with no strobes");
  h.write_reg(kRegEvents, kEventDropped);
  expect(h, kRegEvents, ~0u, 0, "EVENTS after clearing bit 2");
  expect_irq(h, false, "after clearing the event");

  // Run the 64 jobs, each failing validation, and read them back in order
  h.write_reg(kRegControl, kControlEnable);
  const uint64_t limit = h.cycle() + 20000;
  while (completions_waiting(h) < 64)
    if (h.cycle() > limit) h.fail("64 invalid jobs did not complete");
  expect(h, kRegRingCount, 0x7F, 0, "RING_COUNT after the jobs");
  expect(h, kRegEvents, ~0u, kEventCompletion | kEventError, "EVENTS after failed jobs");
  h.write_reg(kRegIrqEnable, kEventError);
  expect_irq(h, true, "with the error event enabled");
  for (unsigned i = 0; i < 64; ++i) {
    const Completion c = pop_completion(h);
    if (c.tag != 0x100 + i || c.status != lhj_bp::kStatusBadBits || c.rounds || c.count)
      h.fail(format("completion %u reads %s", i, describe(c).c_str()));
  }
  expect(h, kRegCplCount, 0x7F, 0, "CPL_COUNT after popping every record");
  h.write_reg(kRegEvents, 0x7);
  expect_irq(h, false, "after clearing every event");

  // Run a job without the interrupt flag
  h.write_reg(kRegIrqEnable, kEventCompletion);
  submit_words(h, invalid_descriptor(0x42, false));
  const Completion c = wait_completion(h, 5000, "an invalid job");
  if (c.tag != 0x42 || c.status != lhj_bp::kStatusBadBits) h.fail("completion " + describe(c));
  expect(h, kRegEvents, ~0u, kEventError, "EVENTS after a job without the interrupt flag");
  expect_irq(h, false, "with only the error event set and masked");
  if (!h.hbm.reads().empty() || !h.hbm.writes().empty()) h.fail("jobs failing validation accessed memory");
}

// Reset while a job is in its build or probe phase, then run a job whose
// buckets hold the entries that the first job left behind
void reset_in_phase(Harness& h, bool in_probe) {
  start_engine(h);
  Plan stale = make_plan(h, 30000, 30000, 0, 0, true);
  stale.job.bits = 12;
  place(h, stale);
  const uint64_t build_end = stale.build.addr + 8ull * stale.job.build_count;
  const uint64_t probe_end = stale.probe.addr + 8ull * stale.job.probe_count;
  bool in_build = false, probing = false;
  h.monitor = [&](const tb::PortSample& s, uint64_t) {
    if (!(s.ar_valid && s.ar_ready)) return;
    if (s.ar_addr >= (stale.build.addr & ~31ull) && s.ar_addr < build_end) in_build = true;
    if (s.ar_addr >= (stale.probe.addr & ~31ull) && s.ar_addr < probe_end) probing = true;
  };
  submit(h, stale.job);
  const uint64_t limit = h.cycle() + 200000;
  while (!(in_probe ? probing : in_build))
    if (h.cycle() > limit) h.fail("the first job never reached its phase"); else h.step();
  h.step(unsigned(100 + h.rng.below(1500)));
  h.monitor = nullptr;
  if (!in_probe && probing) h.fail("the build phase ended before the reset");
  progress(format("[%llu] reset in the %s phase", (unsigned long long)h.cycle(), in_probe ? "probe" : "build"));
  h.reset(2 + unsigned(h.rng.below(6)));

  // Check the registers right after the reset
  h.write_reg(kRegIrqEnable, kEventCompletion, 0xF, true);
  expect(h, kRegStatus, kStatusBusy, 0, "STATUS busy after reset");
  expect(h, kRegRingCount, ~0u, 0, "RING_COUNT after reset");
  expect(h, kRegCplCount, ~0u, 0, "CPL_COUNT after reset");
  expect(h, kRegControl, ~0u, 0, "CONTROL after reset");

  // Join new keys in the same buckets, with probes that carry the old build keys
  start_engine(h);
  Plan fresh = make_plan(h, 4000, 6000, 0, 0, true);
  fresh.job.bits = 12;
  for (size_t i = 0; i < fresh.probe.tuples.size(); i += 2) {
    const Bytes& old_tuple = stale.build.tuples[h.rng.below(stale.build.tuples.size())];
    std::copy(old_tuple.begin(), old_tuple.begin() + 8, fresh.probe.tuples[i].begin());
  }
  place(h, fresh);
  run_plan(h, fresh);
}

void test_reset_build(Harness& h) { reset_in_phase(h, false); }
void test_reset_probe(Harness& h) { reset_in_phase(h, true); }

// The first job after power-up, run with random initial values when the list asks for them
void test_random_init(Harness& h) {
  start_engine(h);
  Plan plan = make_plan(h, 3000, 3000, 0, 1, true);
  plan.job.bits = 15;
  plan.job.hash_mode = true;
  place(h, plan);
  run_plan(h, plan);
}

// Read and write errors and an abort, each followed by a clean job
void test_errors(Harness& h) {
  start_engine(h);

  // Write ABORT with no job running, which must not touch the next job
  h.write_reg(kRegControl, kControlEnable | kControlAbort);
  Plan first = make_plan(h, 500, 500, 0, 0, true);
  place(h, first);
  run_plan(h, first);

  for (unsigned kind = 0; kind < 4; ++kind) {
    Plan plan = make_plan(h, 3000, 4000, 0, 0, true);
    plan.build.chain = h.rng.below(2);
    tb::HbmConfig& config = h.hbm.config;
    if (kind == 0) {
      config.errors = {{false, tb::kRespSlverr, {}, long(2 + h.rng.below(60))}};
      plan.forced_status = lhj_bp::kStatusReadError;
    } else if (kind == 1) {
      config.errors = {{true, tb::kRespSlverr, {}, long(h.rng.below(8))}};
      plan.forced_status = lhj_bp::kStatusWriteError;
    } else if (kind == 2) {
      plan.forced_status = lhj_bp::kStatusAborted;
      plan.after_submit = [](Harness& harness, JobChecker& checker) {
        const uint64_t limit = harness.cycle() + 100000;
        while (!checker.saw_build_read)
          if (harness.cycle() > limit) harness.fail("build phase never started"); else harness.step();
        harness.step(unsigned(20 + harness.rng.below(300)));
        checker.abort_at(tb::timed_write(harness, kRegControl, kControlEnable | kControlAbort));
      };
    } else {
      plan.forced_status = lhj_bp::kStatusAborted;
      plan.after_submit = [](Harness& harness, JobChecker& checker) {
        const uint64_t limit = harness.cycle() + 100000;
        while (!checker.saw_probe_read)
          if (harness.cycle() > limit) harness.fail("probe phase never started"); else harness.step();
        harness.step(unsigned(50 + harness.rng.below(400)));
        checker.abort_at(tb::timed_write(harness, kRegControl, kControlEnable | kControlAbort));
      };
    }
    const char* names[] = {"read error", "write error", "abort in the build phase", "abort in the probe phase"};
    progress(format("[%llu] case: %s", (unsigned long long)h.cycle(), names[kind]));
    place(h, plan);
    run_plan(h, plan);
    config.errors.clear();

    Plan clean = make_plan(h, 1000, 1000, 1, 0, true);
    clean.probe.chain = true;
    place(h, clean);
    run_plan(h, clean);
  }
}

const tb::RegisterTests registration{
    {"regs", "registers after reset, strobes and the sweep", test_regs},
    {"events_irq", "event bits, the interrupt, a full ring and completion order", test_events_irq},
    {"reset_build", "reset in the build phase, then a job over the stale buckets", test_reset_build},
    {"reset_probe", "reset in the probe phase, then a job over the stale buckets", test_reset_probe},
    {"random_init", "first job from the initial state", test_random_init},
    {"errors", "read error, write error and aborts, each followed by a clean job", test_errors},
};

}  // namespace

}  // namespace bp
