// Errors, resets and control

#include <algorithm>
#include <functional>
#include <set>
#include <vector>

#include "job_builder.h"
#include "job_runner.h"
#include "lhj_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr unsigned kLiteWait = 200;

uint64_t pass_bursts(const lhj::Job& j) {
  const uint64_t last = j.in_addr + j.in_bytes() - 1;
  return last / 512 - j.in_addr / 512 + 1;
}

bool reads_of(const Harness& h, const lhj::Job& j, uint64_t* first_cycle = nullptr) {
  const uint64_t low = j.in_addr & ~uint64_t(kBeatBytes - 1);
  for (const ReadRecord& r : h.hbm.reads())
    if (r.addr >= low && r.addr < j.in_addr + j.in_bytes()) {
      if (first_cycle) *first_cycle = r.cycle;
      return true;
    }
  return false;
}

// Port traffic seen by the monitor while a test runs
struct Traffic {
  uint64_t read_beats = 0;
  uint64_t last_read = 0;
  uint64_t last_response = 0;
  uint64_t first_ar = 0;
  uint64_t output_aws = 0;
  uint64_t meta_aws = 0;
  uint64_t irq_rise = 0;
  uint64_t late_responses = 0;
  bool error = false;
  uint64_t error_cycle = 0;
  uint64_t beats_at_error = 0;
  bool read_error = false;
  bool write_error = false;
  bool aw_held_at_error = false;
  uint64_t aws_after_error = 0;
};

class Watch {
 public:
  Watch(Harness& h, const lhj::Job& j) : harness_(h), job_(j) {
    h.monitor = [this](const PortSample& s, uint64_t cycle) { observe(s, cycle); };
  }
  ~Watch() { harness_.monitor = nullptr; }

  Traffic traffic;
  std::function<void(const Traffic&, uint64_t)> trigger;

 private:
  void observe(const PortSample& s, uint64_t cycle) {
    Traffic& t = traffic;
    const bool read = s.r_valid && s.r_ready;
    const bool response = s.b_valid && s.b_ready;
    const bool address = s.aw_valid && s.aw_ready;

    // Note the first error response
    const bool read_bad = read && s.r_resp != kRespOkay;
    const bool write_bad = response && s.b_resp != kRespOkay;
    if (!t.error && (read_bad || write_bad)) {
      t.error = true;
      t.error_cycle = cycle;
      t.beats_at_error = t.read_beats;
      t.read_error = read_bad;
      t.write_error = write_bad;
      t.aw_held_at_error = s.aw_valid && !s.aw_ready;
    }

    if (read) {
      ++t.read_beats;
      t.last_read = cycle;
    }
    if (response) t.last_response = cycle;
    if ((read || response) && t.irq_rise) ++t.late_responses;
    if (s.ar_valid && s.ar_ready && !t.first_ar) t.first_ar = cycle;
    if (address) {
      if (s.aw_addr >= job_.out_addr && s.aw_addr < job_.out_addr + job_.in_bytes()) ++t.output_aws;
      if (s.aw_addr >= job_.meta_addr && s.aw_addr < job_.meta_addr + job_.meta_bytes()) ++t.meta_aws;
      if (t.error && cycle > t.error_cycle) ++t.aws_after_error;
    }
    if (s.irq && !t.irq_rise) t.irq_rise = cycle;
    if (trigger) trigger(t, cycle);
  }

  Harness& harness_;
  lhj::Job job_;
};

// Errors

// Run a job that an error response aborts, and check how it ends
Traffic run_abort(Harness& h, lhj::Job j, const std::string& label, uint8_t status, const RunOptions& options,
                  std::function<void(const Traffic&, uint64_t)> trigger = {}) {
  j.irq = true;
  h.write_reg(LHJ_REG_EVENTS, 0x7);
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);
  JobCase c = prepare(h, j, label);
  c.expect_status = status;
  c.expect_count = 0;
  c.error_injected = true;

  Traffic t;
  {
    Watch watch(h, j);
    watch.trigger = trigger;
    h.checker.watch_abort = true;
    run_one(h, c, options);
    h.checker.watch_abort = false;
    t = watch.traffic;
  }
  h.hbm.config.errors.clear();
  h.hbm.timed = TimedError{};

  if (!t.error) throw TestFailure("test setup: no error response was sent");
  if (h.checker.read_error_first != (status == LHJ_STATUS_READ_ERROR))
    throw TestFailure("test setup: the first error response came from the other channel");
  progress(format("[%llu] error response at cycle %llu, last R at %llu, last B at %llu, irq_o rose at %llu",
                  (unsigned long long)h.cycle(), (unsigned long long)t.error_cycle, (unsigned long long)t.last_read,
                  (unsigned long long)t.last_response, (unsigned long long)t.irq_rise));

  // Check that the completion followed every response
  if (!t.irq_rise) h.fail("irq_o never rose for the aborted job");
  if (t.late_responses)
    h.fail(format("%llu R or B handshakes after irq_o rose at cycle %llu", (unsigned long long)t.late_responses,
                  (unsigned long long)t.irq_rise));
  expect_reg(h, LHJ_REG_EVENTS, 0x7, LHJ_EVENT_COMPLETION | LHJ_EVENT_JOB_ERROR, "EVENTS after the aborted job");
  h.write_reg(LHJ_REG_EVENTS, 0x7);
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  return t;
}

