// Engine requests that meet on one register, queue or resource

#include <algorithm>
#include <climits>
#include <map>
#include <optional>
#include <tuple>

#include "bp_timing.h"
#include "tests.h"

namespace bp {

using tb::format;
using tb::Harness;
using tb::hex;
using tb::progress;

namespace {

constexpr unsigned kIdleWait = 3000;

// Small job, placed once and run again after every reset
Plan small_plan(Harness& h, uint32_t build, uint32_t probe) {
  Plan plan = make_plan(h, build, probe, 0, 0, true);
  plan.job.bits = 8;
  place(h, plan);
  return plan;
}

// Reset, enable the given interrupts and wait for the sweep, with ENABLE clear
uint64_t fresh(Harness& h, uint32_t irq_enable) {
  const uint64_t base = restart(h);
  h.write_reg(kRegIrqEnable, irq_enable);
  return base;
}

// First rise of irq_o and first AR after a cycle, recorded beside the job checker
struct Marks {
  uint64_t irq_rise = 0;
  uint64_t first_ar = 0;
  bool irq_previous = false;
  std::vector<uint8_t> irq_trace;
  uint64_t trace_from = 0;

  void watch(Harness& h) {
    irq_previous = h.sample().irq;
    auto previous = h.monitor;
    h.monitor = [this, previous](const tb::PortSample& s, uint64_t cycle) {
      if (previous) previous(s, cycle);
      if (s.irq && !irq_previous && !irq_rise) irq_rise = cycle;
      irq_previous = s.irq;
      if (s.ar_valid && s.ar_ready && !first_ar) first_ar = cycle;
      if (trace_from && cycle >= trace_from && irq_trace.size() < 16) irq_trace.push_back(s.irq);
    };
  }
};

void expect_completion(Harness& h, const Completion& c, uint16_t tag, uint8_t status, const char* what) {
  if (c.tag != tag || c.status != status)
    h.fail(format("%s: completion %s, expected tag %u status 0x%02x", what, describe(c).c_str(), tag, status));
}

// ABORT handed over from five cycles before the completion post to two after it
void test_meet_abort_post(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = lite_lag(h);
  Plan plan = small_plan(h, 300, 300);
  Plan next = small_plan(h, 200, 200);

  auto trial = [&](std::optional<long> abort_at, bool aborted) {
    const uint64_t base = fresh(h, kEventCompletion);
    h.write_reg(kRegControl, kControlEnable);
    plan.forced_status = aborted ? lhj_bp::kStatusAborted : -1;
    Marks marks;
    plan.after_submit = [&](Harness& harness, JobChecker& checker) {
      marks.watch(harness);
      if (!abort_at) return;
      const uint64_t handshake =
          write_at(harness, kRegControl, kControlEnable | kControlAbort, base + uint64_t(*abort_at), lag);
      if (aborted) checker.abort_at(handshake);
    };
    run_plan(h, plan);
    if (!marks.irq_rise) h.fail("irq_o never rose for the job");
    const uint64_t rise = marks.irq_rise - base;
    next.after_submit = nullptr;
    run_plan(h, next);
    return rise;
  };

  // Find the post from irq_o, which rises two register stages after it
  const uint64_t rise = trial(std::nullopt, false);
  if (trial(std::nullopt, false) != rise) h.fail("two runs of the same job post in different cycles");
  const long post = long(rise) - 2;
  progress(format("post %ld cycles after the reset (irq_o at %llu)", post, (unsigned long long)rise));

  for (long offset = -5; offset <= 2; ++offset) {
    const bool aborted = offset <= -3;
    progress(format("case: ABORT %ld cycles from the post, expect %s", offset, aborted ? "ABORTED" : "OK"));
    trial(post + offset, aborted);
  }
}

// ABORT around the take that an ENABLE write starts, of a valid and of an invalid descriptor
void test_meet_abort_take(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = lite_lag(h);
  Plan plan = small_plan(h, 300, 300);
  Plan invalid = plan;
  invalid.job.bits = 0;
  invalid.job.tag = uint16_t(plan.job.tag + 1);

  struct Result {
    uint64_t enable = 0, abort = 0, first_ar = 0, irq = 0;
    uint64_t reads = 0, writes = 0;
  };
  // Abort planned at offset cycles from the take, which is the second cycle after the ENABLE handshake
  auto trial = [&](Plan& job, std::optional<long> offset, long first_ar_offset, long fetch_last = LONG_MIN) {
    const uint64_t base = fresh(h, kEventCompletion);
    Result result;
    Marks marks;
    const bool valid = lhj_bp::validate(job.job) == lhj_bp::kStatusOk;
    job.after_submit = [&](Harness& harness, JobChecker& checker) {
      marks.watch(harness);
      WriteTimer timer(harness);
      const uint64_t enable_at = harness.cycle() + lag + 4;
      if (offset && *offset < -2) timer.plan(kRegControl, kControlAbort, enable_at + 2 + uint64_t(*offset) - lag);
      timer.plan(kRegControl, kControlEnable, enable_at - lag);
      if (offset && *offset >= -2) timer.plan(kRegControl, kControlEnable | kControlAbort, enable_at + 2 + *offset - lag);
      timer.finish(400);
      const size_t enable_index = offset && *offset < -2 ? 1 : 0;
      result.enable = timer.write(enable_index).handshake;
      if (offset) result.abort = timer.write(1 - enable_index).handshake;
      const long got = long(result.abort) - long(result.enable + 2);
      if (offset && valid && got >= 1) {
        job.forced_status = lhj_bp::kStatusAborted;
        checker.ends_in_error = true;
        checker.abort_at(result.abort);
        // An abort in fetch or validation reports no round, and one decided
        // before the first read may come before or after the round starts
        if (got <= fetch_last)
          job.rounds_low = job.rounds_high = 0;
        else if (got + 2 <= first_ar_offset)
          job.rounds_low = 0;
      }
      if (offset)
        progress(format("ENABLE handshake %llu, take %llu, ABORT handshake %llu (%ld from the take, %ld planned)",
                        (unsigned long long)(result.enable - base), (unsigned long long)(result.enable + 2 - base),
                        (unsigned long long)(result.abort - base), got, *offset));
      // Catch an abort that reaches past the first read of the rehearsal
      if (offset && valid && got >= 1 && got + 2 <= first_ar_offset && marks.first_ar)
        harness.fail("the job read memory before its abort could be decided");
    };
    job.forced_status = -1;
    job.rounds_low = job.rounds_high = -1;
    run_plan(h, job);
    result.first_ar = marks.first_ar;
    result.irq = marks.irq_rise;
    result.reads = h.hbm.reads().size();
    result.writes = h.hbm.writes().size();
    return result;
  };

  // Find the first read and the post of the valid job, counted from the take
  const Result rehearsal = trial(plan, std::nullopt, LONG_MAX);
  const long first_ar = long(rehearsal.first_ar) - long(rehearsal.enable + 2);
  const long valid_post = long(rehearsal.irq) - 2 - long(rehearsal.enable + 2);
  progress(format("valid job: first AR %ld cycles and post %ld cycles after its take", first_ar, valid_post));
  const Result invalid_rehearsal = trial(invalid, std::nullopt, LONG_MAX);
  const long invalid_post = long(invalid_rehearsal.irq) - 2 - long(invalid_rehearsal.enable + 2);
  progress(format("invalid job: post %ld cycles after its take", invalid_post));

  // An abort three or more cycles before the invalid job's post reaches that job
  // in its fetch or validation, and the valid job is fetched and validated in
  // the same cycles, so it must report no round there
  const long fetch_last = invalid_post - 3;
  progress(format("ABORT 1 to %ld cycles after the take falls in fetch or validation", fetch_last));

  // Sweep the abort over the take, the fetch and validation, and the first reads
  std::vector<long> reached;
  // The port takes a second write three cycles after the first, so the ABORT
  // comes either before the ENABLE write or from the cycle after the take
  for (long offset = -8; offset <= first_ar + 2; ++offset) {
    if (offset > -5 && offset < 1) continue;
    const Result result = trial(plan, offset, first_ar, fetch_last);
    const long got = long(result.abort) - long(result.enable + 2);
    reached.push_back(got);
    if (got >= 1 && got + 2 <= first_ar && (result.reads || result.writes))
      h.fail(format("an abort %ld cycles after the take let %llu reads and %llu writes out", got,
                    (unsigned long long)result.reads, (unsigned long long)result.writes));
  }
  std::string list;
  for (long got : reached) list += format(" %ld", got);
  progress("ABORT offsets from the take reached:" + list);
  if (std::find(reached.begin(), reached.end(), 0) == reached.end())
    progress("note: no ABORT handshake fell in the take cycle itself");

  // An invalid descriptor keeps its validation code whenever the abort comes
  invalid.forced_status = -1;
  for (long offset = 1; offset <= invalid_post + 2; ++offset) {
    const Result result = trial(invalid, offset, LONG_MAX);
    if (result.reads || result.writes) h.fail("the invalid job touched memory");
  }

  // Every validation code, with the abort in the cycle after the take
  const std::pair<const char*, void (*)(lhj_bp::Job&)> spoilers[] = {
      {"bucket bits 0", [](lhj_bp::Job& j) { j.bits = 0; }},
      {"build size code 5", [](lhj_bp::Job& j) { j.build_code = 5; }},
      {"unaligned page chain", [](lhj_bp::Job& j) { j.probe_chain = true, j.probe_addr |= 0x840; }},
      {"unaligned output", [](lhj_bp::Job& j) { j.out_addr += 32; }},
      {"unaligned overflow", [](lhj_bp::Job& j) { j.ovf_addr += 16; }},
      {"even constant", [](lhj_bp::Job& j) { j.hash_mode = true, j.hash_const &= ~1ull; }},
      {"output past 2^48", [](lhj_bp::Job& j) { j.out_addr = (1ull << 48) - 64, j.out_capacity = 65; }},
      {"overflow too short", [](lhj_bp::Job& j) { j.build_count = 40000, j.ovf_length = 2 * j.region_bytes() - 64; }},
  };
  uint8_t code = lhj_bp::kStatusBadBits;
  for (const auto& [name, spoil] : spoilers) {
    Plan bad = plan;
    spoil(bad.job);
    bad.job.tag = uint16_t(plan.job.tag + 2 + code);
    if (lhj_bp::validate(bad.job) != code) h.fail(format("the model gives %s code 0x%02x", name, lhj_bp::validate(bad.job)));
    progress(format("case: %s with an ABORT in the cycle after the take, expect 0x%02x", name, code));
    const Result result = trial(bad, 1, LONG_MAX);
    if (result.reads || result.writes) h.fail("the invalid job touched memory");
    ++code;
  }
}

// ENABLE cleared around the take of a descriptor, started by an ENABLE write
// and by the completion of the job before it
void test_meet_enable_take(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = lite_lag(h);
  Plan plan = small_plan(h, 300, 300);
  const uint16_t first_tag = 0x500, last_tag = 0x501;

  // Take started by the ENABLE write, with the clear as close behind it as the port allows
  {
    fresh(h, kEventCompletion);
    plan.after_submit = [&](Harness& harness, JobChecker&) {
      submit_words(harness, invalid_descriptor(last_tag, false));
      WriteTimer timer(harness);
      const uint64_t enable_at = harness.cycle() + lag + 4;
      timer.plan(kRegControl, kControlEnable, enable_at - lag);
      timer.plan(kRegControl, 0, enable_at + 1 - lag);
      timer.finish(400);
      progress(format("ENABLE cleared %ld cycles from the take it started",
                      long(timer.write(1).handshake) - long(timer.write(0).handshake + 2)));
    };
    run_plan(h, plan);
    h.step(kIdleWait);
    if ((h.read_reg(kRegRingCount) & 0x7F) != 1 || completions_waiting(h) != 0 ||
        (h.read_reg(kRegStatus) & kStatusBusy))
      h.fail("a descriptor was taken after ENABLE was cleared");
  }

  // Take started by the post of an invalid job: find the post, then sweep the clear over it
  Plan& valid = plan;
  valid.after_submit = nullptr;
  struct Result {
    bool taken = false;
    uint64_t first_post = 0;
  };
  auto trial = [&](std::optional<long> clear_at, std::optional<long> abort_at, bool aborted) {
    const uint64_t base = fresh(h, kEventCompletion);
    Result result;
    submit_words(h, invalid_descriptor(first_tag, true));
    const lhj_bp::Outcome expected = lhj_bp::run(valid.job, [&](uint64_t addr) { return h.memory.read(addr); });
    h.hbm.clear_logs();
    submit(h, valid.job);
    submit_words(h, invalid_descriptor(last_tag, false));
    Marks marks;
    std::optional<JobChecker> checker;
    checker.emplace(h, valid.job, valid.build, valid.probe, expected);
    checker->guards = valid.guards;
    checker->ends_in_error = aborted;
    marks.watch(h);
    WriteTimer timer(h);
    timer.plan(kRegControl, kControlEnable, h.cycle() + 4);
    if (clear_at) timer.plan(kRegControl, 0, base + uint64_t(*clear_at) - lag);
    if (abort_at) timer.plan(kRegControl, kControlEnable | kControlAbort, base + uint64_t(*abort_at) - lag);
    timer.finish(100000);
    if (clear_at && timer.write(1).handshake != base + uint64_t(*clear_at))
      h.fail(format("ENABLE clear planned for %ld landed at %llu", *clear_at,
                    (unsigned long long)(timer.write(1).handshake - base)));
    if (abort_at) {
      if (timer.write(1).handshake != base + uint64_t(*abort_at))
        h.fail(format("ABORT planned for %ld landed at %llu", *abort_at,
                      (unsigned long long)(timer.write(1).handshake - base)));
      if (aborted) checker->abort_at(timer.write(1).handshake);
    }
    h.step(unsigned(job_budget(valid, expected.count) / 8));
    result.first_post = marks.irq_rise ? marks.irq_rise - 2 - base : 0;
    const unsigned ring = h.read_reg(kRegRingCount) & 0x7F;
    const unsigned records = completions_waiting(h);
    const Completion first = pop_completion(h);
    expect_completion(h, first, first_tag, lhj_bp::kStatusBadBits, "the first job");
    if (ring == 2 && records == 1) {
      if (checker->reads || checker->writes) h.fail("the job that was not taken touched memory");
      return result;
    }
    result.taken = true;
    if (records < 2) h.fail(format("%u records and %u descriptors left", records, ring));
    const Completion second = pop_completion(h);
    const uint8_t want = aborted ? lhj_bp::kStatusAborted : expected.status;
    expect_completion(h, second, valid.job.tag, want, "the job behind it");
    if (!aborted && second.count != expected.count) h.fail("the job behind it gives count " + describe(second));
    checker->finish(second);
    if (clear_at && (ring != 1 || records != 2)) h.fail(format("%u descriptors and %u records left after the clear", ring, records));
    return result;
  };

  const Result rehearsal = trial(std::nullopt, std::nullopt, false);
  const long post = long(rehearsal.first_post);
  progress(format("first job posts %ld cycles after the reset", post));
  std::optional<long> first_taken;
  for (long offset = -5; offset <= 6; ++offset) {
    const Result result = trial(post + offset, std::nullopt, false);
    progress(format("case: ENABLE cleared %ld cycles from the first post: the next descriptor %s", offset,
                    result.taken ? "is taken" : "stays"));
    if (first_taken && !result.taken) h.fail("the take is not monotone in the clear's cycle");
    if (result.taken && !first_taken) first_taken = post + offset;
  }
  if (!first_taken) h.fail("no clear in the window let the next descriptor be taken");

  // The take is one cycle after the first clear that lets it through
  const long take = *first_taken + 1;
  progress(format("take of the next descriptor %ld cycles after the reset, %ld after the post", take, take - post));
  if (take != post + 1) h.fail(format("the next descriptor is taken %ld cycles after the post, expected 1", take - post));
  progress("case: ABORT in the take cycle");
  trial(std::nullopt, take, false);
  progress("case: ABORT in the cycle after the take");
  trial(std::nullopt, take + 1, true);
}

// STATUS, EVENTS and irq_o around the post of a completion, with the next
// descriptor waiting, each register read once per rerun in a chosen cycle
void test_post_cycles(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = read_lag(h);
  const uint32_t bits = kEventCompletion | kEventError;
  constexpr uint16_t kNextTag = 0x7A;
  Plan plan = small_plan(h, 200, 200);
  plan.output = Output::Zero;
  place(h, plan);

  // Run the OUTPUT_FULL job with an invalid descriptor behind it and ENABLE set
  // after both are queued, reading one register in the planned cycle
  auto trial = [&](uint32_t addr, std::optional<long> read_at_cycle) {
    const uint64_t base = fresh(h, bits);
    Marks marks;
    uint32_t value = 0;
    plan.after_submit = [&](Harness& harness, JobChecker&) {
      submit_words(harness, invalid_descriptor(kNextTag, false));
      marks.watch(harness);
      harness.write_reg(kRegControl, kControlEnable);
      if (read_at_cycle) value = read_at(harness, addr, base + uint64_t(*read_at_cycle), lag);
    };
    run_plan(h, plan);
    expect_completion(h, wait_completion(h, 5000, "the descriptor behind the job"), kNextTag,
                      lhj_bp::kStatusBadBits, "the descriptor behind the job");
    if (!marks.irq_rise) h.fail("irq_o never rose for the job");
    return std::make_pair(long(marks.irq_rise - base), value);
  };

  // Place the post two cycles before the rise of irq_o
  const long rise = trial(kRegStatus, std::nullopt).first;
  if (trial(kRegStatus, std::nullopt).first != rise) h.fail("two runs of the same job post in different cycles");
  const long post = rise - 2;
  progress(format("irq_o rises %ld cycles after the reset, so the post is in cycle %ld", rise, post));
  std::vector<std::string> findings;

  // Read STATUS from two cycles before the post to three after it. Busy reads
  // set up to P - 1 and clear at P. The invalid descriptor is taken at P + 1,
  // the earliest take, and a read whose handshake is in that cycle already
  // returns the next job busy, because the read takes its value after it.
  for (long offset = -2; offset <= 3; ++offset) {
    const auto [got_rise, value] = trial(kRegStatus, post + offset);
    if (got_rise != rise) h.fail("irq_o rose in another cycle when STATUS was read");
    const bool busy = value & kStatusBusy;
    const bool want = offset != 0;
    progress(format("case: STATUS read at P%+ld: busy %d, expected %d", offset, int(busy), int(want)));
    if (value & kStatusSweeping) findings.push_back(format("STATUS reads the sweep bit at P%+ld", offset));
    if (busy != want)
      findings.push_back(format("STATUS reads busy %d at P%+ld, expected %d", int(busy), offset, int(want)));
  }

  // Read EVENTS from two cycles before the post to one after it, clear up to
  // P - 1 and both bits from P
  for (long offset = -2; offset <= 1; ++offset) {
    const auto [got_rise, value] = trial(kRegEvents, post + offset);
    if (got_rise != rise) h.fail("irq_o rose in another cycle when EVENTS was read");
    const uint32_t want = offset >= 0 ? bits : 0;
    progress(format("case: EVENTS read at P%+ld: %s, expected %s", offset, hex(value).c_str(), hex(want).c_str()));
    if (value != want)
      findings.push_back(format("EVENTS reads %s at P%+ld, expected %s", hex(value).c_str(), offset,
                                hex(want).c_str()));
  }

  for (const std::string& finding : findings) progress("finding: " + finding);
  if (!findings.empty())
    h.fail(format("%zu findings around the post, the first: %s", findings.size(), findings[0].c_str()));
}

// EVENTS and irq_o in the cycles after a W1C clear of bits 0 and 1
void test_clear_cycles(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = lite_lag(h);
  const uint32_t bits = kEventCompletion | kEventError;

  // Clear bits 0 and 1, which an invalid job sets, with its handshake in
  // cycle H, and read EVENTS once per job from H - 1 to H + 2. The bits read
  // set at H - 1 and clear from H + 1, and irq_o falls at H + 3. A read whose
  // handshake shares cycle H with the clear may return the old or the new value
  // (Where requests meet), so that read is printed and not checked.
  const unsigned read_delay = read_lag(h);
  std::vector<std::string> findings;
  fresh(h, bits);
  h.write_reg(kRegControl, kControlEnable);
  for (long offset = -1; offset <= 2; ++offset) {
    submit_words(h, invalid_descriptor(uint16_t(0x78 + offset), true));
    wait_completion(h, 5000, "an invalid job");
    h.step(4);
    if (!h.sample().irq) h.fail("irq_o low with the completion and error events set");
    bool previous = h.sample().irq;
    uint64_t fall = 0;
    h.monitor = [&](const tb::PortSample& s, uint64_t cycle) {
      if (previous && !s.irq && !fall) fall = cycle;
      previous = s.irq;
    };
    WriteTimer timer(h);
    const uint64_t at = h.cycle() + lag + read_delay + 2;
    timer.plan(kRegEvents, bits, at - lag);
    timer.plan_read(kRegEvents, uint64_t(long(at) + offset) - read_delay);
    timer.finish();
    h.step(10);
    h.monitor = nullptr;
    if (timer.write(0).handshake != at) h.fail("the clear missed its cycle");
    if (timer.read(0).handshake != uint64_t(long(at) + offset)) h.fail("the EVENTS read missed its cycle");
    const uint32_t value = timer.read(0).data & bits;
    const long fall_offset = fall ? long(fall - at) : -1L;
    if (offset == 0) {
      progress(format("case: EVENTS read at H: %s (old or new value allowed); irq_o falls at H%+ld",
                      hex(value).c_str(), fall_offset));
    } else {
      const uint32_t want = offset < 0 ? bits : 0;
      progress(format("case: EVENTS read at H%+ld: %s, expected %s; irq_o falls at H%+ld", offset,
                      hex(value).c_str(), hex(want).c_str(), fall_offset));
      if (value != want)
        findings.push_back(format("EVENTS reads %s at H%+ld, expected %s", hex(value).c_str(), offset,
                                  hex(want).c_str()));
    }
    if (fall_offset != 3) findings.push_back(format("irq_o falls at H%+ld, expected H+3", fall_offset));
    pop_completion(h);
  }
  for (const std::string& finding : findings) progress("finding: " + finding);
  if (!findings.empty()) h.fail(format("%zu findings on the clear, the first: %s", findings.size(), findings[0].c_str()));
}

// EVENTS cleared in the cycle the block sets the same bits
void test_meet_events(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = lite_lag(h);
  const uint32_t bits = kEventCompletion | kEventError;

  // Find the post of an OUTPUT_FULL job, which sets both bits
  Plan plan = small_plan(h, 200, 200);
  plan.output = Output::Zero;
  place(h, plan);
  auto trial = [&](std::optional<long> clear_at, long rise_expected) {
    const uint64_t base = fresh(h, bits);
    h.write_reg(kRegControl, kControlEnable);
    Marks marks;
    uint32_t events = 0;
    plan.after_submit = [&](Harness& harness, JobChecker&) {
      marks.watch(harness);
      if (!clear_at) return;
      marks.trace_from = base + uint64_t(rise_expected);
      write_at(harness, kRegEvents, bits, base + uint64_t(*clear_at), lag);
      harness.step(unsigned(base + rise_expected + 20 - harness.cycle()));
      events = harness.read_reg(kRegEvents) & bits;
    };
    run_plan(h, plan);
    return std::make_tuple(marks.irq_rise - base, events, marks.irq_trace);
  };
  // irq_o rises two cycles after the post, and a clear acts one cycle after its handshake
  const long rise = long(std::get<0>(trial(std::nullopt, 0)));
  const long post = rise - 2;
  const long meet = post - 1;
  progress(format("OUTPUT_FULL job posts %ld cycles after the reset; a clear at %ld meets it", post, meet));
  for (long offset = -2; offset <= 2; ++offset) {
    const auto [got_rise, events, trace] = trial(meet + offset, rise);
    const bool kept = offset <= 0;
    std::string pattern;
    for (uint8_t level : trace) pattern += level ? '1' : '0';
    progress(format("case: clear %ld cycles from the meeting: EVENTS %s, irq_o from the rise %s", offset,
                    hex(events).c_str(), pattern.c_str()));
    if (long(got_rise) != rise) h.fail("irq_o rose in another cycle than in the run without a clear");
    if (kept && events != bits) h.fail(format("EVENTS reads %s, expected the bits kept", hex(events).c_str()));
    if (!kept && events != 0) h.fail(format("EVENTS reads %s, expected the bits cleared", hex(events).c_str()));

    // Expect irq_o high from the rise until three cycles after a clear that acts after the set
    std::string want;
    for (long i = 0; i < 16; ++i) want += (kept || i < offset) ? '1' : '0';
    if (pattern != want) h.fail(format("irq_o from the rise reads %s, expected %s", pattern.c_str(), want.c_str()));
  }

  // Clear bit 2 around the cycle a submit into the full ring sets it
  auto dropped = [&](std::optional<long> clear_at) {
    const uint64_t base = fresh(h, kEventDropped);
    for (unsigned i = 0; i < 64; ++i) submit_words(h, invalid_descriptor(uint16_t(0x400 + i), false));
    bool previous = h.sample().irq;
    uint64_t rise = 0;
    h.monitor = [&](const tb::PortSample& sample, uint64_t cycle) {
      if (sample.irq && !previous && !rise) rise = cycle;
      previous = sample.irq;
    };
    WriteTimer timer(h);
    const uint64_t submit_at = h.cycle() + lag + 4;
    timer.plan(kRegSubmit, 1, submit_at - lag);
    if (clear_at) timer.plan(kRegEvents, kEventDropped, base + uint64_t(*clear_at) - lag);
    timer.finish(400);
    h.step(20);
    h.monitor = nullptr;
    if (timer.write(0).handshake != submit_at) h.fail("the submit missed its cycle");
    if (clear_at && timer.write(1).handshake != base + uint64_t(*clear_at)) h.fail("the clear missed its cycle");
    const bool kept = h.read_reg(kRegEvents) & kEventDropped;
    return std::make_tuple(long(submit_at - base), rise ? long(rise - base) : -1L, kept);
  };
  const auto rehearsal = dropped(std::nullopt);
  const long submit_rel = std::get<0>(rehearsal), drop_rise = std::get<1>(rehearsal);
  if (drop_rise < 0) h.fail("irq_o did not rise for the dropped submit");
  const long drop_meet = drop_rise - 2 - 1;
  progress(format("a dropped submit sets bit 2 %ld cycles after its handshake; a clear at %ld cycles meets it",
                  drop_rise - 2 - submit_rel, drop_meet - submit_rel));
  if (drop_meet - 1 - submit_rel < 3) {
    progress("note: the register port takes no clear that early after the submit, so bit 2 is not met");
  } else {
    for (long offset = -1; offset <= 1; ++offset) {
      const bool kept = std::get<2>(dropped(drop_meet + offset));
      progress(format("case: bit 2 cleared %ld cycles from the meeting: %s", offset, kept ? "kept" : "cleared"));
      if (kept != (offset <= 0)) h.fail("bit 2 does not meet its clear as the specification says");
    }
  }
}

// CPL_POP around the post of the record that fills the queue, a full queue and
// a ring that wraps while completions are unread
void test_meet_cpl_pop(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = lite_lag(h);
  Plan plan = small_plan(h, 300, 300);
  constexpr unsigned kFill = 63;

  // Queue fill records, run the job behind them, pop once in the planned cycle,
  // and expect the given number of records left
  auto trial = [&](unsigned fill, std::optional<long> pop_at, unsigned want) {
    const uint64_t base = fresh(h, kEventCompletion);
    for (unsigned i = 0; i < fill; ++i) submit_words(h, invalid_descriptor(uint16_t(0x200 + i), false));
    const lhj_bp::Outcome expected = lhj_bp::run(plan.job, [&](uint64_t addr) { return h.memory.read(addr); });
    h.hbm.clear_logs();
    submit(h, plan.job);
    Marks marks;
    JobChecker checker(h, plan.job, plan.build, plan.probe, expected);
    checker.guards = plan.guards;
    marks.watch(h);
    WriteTimer timer(h);
    timer.plan(kRegControl, kControlEnable, h.cycle() + 4);
    if (pop_at) timer.plan(kRegCplPop, 1, base + uint64_t(*pop_at) - lag);
    timer.finish(100000);
    if (pop_at && timer.write(1).handshake != base + uint64_t(*pop_at)) h.fail("the pop missed its cycle");
    const uint64_t limit = h.cycle() + job_budget(plan, expected.count);
    while (!marks.irq_rise)
      if (h.cycle() > limit) h.fail("the job did not complete"); else h.step();
    h.step(20);
    const unsigned records = completions_waiting(h);
    if (records != want) h.fail(format("%u records after the post, expected %u", records, want));
    const unsigned popped = fill + 1 - want;
    for (unsigned i = popped; i < fill; ++i)
      expect_completion(h, pop_completion(h), uint16_t(0x200 + i), lhj_bp::kStatusBadBits, "a filling record");
    if (popped <= fill) {
      const Completion c = pop_completion(h);
      expect_completion(h, c, plan.job.tag, expected.status, "the record of the job");
      if (c.count != expected.count || c.rounds != expected.rounds) h.fail("the job's record reads " + describe(c));
      checker.finish(c);
    }
    return long(marks.irq_rise - base);
  };

  const long rise = trial(kFill, std::nullopt, kFill + 1);
  progress(format("the 64th record is posted two cycles before irq_o rises, %ld cycles after the reset", rise));
  for (long offset = -8; offset <= 1; ++offset) {
    progress(format("case: CPL_POP %ld cycles from the rise of irq_o", offset));
    if (trial(kFill, rise + offset, kFill) != rise) h.fail("irq_o rose in another cycle when CPL_POP was written");
  }

  // Pop an empty queue around the post of its first record. The pop acts two
  // cycles after its handshake, so a handshake two cycles before the post meets
  // it and leaves the record, and one a cycle later removes it.
  const long empty_rise = trial(0, std::nullopt, 1);
  const long post = empty_rise - 2;
  progress(format("the record into the empty queue is posted %ld cycles after the reset", post));
  for (long offset = -3; offset <= 0; ++offset) {
    const unsigned want = offset <= -2 ? 1 : 0;
    progress(format("case: CPL_POP handshake %ld cycles from the post into the empty queue, expect %u record%s", offset,
                    want, want == 1 ? ", the job's" : "s"));
    if (trial(0, post + offset, want) != empty_rise) h.fail("irq_o rose in another cycle when CPL_POP was written");
  }

  // Fill the queue and the ring, drop a submit, and let pops release the takes
  fresh(h, 0);
  for (unsigned i = 0; i < 64; ++i) submit_words(h, invalid_descriptor(uint16_t(0x100 + i), false));
  submit_words(h, invalid_descriptor(0x999, false));
  if ((h.read_reg(kRegEvents) & kEventDropped) == 0) h.fail("a submit into the full ring was not dropped");
  h.write_reg(kRegEvents, kEventDropped);
  h.write_reg(kRegControl, kControlEnable);
  const uint64_t limit = h.cycle() + 20000;
  while (completions_waiting(h) < 64)
    if (h.cycle() > limit) h.fail("64 invalid jobs did not complete");
  for (unsigned i = 0; i < 64; ++i) submit_words(h, invalid_descriptor(uint16_t(0x140 + i), false));
  h.step(kIdleWait);
  if ((h.read_reg(kRegRingCount) & 0x7F) != 64 || completions_waiting(h) != 64 ||
      (h.read_reg(kRegStatus) & kStatusBusy))
    h.fail("a descriptor was taken while the completion queue was full");
  submit_words(h, invalid_descriptor(0x998, false));
  if ((h.read_reg(kRegEvents) & kEventDropped) == 0) h.fail("a submit into the wrapped full ring was not dropped");
  progress("queue and ring full after the wrap; popping");
  for (unsigned i = 0; i < 128; ++i) {
    const Completion c = pop_completion(h);
    expect_completion(h, c, uint16_t(0x100 + i), lhj_bp::kStatusBadBits, "a record after the wrap");
    if (i < 64) {
      const uint64_t end = h.cycle() + 2000;
      while (completions_waiting(h) < 64)
        if (h.cycle() > end) h.fail("a pop from the full queue did not release a take");
    }
  }
  if (completions_waiting(h) || (h.read_reg(kRegRingCount) & 0x7F)) h.fail("records or descriptors left");
}

// A submit into the full ring around the take that an ENABLE write starts
void test_meet_ring_submit(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = lite_lag(h);
  // Behind an ENABLE write the port takes the submit one cycle after the take at the earliest
  for (long offset = 0; offset <= 0; ++offset) {
    fresh(h, 0);
    for (unsigned i = 0; i < 64; ++i) submit_words(h, invalid_descriptor(uint16_t(0x300 + i), false));
    const std::array<uint32_t, 16> extra = invalid_descriptor(0x3FF, false);
    for (unsigned word = 0; word < 16; ++word) h.write_reg(kRegDesc0 + 4 * word, extra[word]);
    WriteTimer timer(h);
    const uint64_t enable_at = h.cycle() + lag + 4;
    timer.plan(kRegControl, kControlEnable, enable_at - lag);
    timer.plan(kRegSubmit, 1, enable_at + 2 + offset - lag);
    timer.finish(400);
    const long got = long(timer.write(1).handshake) - long(timer.write(0).handshake + 2);
    const bool accepted = got >= 0;
    progress(format("case: SUBMIT %ld cycles from the take (%ld planned), expect it %s", got, offset,
                    accepted ? "accepted" : "dropped"));
    const uint64_t limit = h.cycle() + 20000;
    while (completions_waiting(h) < 64)
      if (h.cycle() > limit) h.fail("the jobs of the full ring did not complete");
    h.step(kIdleWait);
    const bool dropped = h.read_reg(kRegEvents) & kEventDropped;
    const unsigned ring = h.read_reg(kRegRingCount) & 0x7F;
    if (dropped == accepted || ring != (accepted ? 1u : 0u))
      h.fail(format("the submit %ld cycles from the take: dropped event %d, %u descriptors left", got, int(dropped), ring));
    for (unsigned i = 0; i < 64; ++i)
      expect_completion(h, pop_completion(h), uint16_t(0x300 + i), lhj_bp::kStatusBadBits, "a ring record");
    if (accepted) expect_completion(h, wait_completion(h, 5000, "the late submit"), 0x3FF, lhj_bp::kStatusBadBits, "the late submit");
  }

  // A full ring behind a running job, refilled after its take, and a submit
  // swept over the take that the job's post starts
  Plan plan = small_plan(h, 300, 300);
  constexpr unsigned kBehind = 63;
  auto trial = [&](std::optional<long> submit_at) {
    const uint64_t base = fresh(h, kEventCompletion);
    const lhj_bp::Outcome expected = lhj_bp::run(plan.job, [&](uint64_t addr) { return h.memory.read(addr); });
    h.hbm.clear_logs();
    submit(h, plan.job);
    for (unsigned i = 0; i < kBehind; ++i) submit_words(h, invalid_descriptor(uint16_t(0x600 + i), false));
    JobChecker checker(h, plan.job, plan.build, plan.probe, expected);
    checker.guards = plan.guards;
    Marks marks;
    marks.watch(h);
    h.write_reg(kRegControl, kControlEnable);
    while (!(h.read_reg(kRegStatus) & kStatusBusy)) {
    }
    submit_words(h, invalid_descriptor(0x700, false));
    const std::array<uint32_t, 16> late = invalid_descriptor(0x701, false);
    for (unsigned word = 0; word < 16; ++word) h.write_reg(kRegDesc0 + 4 * word, late[word]);
    if ((h.read_reg(kRegRingCount) & 0x7F) != 64) h.fail("the ring is not full behind the running job");
    if (submit_at) write_at(h, kRegSubmit, 1, base + uint64_t(*submit_at), lag);

    // Collect every record in order
    const uint64_t limit = h.cycle() + job_budget(plan, expected.count) + 20000;
    const Completion first = wait_completion(h, limit - h.cycle(), "the running job");
    expect_completion(h, first, plan.job.tag, expected.status, "the running job");
    if (first.count != expected.count) h.fail("the running job reads " + describe(first));
    checker.finish(first);
    const bool dropped = h.read_reg(kRegEvents) & kEventDropped;
    unsigned records = 0;
    for (; records < kBehind + 1; ++records)
      expect_completion(h, wait_completion(h, 5000, "a record behind the job"),
                        uint16_t(records < kBehind ? 0x600 + records : 0x700), lhj_bp::kStatusBadBits, "a record");
    if (!submit_at && dropped) h.fail("a submit was dropped with no submit planned");
    if (submit_at && !dropped)
      expect_completion(h, wait_completion(h, 5000, "the timed submit"), 0x701, lhj_bp::kStatusBadBits, "the timed submit");
    h.step(500);
    if (completions_waiting(h) || (h.read_reg(kRegRingCount) & 0x7F)) h.fail("records or descriptors left");
    return std::make_pair(long(marks.irq_rise - base), submit_at && !dropped);
  };
  const long rise = trial(std::nullopt).first;
  const long post = rise - 2;
  progress(format("the running job posts %ld cycles after the reset", post));
  std::optional<long> first_accepted;
  for (long offset = -2; offset <= 4; ++offset) {
    const auto [got_rise, accepted] = trial(post + offset);
    progress(format("case: SUBMIT %ld cycles from the post: %s", offset, accepted ? "accepted" : "dropped"));
    if (got_rise != rise) h.fail("the post moved when the submit was added");
    if (first_accepted && !accepted) h.fail("a submit was dropped after an accepted one");
    if (accepted && !first_accepted) first_accepted = offset;
  }
  if (!first_accepted) h.fail("no submit in the window was accepted");

  // The take that the post starts is one cycle after it (meet_enable_take), so
  // the submit one cycle before the take is the last one dropped
  if (*first_accepted != 1)
    h.fail(format("the first submit accepted is %ld cycles from the post, expected in the take one cycle after it",
                  *first_accepted));
}

// Read STATUS with its AR handshake recorded
uint32_t timed_read(Harness& h, uint32_t addr, uint64_t& handshake) {
  h.lite.ar_valid = true;
  h.lite.ar_addr = uint16_t(addr);
  for (unsigned waited = 0;; ++waited) {
    h.step();
    if (h.sample().lite_ar_ready) break;
    if (waited > 2000) h.fail("register read not accepted");
  }
  handshake = h.cycle() - 1;
  h.lite.ar_valid = false;
  h.lite.r_ready = true;
  for (unsigned waited = 0;; ++waited) {
    h.step();
    if (h.sample().lite_r_valid) break;
    if (waited > 2000) h.fail("no read data");
  }
  h.lite.r_ready = false;
  return h.sample().lite_r_data;
}

// Edges of the sweep after reset. Harness::step() samples the ports with the
// clock low and then raises it, so a handshake recorded in cycle c is taken at
// the rising edge that ends that step. rst_ni is driven high from the first step
// after h.reset() returns, so with release = h.cycle() at that point, the edge
// that ends cycle release is edge 1 and a handshake in cycle c is at edge
// c - release + 1.
constexpr uint64_t kSweepClearEdge = 2052;
constexpr uint64_t kReadyEdge = 3;

uint64_t edge_of(uint64_t cycle, uint64_t release) { return cycle - release + 1; }

void test_sweep_length(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = read_lag(h);

  // Check the numbering on the ready outputs, which rise at edge 3, so that a
  // read presented from the first cycle has its handshake at edge 4
  h.reset(4);
  {
    const uint64_t release = h.cycle();
    WriteTimer timer(h);
    timer.plan_read(kRegStatus, release);
    timer.finish(100);
    const uint64_t edge = edge_of(timer.read(0).handshake, release);
    progress(format("a read presented from the rise of rst_ni has its handshake at edge %llu", (unsigned long long)edge));
    if (edge != kReadyEdge + 1)
      h.fail(format("first read handshake at edge %llu, expected %llu", (unsigned long long)edge,
                    (unsigned long long)(kReadyEdge + 1)));
  }

  // Scan the reads over eight phases to find the boundary the block gives
  std::optional<uint64_t> last_set, first_clear;
  unsigned spacing = 0;
  for (unsigned phase = 0; phase < 8; ++phase) {
    h.reset(4);
    const uint64_t release = h.cycle();
    h.step(phase);
    uint64_t previous = 0;
    while (true) {
      uint64_t handshake = 0;
      const uint32_t status = timed_read(h, kRegStatus, handshake);
      if (previous) spacing = unsigned(handshake - previous);
      previous = handshake;
      const uint64_t edge = edge_of(handshake, release);
      if (status & kStatusSweeping) {
        if (!last_set || edge > *last_set) last_set = edge;
      } else {
        if (!first_clear || edge < *first_clear) first_clear = edge;
        break;
      }
      if (edge > 2 * kSweepLimit) h.fail("the sweep did not end");
    }
  }
  if (!last_set || !first_clear || *first_clear != *last_set + 1 || spacing > 8)
    h.fail(format("reads of STATUS did not find one boundary (last set %llu, first clear %llu, reads %u apart)",
                  (unsigned long long)last_set.value_or(0), (unsigned long long)first_clear.value_or(0), spacing));
  progress(format("the sweep bit reads clear from a handshake at edge %llu and set at edge %llu",
                  (unsigned long long)*first_clear, (unsigned long long)*last_set));
  if (*first_clear != kSweepClearEdge)
    h.fail(format("the scan finds the sweep bit clear from edge %llu, expected %llu",
                  (unsigned long long)*first_clear, (unsigned long long)kSweepClearEdge));

  // Read once on each side of the specification's edge, and two edges out
  for (long offset = -2; offset <= 1; ++offset) {
    h.reset(4);
    const uint64_t release = h.cycle();
    const uint64_t edge = uint64_t(long(kSweepClearEdge) + offset);
    const uint32_t status = read_at(h, kRegStatus, release + edge - 1, lag);
    const bool sweeping = status & kStatusSweeping;
    progress(format("case: STATUS read at edge %llu: sweep bit %d", (unsigned long long)edge, int(sweeping)));
    if (sweeping != (offset < 0))
      h.fail(format("STATUS read at edge %llu shows the sweep bit %s, expected %s from edge %llu",
                    (unsigned long long)edge, sweeping ? "set" : "clear", offset < 0 ? "set" : "clear",
                    (unsigned long long)kSweepClearEdge));
  }
}

// Errors that meet each other, an ABORT or a malformed header in one cycle
void test_meet_errors(Harness& h) {
  fixed_fabric(h);
  apply_rules(h);
  const unsigned lag = lite_lag(h);

  // A dense build side and a chained probe side whose fourth header counts zero
  // tuples, read while the records of the first pages are written
  Plan plan = make_plan(h, 600, 2000, 3, 0, true);
  plan.job.bits = 8;
  plan.probe.chain = true;
  plan.probe.chain_spec.fault = ChainFault::ZeroCount;
  plan.probe.chain_spec.fault_page = 3;
  place(h, plan);
  if (!plan.probe.bad_header) h.fail("the probe chain has no malformed header");

  struct Shot {
    bool read = false, write = false;
    std::optional<long> error_from;
    std::optional<long> abort_at;
    // Hold the write responses for a while before the error, so that one is presented in its cycle
    bool gather = false;
  };
  struct Seen {
    long found = 0;
    long fired = -1;
    uint8_t status = 0;
  };
  // Expected code: the first of the error, the malformed header and the abort,
  // with the error first in its own cycle and the read error first among errors
  auto first_code = [](const Shot& shot, long fired, long found, bool has_abort, long abort) {
    long best = found;
    uint8_t code = lhj_bp::kStatusChainError;
    if (fired >= 0 && (fired < best || (fired == best && shot.read))) best = fired, code = shot.read ? lhj_bp::kStatusReadError : lhj_bp::kStatusWriteError;
    if (has_abort && abort < best) code = lhj_bp::kStatusAborted;
    return code;
  };
  long found = -1;
  auto trial = [&](const Shot& shot) {
    const uint64_t base = fresh(h, kEventCompletion);
    h.write_reg(kRegControl, kControlEnable);
    Seen seen;
    bool header_open = false;
    uint64_t header_beat = 0;
    plan.forced_status = lhj_bp::kStatusChainError;
    plan.rounds_low = plan.rounds_high = 1;
    plan.after_submit = [&](Harness& harness, JobChecker& checker) {
      auto previous = harness.monitor;
      harness.monitor = [&, previous](const tb::PortSample& s, uint64_t cycle) {
        previous(s, cycle);
        if (s.ar_valid && s.ar_ready && s.ar_id == 15 && s.ar_addr == plan.probe.bad_header) header_open = true;
        if (header_open && s.r_valid && s.r_ready && s.r_id == 15 && !header_beat) header_beat = cycle;
        if (shot.gather && cycle + 24 == base + uint64_t(*shot.error_from)) harness.hbm.hold_b = true;
        if (shot.gather && cycle + 1 == base + uint64_t(*shot.error_from)) harness.hbm.hold_b = false;
      };
      if (shot.error_from) {
        tb::TimedError& timed = harness.hbm.timed;
        timed = tb::TimedError{};
        timed.armed = true;
        timed.from_cycle = base + uint64_t(*shot.error_from);
        timed.on_read = shot.read;
        timed.on_write = shot.write;
      }
      if (shot.abort_at) checker.abort_at(write_at(harness, kRegControl, kControlEnable | kControlAbort,
                                                   base + uint64_t(*shot.abort_at), lag));
      // Wait past the check of the header, which an earlier error may keep from being read
      const uint64_t limit = harness.cycle() + 200000;
      while (found < 0 ? !header_beat || harness.cycle() < header_beat + 8 : harness.cycle() < base + found + 8)
        if (harness.cycle() > limit) harness.fail("the malformed header was never read"); else harness.step();
      seen.found = header_beat ? long(header_beat + 4 - base) : LONG_MAX;
      if (harness.hbm.timed.fired) seen.fired = long(harness.hbm.timed.fired_cycle - base);
      plan.forced_status = first_code(shot, seen.fired, seen.found, bool(shot.abort_at), shot.abort_at.value_or(0));
    };
    const RunResult result = run_plan(h, plan);
    h.hbm.timed = tb::TimedError{};
    seen.status = result.completion.status;
    return seen;
  };

  // Find the cycle in which the header is found, then place errors around it
  found = trial({}).found;
  progress(format("malformed header found %ld cycles after the reset", found));
  for (long offset = -1; offset <= 1; ++offset)
    for (bool read : {true, false}) {
      Shot shot;
      shot.read = read;
      shot.write = !read;
      shot.error_from = found + offset;
      shot.gather = !read;
      const Seen seen = trial(shot);
      progress(format("case: %s error from %ld cycles of the header check, sent at %ld: status 0x%02x",
                      read ? "read" : "write", offset, seen.fired - found, seen.status));
      if (seen.found != found) h.fail("the header was found in another cycle than in the run without errors");
      if (seen.fired != found + offset)
        h.fail(format("no %s response in the cycle the header is found", read ? "read" : "write"));
    }

  // A read error and a write error in one cycle, well before the header
  Shot both;
  both.read = both.write = true;
  both.error_from = found - 300;
  const Seen pair = trial(both);
  progress(format("case: read and write error together at %ld: status 0x%02x", pair.fired - found, pair.status));

  // ABORT in the cycle an error response is accepted, and one cycle either side
  for (bool read : {true, false}) {
    Shot error;
    error.read = read;
    error.write = !read;
    error.error_from = found - 200;
    const long fired = trial(error).fired;
    if (fired < 0) h.fail("the error was never sent");
    for (long offset = -1; offset <= 1; ++offset) {
      Shot shot = error;
      shot.abort_at = fired + offset;
      const Seen seen = trial(shot);
      progress(format("case: ABORT %ld cycles from a %s error: status 0x%02x", offset, read ? "read" : "write",
                      seen.status));
      if (seen.fired != fired) h.fail("the error moved when the abort was added");
    }
  }
}

const tb::RegisterTests registration{
    {"meet_abort_post", "ABORT from five cycles before the completion post to two after it", test_meet_abort_post},
    {"meet_abort_take", "ABORT around the take, through fetch and validation", test_meet_abort_take},
    {"meet_enable_take", "ENABLE cleared around a take", test_meet_enable_take},
    {"post_cycles", "STATUS, EVENTS, irq_o and the next take in the cycles around a post", test_post_cycles},
    {"clear_cycles", "EVENTS and irq_o in the cycles after a W1C clear", test_clear_cycles},
    {"meet_events", "an EVENTS clear in the cycle the block sets the bits", test_meet_events},
    {"meet_cpl_pop", "CPL_POP as the queue fills, a full queue and a wrapped ring", test_meet_cpl_pop},
    {"meet_ring_submit", "a submit into the full ring around a take", test_meet_ring_submit},
    {"meet_errors", "errors, a malformed header and ABORT in one cycle", test_meet_errors},
    {"sweep_length", "the length of the sweep after reset", test_sweep_length},
};

}  // namespace

}  // namespace bp
