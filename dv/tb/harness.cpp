// Top-level harness

#include "harness.h"

#include <algorithm>
#include <cstdlib>

#include "lhj_regs.h"
#include "verilated.h"

namespace tb {

constexpr unsigned kLiteTimeout = 2000;

Harness::Harness(int argc, char** argv, const std::string& test_name, uint64_t test_seed)
    : test(test_name), seed(test_seed), rng(test_seed), hbm(memory, test_seed), context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  for (int i = 1; i < argc; ++i)
    if (argv[i][0] == '+') plusargs_.push_back(argv[i]);
  top_ = make_dut(context_.get());
  top_->set_clock(false);
  top_->apply(HbmDrive{}, lite);

  // Drive a falling reset edge at time zero so that asynchronous resets act
  // before the first clock edge, as they would at power-on.
  top_->set_reset_n(true);
  top_->eval();
  top_->set_reset_n(false);
  top_->eval();
}

Harness::~Harness() { top_->final(); }

void Harness::fail(const std::string& what) const {
  throw TestFailure(format("%s at cycle %llu", what.c_str(), (unsigned long long)cycle_));
}

uint64_t Harness::plusarg(const std::string& name, uint64_t fallback) const {
  const std::string prefix = "+" + name + "+";
  for (const std::string& arg : plusargs_)
    if (arg.compare(0, prefix.size(), prefix) == 0) return std::strtoull(arg.c_str() + prefix.size(), nullptr, 0);
  return fallback;
}

void Harness::set_deadline(uint64_t cycle, const std::string& what) {
  deadline_ = cycle;
  deadline_what_ = what;
}

void Harness::step(unsigned cycles) {
  for (unsigned i = 0; i < cycles; ++i) {
    // Settle inputs and sample before the edge
    top_->set_reset_n(rst_n_);
    top_->apply(hbm.drive(cycle_), lite);
    top_->set_clock(false);
    top_->eval();
    top_->sample(sample_);
    sample_.rst_n = rst_n_;
    checker.observe(sample_, cycle_);
    if (rst_n_) hbm.observe(sample_, cycle_);
    if (monitor) monitor(sample_, cycle_);

    // Rising edge, with simulation time equal to the cycle count
    top_->set_clock(true);
    top_->eval();
    context_->timeInc(1);
    ++cycle_;

    if (deadline_ && cycle_ > deadline_)
      fail(format("watchdog: %s did not finish by cycle %llu", deadline_what_.c_str(),
                  (unsigned long long)deadline_));
  }
}

void Harness::reset(unsigned cycles) {
  lite = LiteDrive{};
  enabled_ = false;
  rst_n_ = false;
  hbm.reset();
  step(cycles);
  hbm.reset();
  rst_n_ = true;
}

void Harness::write_reg(uint32_t addr, uint32_t data, uint8_t strb, bool immediate) {
  // Enable the engine once, unless the test steers CONTROL itself
  if (addr == LHJ_REG_CONTROL) {
    enabled_ = true;
  } else if (addr == LHJ_REG_SUBMIT && auto_enable && !enabled_) {
    write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE, 0xF, immediate);
  }

  // Present AW and W together, or one ahead of the other
  unsigned aw_delay = 0, w_delay = 0;
  if (lite_random && !immediate) {
    const unsigned order = unsigned(rng.below(3));
    if (order == 1) w_delay = 1 + unsigned(rng.below(3));
    if (order == 2) aw_delay = 1 + unsigned(rng.below(3));
  }
  bool aw_done = false, w_done = false;
  unsigned waited = 0;
  while (!aw_done || !w_done) {
    lite.aw_valid = !aw_done && aw_delay == 0;
    lite.aw_addr = uint16_t(addr);
    lite.w_valid = !w_done && w_delay == 0;
    lite.w_data = data;
    lite.w_strb = strb;
    step();
    if (lite.aw_valid && sample_.lite_aw_ready) aw_done = true;
    if (lite.w_valid && sample_.lite_w_ready) w_done = true;
    if (aw_delay) --aw_delay;
    if (w_delay) --w_delay;
    if (++waited > kLiteTimeout) fail(format("register write %s not accepted", hex(addr).c_str()));
  }
  lite.aw_valid = false;
  lite.w_valid = false;

  // Take the response
  waited = 0;
  while (true) {
    lite.b_ready = !lite_random || rng.below(4) != 0;
    step();
    if (lite.b_ready && sample_.lite_b_valid) break;
    if (++waited > kLiteTimeout) fail(format("no write response for register %s", hex(addr).c_str()));
  }
  lite.b_ready = false;
  if (sample_.lite_b_resp != kRespOkay)
    fail(format("register write %s response %u", hex(addr).c_str(), sample_.lite_b_resp));
}