// Run a clean job of the same shape with half of the partitions empty
void run_clean_after(Harness& h, const lhj::Job& aborted, const RunOptions& options) {
  lhj::Job next = make_radix_job(h, 4000, aborted.tuple_code, aborted.bits, 0);
  write_keys(h, next, [&](uint32_t) { return unsigned(h.rng.below(1u << aborted.bits)) & ~1u; });
  run_checked(h, next, "clean job after the error", options);
}

const WriteRecord& first_failed_write(const Harness& h) {
  for (const WriteRecord& w : h.hbm.writes())
    if (w.resp != kRespOkay) return w;
  throw TestFailure("test setup: no write burst carries the error");
}

void test_error_count_pass(Harness& h) {
  const RunOptions options = busy_fabric(h);
  for (unsigned i = 0; i < 2; ++i) {
    lhj::Job j = make_radix_job(h, 8000, i, 9, 0);
    fill(h, j);
    const uint64_t bursts = pass_bursts(j);
    ErrorRule rule;
    rule.resp = i ? kRespDecerr : kRespSlverr;
    rule.nth = long(i ? bursts - 1 : bursts / 2);
    h.hbm.config.errors = {rule};
    progress(format("read error on burst %ld of the %llu of the count pass", rule.nth, (unsigned long long)bursts));
    const Traffic t = run_abort(h, j, i ? "read error on the last count burst" : "read error mid count pass",
                                LHJ_STATUS_READ_ERROR, options);
    if (t.beats_at_error >= input_beats(j)) throw TestFailure("test setup: the error missed the count pass");
    if (t.output_aws || t.meta_aws) h.fail("writes issued by a job aborted in the count pass");
    run_clean_after(h, j, options);
  }
}

void test_error_drain_write(Harness& h) {
  fixed_fabric(h);
  lhj::Job j = make_radix_job(h, 30000, LHJ_TUPLE_8, 12, 0);
  fill(h, j);

  // Find the last output writes before the metadata in a clean run
  uint64_t last_read = 0;
  {
    Watch watch(h, j);
    run_checked(h, j, "clean run to find the drain");
    last_read = watch.traffic.last_read;
  }
  const auto& writes = h.hbm.writes();
  std::vector<size_t> drain;
  for (size_t i = 0; i < writes.size(); ++i) {
    if (writes[i].addr >= j.meta_addr && writes[i].addr < j.meta_addr + j.meta_bytes()) break;
    if (writes[i].aw_cycle > last_read) drain.push_back(i);
  }
  progress(format("%zu output writes issued after the last read beat and before the metadata", drain.size()));
  if (drain.size() < 4) throw TestFailure("test setup: the drain has fewer than four output writes");
  const size_t target = drain[drain.size() - 1 - h.rng.below(4)];
  const uint64_t target_addr = writes[target].addr;

  // Repeat the job with an error on that write
  lhj::Job again = j;
  again.tag = new_tag();
  ErrorRule rule;
  rule.write = true;
  rule.nth = long(target);
  h.hbm.config.errors = {rule};
  const Traffic t = run_abort(h, again, "write error in the drain", LHJ_STATUS_WRITE_ERROR, RunOptions{});
  const WriteRecord& failed = first_failed_write(h);
  if (failed.addr != target_addr || failed.aw_cycle <= t.last_read)
    throw TestFailure(format("test setup: the error hit %s at AW cycle %llu, not the drain write %s",
                             hex(failed.addr).c_str(), (unsigned long long)failed.aw_cycle,
                             hex(target_addr).c_str()));
  run_clean_after(h, j, RunOptions{});
}

void test_error_meta_write(Harness& h) {
  const RunOptions options = busy_fabric(h);
  for (unsigned i = 0; i < 2; ++i) {
    lhj::Job j = make_radix_job(h, 10000, i ? LHJ_TUPLE_16 : LHJ_TUPLE_8, i ? 5 : 12, 0);
    fill(h, j);
    ErrorRule rule;
    rule.write = true;
    const uint64_t line = i ? j.meta_addr + j.meta_bytes() - 64 : j.meta_addr;
    rule.range = {line, line + 64};
    h.hbm.config.errors = {rule};
    run_abort(h, j, i ? "write error on the last metadata line" : "write error on the first metadata line",
              LHJ_STATUS_WRITE_ERROR, options);
    const WriteRecord& failed = first_failed_write(h);
    if (failed.addr < j.meta_addr || failed.addr >= j.meta_addr + j.meta_bytes())
      throw TestFailure("test setup: the error hit a write outside the metadata");
    run_clean_after(h, j, options);
  }
}

void test_error_aw_held(Harness& h) {
  for (unsigned i = 0; i < 2; ++i) {
    RunOptions options;
    if (i)
      options = busy_fabric(h);
    else
      h.hbm.config = HbmConfig{};
    lhj::Job j = make_radix_job(h, 20000, LHJ_TUPLE_8, 12, 0);
    fill(h, j);

    // Hold AWREADY low from the chosen output write and fail the next response
    const uint64_t arm_at = 100 + h.rng.below(400);
    const unsigned hold_after = 5 + unsigned(h.rng.below(40));
    bool armed = false;
    auto trigger = [&](const Traffic& t, uint64_t cycle) {
      if (armed || t.output_aws < arm_at) return;
      armed = true;
      h.hbm.timed = TimedError{};
      h.hbm.timed.armed = true;
      h.hbm.timed.from_cycle = cycle + 1;
      h.hbm.timed.on_write = true;
      h.hbm.timed.hold_aw = true;
      h.hbm.timed.hold_after = hold_after;
    };
    const Traffic t = run_abort(h, j, i ? "write error with an AW held, busy fabric" : "write error with an AW held",
                                LHJ_STATUS_WRITE_ERROR, options, trigger);
    if (!t.write_error || !t.aw_held_at_error)
      throw TestFailure("test setup: no AW was held by AWREADY at the error response");
    progress(format("AW held at the error of cycle %llu, AWREADY released %u cycles later",
                    (unsigned long long)t.error_cycle, hold_after));
    if (t.aws_after_error != 1)
      h.fail(format("%llu AW handshakes after the error, expected the held one alone",
                    (unsigned long long)t.aws_after_error));
    run_clean_after(h, j, options);
  }
}

void test_error_same_cycle(Harness& h) {
  h.hbm.config = HbmConfig{};
  for (unsigned i = 0; i < 2; ++i) {
    lhj::Job j = make_radix_job(h, 20000, i ? LHJ_TUPLE_16 : LHJ_TUPLE_8, 10, 0);
    fill(h, j);
    const uint64_t arm_at = 20 + h.rng.below(200);
    bool armed = false;
    auto trigger = [&](const Traffic& t, uint64_t cycle) {
      if (armed || t.output_aws < arm_at) return;
      armed = true;
      h.hbm.timed = TimedError{};
      h.hbm.timed.armed = true;
      h.hbm.timed.from_cycle = cycle + 1;
      h.hbm.timed.on_read = true;
      h.hbm.timed.on_write = true;
      h.hbm.timed.resp = i ? kRespDecerr : kRespSlverr;
    };
    const Traffic t = run_abort(h, j, "read and write error in one cycle", LHJ_STATUS_READ_ERROR, RunOptions{},
                                trigger);
    if (!t.read_error || !t.write_error)
      throw TestFailure("test setup: the read and write errors did not meet in one cycle");
    run_clean_after(h, j, RunOptions{});
  }
}