uint32_t Harness::read_reg(uint32_t addr) {
  unsigned waited = 0;
  lite.ar_valid = true;
  lite.ar_addr = uint16_t(addr);
  while (true) {
    step();
    if (sample_.lite_ar_ready) break;
    if (++waited > kLiteTimeout) fail(format("register read %s not accepted", hex(addr).c_str()));
  }
  lite.ar_valid = false;

  waited = 0;
  while (true) {
    lite.r_ready = !lite_random || rng.below(4) != 0;
    step();
    if (lite.r_ready && sample_.lite_r_valid) break;
    if (++waited > kLiteTimeout) fail(format("no read data for register %s", hex(addr).c_str()));
  }
  lite.r_ready = false;
  if (sample_.lite_r_resp != kRespOkay)
    fail(format("register read %s response %u", hex(addr).c_str(), sample_.lite_r_resp));
  return sample_.lite_r_data;
}

void Harness::submit(const lhj::Job& job) { submit(job.descriptor()); }

void Harness::submit(const std::array<uint32_t, 16>& words) {
  for (unsigned word = 0; word < LHJ_DESC_WORDS; ++word) write_reg(LHJ_REG_DESC(word), words[word]);
  write_reg(LHJ_REG_SUBMIT, 1);
}

unsigned Harness::completions_waiting() { return read_reg(LHJ_REG_CPL_COUNT) & 0x7F; }

Completion Harness::pop_completion() {
  const uint32_t low = read_reg(LHJ_REG_CPL_HEAD_LO);
  const uint32_t high = read_reg(LHJ_REG_CPL_HEAD_HI);
  write_reg(LHJ_REG_CPL_POP, 1);
  return {uint16_t(LHJ_CPL_TAG(low)), uint8_t(LHJ_CPL_STATUS(low)), high};
}

void expect_reg(Harness& h, uint32_t addr, uint32_t mask, uint32_t want, const std::string& name) {
  const uint32_t value = h.read_reg(addr) & mask;
  if (value != want) h.fail(format("%s reads %s, expected %s", name.c_str(), hex(value).c_str(), hex(want).c_str()));
}

uint64_t timed_write(Harness& h, uint32_t addr, uint32_t data) {
  h.lite.aw_valid = true;
  h.lite.aw_addr = uint16_t(addr);
  h.lite.w_valid = true;
  h.lite.w_data = data;
  h.lite.w_strb = 0xF;
  uint64_t handshake = 0;
  for (unsigned waited = 0; h.lite.aw_valid || h.lite.w_valid; ++waited) {
    h.step();
    const PortSample& s = h.sample();
    if (s.lite_aw_valid && s.lite_aw_ready) h.lite.aw_valid = false, handshake = h.cycle() - 1;
    if (s.lite_w_valid && s.lite_w_ready) h.lite.w_valid = false, handshake = h.cycle() - 1;
    if (waited > 2000) h.fail(format("register write %s not accepted", hex(addr).c_str()));
  }
  h.lite.b_ready = true;
  for (unsigned waited = 0;; ++waited) {
    h.step();
    if (h.sample().lite_b_valid) break;
    if (waited > 2000) h.fail(format("no write response for register %s", hex(addr).c_str()));
  }
  h.lite.b_ready = false;
  return handshake;
}

unsigned write_lag(Harness& h) {
  // Wait out the reset synchronizer, which delays the first write after the release
  h.step(16);
  LiteDrive& lite = h.lite;
  lite.aw_valid = lite.w_valid = lite.b_ready = true;
  lite.aw_addr = uint16_t(LHJ_REG_DESC(15));
  lite.w_data = 0;
  lite.w_strb = 0xF;
  const uint64_t presented = h.cycle();
  uint64_t handshake = 0;
  for (unsigned waited = 0; lite.aw_valid || lite.w_valid || lite.b_ready; ++waited) {
    if (waited > 100) h.fail("register write not completed");
    h.step();
    const PortSample& s = h.sample();
    const uint64_t cycle = h.cycle() - 1;
    if (lite.aw_valid && s.lite_aw_ready) lite.aw_valid = false, handshake = std::max(handshake, cycle);
    if (lite.w_valid && s.lite_w_ready) lite.w_valid = false, handshake = std::max(handshake, cycle);
    if (lite.b_ready && s.lite_b_valid) lite.b_ready = false;
  }
  const unsigned lag = unsigned(handshake - presented);
  progress(format("register write handshake %u cycles after it is presented", lag));
  return lag;
}

}  // namespace tb