// Abort mid-scatter, then leave the partitions that were filling empty
void test_abort_then_empty(Harness& h) {
  h.hbm.config = HbmConfig{};
  struct Shape {
    unsigned code;
    unsigned bits;
    unsigned used;
  };
  for (const Shape& shape : {Shape{LHJ_TUPLE_8, 12, 256}, Shape{LHJ_TUPLE_16, 7, 24}}) {
    const unsigned partitions = 1u << shape.bits;
    std::set<unsigned> filling;
    while (filling.size() < shape.used) filling.insert(unsigned(h.rng.below(partitions)));
    const std::vector<unsigned> used(filling.begin(), filling.end());

    lhj::Job j = make_radix_job(h, 30000, shape.code, shape.bits, unsigned(h.rng.below(64 - shape.bits)));
    write_keys(h, j, [&](uint32_t) { return used[h.rng.below(used.size())]; });
    ErrorRule rule;
    rule.write = true;
    rule.nth = long(300 + h.rng.below(900));
    h.hbm.config.errors = {rule};
    const Traffic t = run_abort(h, j, format("abort mid-scatter into %zu partitions", used.size()),
                                LHJ_STATUS_WRITE_ERROR, RunOptions{});
    const uint64_t beats = input_beats(j);
    if (t.beats_at_error <= beats || t.beats_at_error >= 2 * beats)
      throw TestFailure("test setup: the write error did not arrive during the scatter pass");

    // Use the neighbours of the aborted partitions and leave those empty
    std::vector<unsigned> neighbours;
    for (unsigned p : used)
      for (unsigned q : {(p + 1) % partitions, (p + partitions - 1) % partitions})
        if (!filling.count(q)) neighbours.push_back(q);
    if (neighbours.empty()) throw TestFailure("test setup: no empty neighbour partitions");
    lhj::Job next = make_radix_job(h, 6000, shape.code, shape.bits, j.shift);
    write_keys(h, next, [&](uint32_t) { return neighbours[h.rng.below(neighbours.size())]; });
    JobCase c = prepare(h, next, "aborted partitions left empty");
    for (unsigned p : used)
      if (c.expected.counts.at(p)) throw TestFailure("test setup: an aborted partition is not empty");
    run_one(h, c);
  }
}

// Resets

// Present a register write and a read in the same cycle and finish both
uint32_t write_and_read(Harness& h, uint32_t write_addr, uint32_t data, uint32_t read_addr) {
  LiteDrive& lite = h.lite;
  lite.aw_valid = lite.w_valid = lite.ar_valid = true;
  lite.aw_addr = uint16_t(write_addr);
  lite.w_data = data;
  lite.w_strb = 0xF;
  lite.ar_addr = uint16_t(read_addr);
  lite.b_ready = lite.r_ready = true;
  const uint64_t presented = h.cycle();

  uint32_t value = 0;
  for (unsigned waited = 0; lite.aw_valid || lite.w_valid || lite.ar_valid || lite.b_ready || lite.r_ready;
       ++waited) {
    if (waited > kLiteWait) h.fail("register write and read after reset did not complete");
    h.step();
    const PortSample& s = h.sample();
    if (lite.b_ready && s.lite_b_valid && s.lite_b_resp != kRespOkay) h.fail("write response not OKAY");
    if (lite.r_ready && s.lite_r_valid) {
      if (s.lite_r_resp != kRespOkay) h.fail("read response not OKAY");
      value = s.lite_r_data;
    }
    if (s.lite_aw_ready) lite.aw_valid = false;
    if (s.lite_w_ready) lite.w_valid = false;
    if (s.lite_ar_ready) lite.ar_valid = false;
    if (s.lite_b_valid) lite.b_ready = false;
    if (s.lite_r_valid) lite.r_ready = false;
  }
  progress(format("[%llu] write %s and read %s presented at cycle %llu completed", (unsigned long long)h.cycle(),
                  hex(write_addr).c_str(), hex(read_addr).c_str(), (unsigned long long)presented));
  return value;
}

// Reset with the outputs checked quiet from the first cycle, because the reset is asynchronous
void reset_quiet(Harness& h, unsigned cycles) {
  unsigned checked = 0;
  h.monitor = [&](const PortSample& s, uint64_t cycle) {
    if (s.rst_n) return;
    const bool active = s.lite_aw_ready || s.lite_w_ready || s.lite_ar_ready || s.lite_b_valid || s.lite_r_valid ||
                        s.ar_valid || s.aw_valid || s.w_valid || s.r_ready || s.b_ready || s.irq;
    if (active) h.fail(format("a ready, valid or irq_o output is high in reset cycle %u (cycle %llu)", checked,
                              (unsigned long long)cycle));
    ++checked;
  };
  h.reset(cycles);
  h.monitor = nullptr;
  if (checked != cycles) throw TestFailure("test setup: reset cycles not seen by the monitor");
}

void expect_reset_values(Harness& h, uint32_t irq_enable) {
  expect_reg(h, LHJ_REG_ID, ~0u, LHJ_ID_VALUE, "ID after reset");
  expect_reg(h, LHJ_REG_VERSION, ~0u, LHJ_VERSION_VALUE, "VERSION after reset");
  const uint32_t info = h.read_reg(LHJ_REG_BUILD_INFO);
  if ((info & LHJ_BUILD_INFO_PAGED) || LHJ_BUILD_INFO_BITS_MAX(info) != kPartitionBitsMax ||
      LHJ_BUILD_INFO_RING_DEPTH(info) != kRingDepth || LHJ_BUILD_INFO_CPL_DEPTH(info) != kCompletionDepth)
    h.fail(format("BUILD_INFO reads %s after reset", hex(info).c_str()));
  expect_reg(h, LHJ_REG_CONTROL, ~0u, 0, "CONTROL after reset");
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS after reset");
  expect_reg(h, LHJ_REG_EVENTS, 0x7, 0, "EVENTS after reset");
  expect_reg(h, LHJ_REG_IRQ_ENABLE, ~0u, irq_enable, "IRQ_ENABLE after reset");
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT after reset");
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after reset");
  expect_reg(h, LHJ_REG_CPL_HEAD_LO, ~0u, 0, "CPL_HEAD_LO after reset");
  expect_reg(h, LHJ_REG_CPL_HEAD_HI, ~0u, 0, "CPL_HEAD_HI after reset");
  for (unsigned word = 0; word < LHJ_DESC_WORDS; ++word)
    expect_reg(h, LHJ_REG_DESC(word), ~0u, 0, format("DESC%u after reset", word));
  if (h.sample().irq) h.fail("irq_o high after reset");
}

void expect_no_requests(Harness& h, unsigned cycles) {
  const size_t reads = h.hbm.reads().size(), writes = h.hbm.writes().size();
  h.step(cycles);
  if (h.hbm.reads().size() != reads || h.hbm.writes().size() != writes || h.checker.reads_in_flight() ||
      h.checker.writes_in_flight())
    h.fail("memory requests issued after reset with no job submitted");
}

void test_reset_idle(Harness& h) {
  h.hbm.config = HbmConfig{};

  // Leave events, enables, staging words and two completions behind
  lhj::Job done = make_radix_job(h, 500, LHJ_TUPLE_16, 6, 3);
  done.irq = true;
  fill(h, done);
  lhj::Job rejected = make_radix_job(h, 10, LHJ_TUPLE_8, 0, 0);
  std::vector<JobCase> jobs{prepare(h, done, "job left unread"), prepare(h, rejected, "rejected job left unread")};
  h.hbm.clear_logs();
  h.checker.read_windows = {{done.in_addr, done.in_addr + done.in_bytes()}};
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0x7);
  h.submit(done);
  h.submit(rejected);
  h.set_deadline(h.cycle() + 20000, "two jobs before the idle reset");
  while (h.completions_waiting() < 2) h.step(32);
  h.clear_deadline();
  check_jobs(h, jobs);
  for (unsigned word = 0; word < LHJ_DESC_WORDS; ++word) h.write_reg(LHJ_REG_DESC(word), uint32_t(h.rng.next()) | 1);
  h.step(3);
  expect_reg(h, LHJ_REG_EVENTS, 0x7, LHJ_EVENT_COMPLETION | LHJ_EVENT_JOB_ERROR, "EVENTS before the reset");
  if (!h.sample().irq) h.fail("irq_o low before the reset with events enabled");
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS before the idle reset");

  // Reset the idle block and access it in the first cycle after release
  progress(format("[%llu] reset of the idle block", (unsigned long long)h.cycle()));
  reset_quiet(h, 2 + unsigned(h.rng.below(6)));
  const uint32_t id = write_and_read(h, LHJ_REG_IRQ_ENABLE, 0x6, LHJ_REG_ID);
  if (id != LHJ_ID_VALUE) h.fail(format("ID read in the first cycle after reset returned %s", hex(id).c_str()));
  expect_reset_values(h, 0x6);
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);

  // Write and read one staging word in the first cycle after a second reset
  h.write_reg(LHJ_REG_DESC(2), 0x1234'5678);
  reset_quiet(h, 3);
  const uint32_t word = write_and_read(h, LHJ_REG_DESC(2), 0xCAFE'F00D, LHJ_REG_DESC(2));
  if (word != 0 && word != 0xCAFE'F00D)
    h.fail(format("DESC2 read with its write after reset returned %s, expected 0 or 0xcafef00d", hex(word).c_str()));
  expect_reg(h, LHJ_REG_DESC(2), ~0u, 0xCAFE'F00D, "DESC2 written in the first cycle after reset");
  h.write_reg(LHJ_REG_DESC(2), 0);
  expect_reset_values(h, 0);
  expect_no_requests(h, 300);

  lhj::Job next = make_radix_job(h, 3000, LHJ_TUPLE_32, 8, 20);
  fill(h, next);
  run_checked(h, next, "job after the idle reset");
}

enum class Phase { Count, Scatter, Meta };

void reset_in_phase(Harness& h, Phase phase, const RunOptions& options) {
  static const char* const names[] = {"count pass", "scatter pass", "metadata writes"};
  const char* name = names[int(phase)];
  lhj::Job j = make_radix_job(h, 20000, LHJ_TUPLE_8, 10, 0);
  fill(h, j);
  lhj::Job waiting = make_radix_job(h, 100, LHJ_TUPLE_8, 3, 0);
  fill(h, waiting);
  h.hbm.clear_logs();
  h.checker.read_windows = {{j.in_addr, j.in_addr + j.in_bytes()},
                            {waiting.in_addr, waiting.in_addr + waiting.in_bytes()}};

  const uint64_t beats = input_beats(j);
  const uint64_t target = phase == Phase::Count     ? 1 + h.rng.below(beats / 2)
                          : phase == Phase::Scatter ? beats + 1 + h.rng.below(beats / 2)
                                                    : 1 + h.rng.below(16);
  bool reached = false;
  {
    Watch watch(h, j);
    watch.trigger = [&](const Traffic& t, uint64_t) {
      if (phase == Phase::Meta)
        reached = reached || t.meta_aws >= target;
      else
        reached = reached || (t.read_beats >= target && (phase == Phase::Count || t.output_aws > 0));
    };
    h.submit(j);
    h.submit(waiting);
    h.set_deadline(h.cycle() + 400000, format("reaching the %s", name));
    while (!reached) h.step();

    // Reset while a request is presented
    unsigned waited = 0;
    while (!(h.sample().ar_valid || h.sample().aw_valid || h.sample().w_valid)) {
      if (++waited > 1000) throw TestFailure(format("test setup: no request presented in the %s", name));
      h.step();
    }
    h.clear_deadline();
    const Traffic& t = watch.traffic;
    if (phase == Phase::Count && t.read_beats >= beats) throw TestFailure("test setup: the count pass ended");
    if (phase == Phase::Scatter && t.meta_aws) throw TestFailure("test setup: the scatter pass ended");
    progress(format("[%llu] reset in the %s after %llu read beats, %llu output and %llu metadata writes",
                    (unsigned long long)h.cycle(), name, (unsigned long long)t.read_beats,
                    (unsigned long long)t.output_aws, (unsigned long long)t.meta_aws));
  }
  reset_quiet(h, 2 + unsigned(h.rng.below(6)));

  // Access the block in the first cycle after release
  const uint32_t ring = write_and_read(h, LHJ_REG_IRQ_ENABLE, 0x3, LHJ_REG_RING_COUNT) & 0x7F;
  if (ring != 0) h.fail(format("RING_COUNT read in the first cycle after reset returned %u", ring));
  expect_reset_values(h, 0x3);
  h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
  expect_no_requests(h, 300);

  lhj::Job next = make_radix_job(h, 3000, unsigned(h.rng.below(4)), 10, 40);
  fill(h, next);
  run_checked(h, next, format("job after a reset in the %s", name), options);
}

void test_reset_traffic(Harness& h) {
  const RunOptions options = busy_fabric(h);
  for (Phase phase : {Phase::Count, Phase::Scatter, Phase::Meta}) reset_in_phase(h, phase, options);
}

// Control

Completion pop_checked(Harness& h, const JobCase& c, uint64_t* pop_cycle = nullptr) {
  const uint32_t low = h.read_reg(LHJ_REG_CPL_HEAD_LO);
  const uint32_t high = h.read_reg(LHJ_REG_CPL_HEAD_HI);
  if (pop_cycle) *pop_cycle = h.cycle();
  h.write_reg(LHJ_REG_CPL_POP, 1);
  const Completion record{uint16_t(LHJ_CPL_TAG(low)), uint8_t(LHJ_CPL_STATUS(low)), high};
  if (record.tag != c.job.tag || record.status != c.expect_status || record.count != c.expect_count)
    h.fail(format("completion tag %s status 0x%02x count %u, expected '%s' with tag %s status 0x%02x count %u",
                  hex(record.tag).c_str(), record.status, record.count, c.label.c_str(), hex(c.job.tag).c_str(),
                  c.expect_status, c.expect_count));
  return record;
}

void wait_completions(Harness& h, unsigned count, const char* what) {
  h.set_deadline(h.cycle() + 200000, what);
  while (h.completions_waiting() < count) h.step(64);
  h.clear_deadline();
}

void test_cpl_full(Harness& h) {
  h.hbm.config = HbmConfig{};
  h.hbm.clear_logs();
  h.checker.read_windows.clear();
  std::vector<JobCase> jobs;
  const unsigned total = kCompletionDepth + kRingDepth;
  for (unsigned i = 0; i < total; ++i) {
    lhj::Job j = make_radix_job(h, 1 + uint32_t(h.rng.below(40)), unsigned(h.rng.below(4)), 1 + unsigned(h.rng.below(6)),
                           0);
    j.tag = uint16_t(0x200 + i);
    fill(h, j);
    jobs.push_back(prepare(h, j, format("queue job %u", i)));
    h.checker.read_windows.push_back({j.in_addr, j.in_addr + j.in_bytes()});
  }
  lhj::Job dropped = make_radix_job(h, 20, LHJ_TUPLE_8, 4, 0);
  dropped.tag = 0xDEAD;
  fill(h, dropped);

  // Fill the completion queue with two jobs waiting behind it
  for (unsigned i = 0; i < kCompletionDepth + 2; ++i) h.submit(jobs[i].job);
  wait_completions(h, kCompletionDepth, "filling the completion queue");
  h.step(2000);
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, kCompletionDepth, "CPL_COUNT with the queue full");
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 2, "RING_COUNT with the queue full");
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS with the next job waiting for room");
  if (reads_of(h, jobs[kCompletionDepth].job) || reads_of(h, jobs[kCompletionDepth + 1].job))
    h.fail("job 64 read its input while the completion queue was full");
  progress(format("[%llu] completion queue full, jobs 64 and 65 held", (unsigned long long)h.cycle()));

  // Fill the ring and drop one more submit
  for (unsigned i = kCompletionDepth + 2; i < total; ++i) h.submit(jobs[i].job);
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, kRingDepth, "RING_COUNT with the ring full");
  expect_reg(h, LHJ_REG_EVENTS, 0x7, 0, "EVENTS before the dropped submit");
  h.submit(dropped);
  expect_reg(h, LHJ_REG_EVENTS, 0x7, LHJ_EVENT_SUBMIT_OVERFLOW, "EVENTS after the dropped submit");
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, kRingDepth, "RING_COUNT after the dropped submit");
  progress(format("[%llu] ring full, one submit dropped", (unsigned long long)h.cycle()));

  // Pop one record and let job 64 run
  uint64_t popped = 0, started = 0;
  pop_checked(h, jobs[0], &popped);
  wait_completions(h, kCompletionDepth, "job 64 after a pop");
  if (!reads_of(h, jobs[kCompletionDepth].job, &started) || started <= popped)
    h.fail(format("job 64 started at cycle %llu, before the pop of cycle %llu", (unsigned long long)started,
                  (unsigned long long)popped));
  if (reads_of(h, jobs[kCompletionDepth + 1].job)) h.fail("job 65 started before a second pop");
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, kRingDepth - 1, "RING_COUNT after job 64 started");
  progress(format("[%llu] job 64 ran after the pop of cycle %llu", (unsigned long long)h.cycle(),
                  (unsigned long long)popped));

  // Drain in order
  h.set_deadline(h.cycle() + 2000000, "draining the queue");
  for (unsigned next = 1; next < total;) {
    if (h.completions_waiting() == 0) {
      h.step(32);
      continue;
    }
    pop_checked(h, jobs[next++]);
  }
  h.step(1000);
  h.clear_deadline();
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after the drain");
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT after the drain");
  if (reads_of(h, dropped)) h.fail("the dropped descriptor ran");
  progress(format("[%llu] %u completions in order", (unsigned long long)h.cycle(), total));
  check_jobs(h, jobs);
  h.write_reg(LHJ_REG_EVENTS, 0x7);
}

// Check irq_o two cycles after a register write and for a while after
void expect_irq(Harness& h, bool level, const std::string& what) {
  h.step(2);
  for (unsigned i = 0; i < 20; ++i) {
    if (h.sample().irq != level) h.fail(format("irq_o %s %s", level ? "low" : "high", what.c_str()));
    h.step();
  }
}

void overflow_ring(Harness& h) {
  std::vector<JobCase> jobs;
  for (unsigned i = 0; i < kCompletionDepth + kRingDepth; ++i) {
    lhj::Job j = make_radix_job(h, 0, LHJ_TUPLE_8, 2, 0);
    j.tag = uint16_t(0x400 + i);
    jobs.push_back(prepare(h, j, format("zero-length job %u", i)));
    h.submit(j);
    if (i + 1 == kCompletionDepth) wait_completions(h, kCompletionDepth, "filling the completion queue");
  }
  lhj::Job dropped = make_radix_job(h, 0, LHJ_TUPLE_8, 2, 0);
  h.submit(dropped);
  h.step(3);

  // Drain once the event has been checked
  expect_reg(h, LHJ_REG_EVENTS, 0x7, LHJ_EVENT_SUBMIT_OVERFLOW, "EVENTS after the overflow");
  for (const JobCase& c : jobs) {
    wait_completions(h, 1, "draining the zero-length jobs");
    pop_checked(h, c);
  }
}

void test_irq_sources(Harness& h) {
  h.hbm.config = HbmConfig{};
  for (unsigned bit = 0; bit < 3; ++bit) {
    const uint32_t mask = 1u << bit;
    h.write_reg(LHJ_REG_EVENTS, 0x7);
    h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
    expect_irq(h, false, "with no event");

    // Set the event
    if (bit == 0) {
      lhj::Job j = make_radix_job(h, 50, LHJ_TUPLE_8, 3, 0);
      j.irq = true;
      fill(h, j);
      run_checked(h, j, "job asking for an interrupt");
    } else if (bit == 1) {
      lhj::Job j = make_radix_job(h, 50, LHJ_TUPLE_8, 0, 0);
      run_checked(h, j, "rejected job");
    } else {
      overflow_ring(h);
    }
    expect_reg(h, LHJ_REG_EVENTS, 0x7, mask, format("EVENTS after setting bit %u", bit));

    // Mask, enable and clear it
    h.write_reg(LHJ_REG_IRQ_ENABLE, 0x7 & ~mask);
    expect_irq(h, false, format("with EVENTS bit %u set and its enable clear", bit));
    h.write_reg(LHJ_REG_IRQ_ENABLE, mask);
    expect_irq(h, true, format("with EVENTS bit %u set and enabled", bit));
    h.write_reg(LHJ_REG_EVENTS, 0x7 & ~mask);
    expect_reg(h, LHJ_REG_EVENTS, 0x7, mask, format("EVENTS bit %u after clearing the others", bit));
    expect_irq(h, true, format("after clearing the other EVENTS bits than %u", bit));
    h.write_reg(LHJ_REG_EVENTS, mask);
    expect_irq(h, false, format("after clearing EVENTS bit %u", bit));
    expect_reg(h, LHJ_REG_EVENTS, 0x7, 0, format("EVENTS after clearing bit %u", bit));
    h.write_reg(LHJ_REG_IRQ_ENABLE, 0);
    progress(format("[%llu] EVENTS bit %u set, masked, enabled and cleared", (unsigned long long)h.cycle(), bit));
  }
}

void test_status_busy(Harness& h) {
  h.hbm.config = HbmConfig{};
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS when idle");
  lhj::Job j = make_radix_job(h, 20000, LHJ_TUPLE_8, 10, 0);
  fill(h, j);
  std::vector<JobCase> batch{prepare(h, j, "job polled for STATUS")};
  h.hbm.clear_logs();
  h.checker.read_windows = {{j.in_addr, j.in_addr + j.in_bytes()}};

  // Poll STATUS until the completion is posted
  std::vector<std::pair<uint64_t, bool>> polls;
  Traffic t;
  {
    Watch watch(h, j);
    h.submit(j);
    h.set_deadline(h.cycle() + 200000, "the polled job");
    while (h.completions_waiting() == 0) polls.push_back({h.cycle(), (h.read_reg(LHJ_REG_STATUS) & 1) != 0});
    h.clear_deadline();
    t = watch.traffic;
  }
  pop_checked(h, batch[0]);
  check_jobs(h, batch);
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, "STATUS after the completion");

  // Check the polls well inside the job
  unsigned inside = 0;
  for (const auto& [cycle, busy] : polls) {
    if (cycle < t.first_ar + 8 || cycle + 8 > t.last_response) continue;
    ++inside;
    if (!busy) h.fail(format("STATUS busy clear at cycle %llu while the job ran", (unsigned long long)cycle));
  }
  progress(format("%u STATUS polls between the first read at %llu and the last response at %llu", inside,
                  (unsigned long long)t.first_ar, (unsigned long long)t.last_response));
  if (inside < 10) throw TestFailure("test setup: too few STATUS polls during the job");
}

const RegisterTests registration{
    {"error_count_pass", "read errors in the count pass, then a clean job", test_error_count_pass},
    {"error_drain_write", "write error on one of the last output writes, then a clean job", test_error_drain_write},
    {"error_meta_write", "write errors on the first and the last metadata line", test_error_meta_write},
    {"error_aw_held", "write error while an AW is held by AWREADY", test_error_aw_held},
    {"error_same_cycle", "read and write error in one cycle", test_error_same_cycle},
    {"abort_then_empty", "abort mid-scatter, then the filling partitions empty", test_abort_then_empty},
    {"reset_idle", "reset of the idle block and an access in the first cycle after", test_reset_idle},
    {"reset_traffic", "reset in each pass and in the metadata writes", test_reset_traffic},
    {"cpl_full", "full completion queue holds the next job, full ring drops a submit", test_cpl_full},
    {"irq_sources", "each EVENTS bit set, masked, enabled and cleared", test_irq_sources},
    {"status_busy", "STATUS busy while a job runs", test_status_busy},
};

}  // namespace

}  // namespace tb
