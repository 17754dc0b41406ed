// Reset window

#include <algorithm>
#include <vector>

#include "job_builder.h"
#include "job_runner.h"
#include "lhj_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr unsigned kQuiet = ProtocolChecker::kResetTail;
constexpr int kCheckedResetCycles = 4;
constexpr unsigned kLiteWait = 200;

struct Output {
  const char* name;
  bool PortSample::*field;
};

const std::vector<Output> kOutputs = {
    {"s_axil_awready_o", &PortSample::lite_aw_ready}, {"s_axil_wready_o", &PortSample::lite_w_ready},
    {"s_axil_bvalid_o", &PortSample::lite_b_valid},   {"s_axil_arready_o", &PortSample::lite_ar_ready},
    {"s_axil_rvalid_o", &PortSample::lite_r_valid},   {"m_axi_arvalid_o", &PortSample::ar_valid},
    {"m_axi_rready_o", &PortSample::r_ready},         {"m_axi_awvalid_o", &PortSample::aw_valid},
    {"m_axi_wvalid_o", &PortSample::w_valid},         {"m_axi_bready_o", &PortSample::b_ready},
    {"irq_o", &PortSample::irq},
};

// Feed a fresh checker a quiet first cycle, a reset and its release, with one
// output raised at offset cycles from the rise of rst_ni (negative offsets
// fall in the reset) and RREADY and BREADY high once the block is out of
// reset. Returns the checker's message, or an empty string when it accepts
// every cycle.
std::string checker_verdict(bool PortSample::*raised, int offset, bool drop_ready = false) {
  ProtocolChecker checker;
  uint64_t cycle = 0;
  try {
    checker.observe(PortSample{}, cycle++);
    for (int at = -kCheckedResetCycles; at <= offset; ++at) {
      PortSample s{};
      s.rst_n = at >= 0;
      s.r_ready = s.b_ready = at >= int(kQuiet);
      if (at == offset) {
        if (raised) s.*raised = true;
        if (drop_ready) s.r_ready = false;
      }
      checker.observe(s, cycle++);
    }
  } catch (const TestFailure& failure) {
    return failure.what();
  }
  return "";
}

// Show that the checker holds the ports quiet for exactly the specified cycles
void check_the_checker(Harness& h) {
  progress(format("checker: ports quiet in reset and for %u cycles from the rise of rst_ni", kQuiet));
  for (const Output& output : kOutputs) {
    std::vector<int> flagged = {-kCheckedResetCycles, -1};
    for (unsigned at = 0; at < kQuiet; ++at) flagged.push_back(int(at));
    for (int at : flagged) {
      const std::string verdict = checker_verdict(output.field, at);
      if (verdict.empty())
        h.fail(format("checker missed %s high %d cycles from the rise of rst_ni", output.name, at));
    }
    const std::string late = checker_verdict(output.field, int(kQuiet));
    if (!late.empty())
      h.fail(format("checker refused %s high %u cycles from the rise of rst_ni: %s", output.name, kQuiet,
                    late.c_str()));
    progress(format("  %-16s flagged in reset and at %u, accepted at %u", output.name, kQuiet - 1, kQuiet));
  }

  // Check the other edge of the window, where RREADY must be high
  const std::string low = checker_verdict(nullptr, int(kQuiet), true);
  if (low.empty()) h.fail(format("checker accepted RREADY low %u cycles from the rise of rst_ni", kQuiet));
  progress(format("  RREADY low at %u flagged: %s", kQuiet, low.c_str()));
}

// Cycles, counted from the rise of rst_ni, of the first events after a reset
struct Release {
  uint64_t rise = 0;
  long read_ready = -1;
  long write_ready = -1;
  long lite_write = -1;
  long lite_read = -1;
  long first_ar = -1;
  long first_aw = -1;
};

void watch_release(Harness& h, Release& release) {
  release.rise = h.cycle();
  h.monitor = [&release](const PortSample& s, uint64_t cycle) {
    const long at = long(cycle - release.rise);
    if (release.read_ready < 0 && s.r_ready) release.read_ready = at;
    if (release.write_ready < 0 && s.b_ready) release.write_ready = at;
    if (release.lite_write < 0 && s.lite_aw_valid && s.lite_aw_ready) release.lite_write = at;
    if (release.lite_read < 0 && s.lite_ar_valid && s.lite_ar_ready) release.lite_read = at;
    if (release.first_ar < 0 && s.ar_valid) release.first_ar = at;
    if (release.first_aw < 0 && s.aw_valid) release.first_aw = at;
  };
}

// The block must raise RREADY and BREADY in its first cycle out of reset
void check_ready_rise(const Release& release, std::vector<std::string>& findings) {
  if (release.read_ready == long(kQuiet) && release.write_ready == long(kQuiet)) return;
  findings.push_back(format("RREADY and BREADY first high %ld and %ld cycles from the rise of rst_ni at cycle %llu, "
                            "expected %u", release.read_ready, release.write_ready,
                            (unsigned long long)release.rise, kQuiet));
  progress("  finding: " + findings.back());
}

// Present a write and a read of one staging word together, delay cycles after the rise, and finish both
void access_after_reset(Harness& h, unsigned delay, std::vector<std::string>& findings) {
  const unsigned word = delay % 16;
  const uint32_t value = uint32_t(h.rng.next()) | 1;
  h.reset(2 + unsigned(h.rng.below(6)));
  Release release;
  watch_release(h, release);
  h.step(delay);

  LiteDrive& lite = h.lite;
  lite.aw_valid = lite.w_valid = lite.ar_valid = true;
  lite.aw_addr = lite.ar_addr = uint16_t(LHJ_REG_DESC(word));
  lite.w_data = value;
  lite.w_strb = 0xF;
  lite.b_ready = lite.r_ready = true;
  uint32_t read = 0;
  for (unsigned waited = 0; lite.aw_valid || lite.w_valid || lite.ar_valid || lite.b_ready || lite.r_ready;
       ++waited) {
    if (waited > kLiteWait) h.fail(format("write and read presented %u cycles after the rise did not complete", delay));
    h.step();
    const PortSample& s = h.sample();
    if (s.lite_aw_ready) lite.aw_valid = false;
    if (s.lite_w_ready) lite.w_valid = false;
    if (s.lite_ar_ready) lite.ar_valid = false;
    if (lite.b_ready && s.lite_b_valid) {
      if (s.lite_b_resp != kRespOkay) h.fail("write response not OKAY");
      lite.b_ready = false;
    }
    if (lite.r_ready && s.lite_r_valid) {
      if (s.lite_r_resp != kRespOkay) h.fail("read response not OKAY");
      read = s.lite_r_data;
      lite.r_ready = false;
    }
  }
  h.monitor = nullptr;

  // Check both outcomes that the free order allows, then the stored word
  if (read != 0 && read != value)
    h.fail(format("DESC%u read with its write returned %s, expected 0 or %s", word, hex(read).c_str(),
                  hex(value).c_str()));
  expect_reg(h, LHJ_REG_DESC(word), ~0u, value, format("DESC%u written after reset", word));
  progress(format("[%llu] write and read presented %u cycles after the rise: handshakes at %ld and %ld, RREADY and "
                  "BREADY high from %ld and %ld",
                  (unsigned long long)h.cycle(), delay, release.lite_write, release.lite_read, release.read_ready,
                  release.write_ready));
  check_ready_rise(release, findings);

  // Check that the first transfer is accepted as soon as the ready outputs rise
  const long first = std::min(release.lite_write, release.lite_read);
  const long expected = long(std::max(delay, kQuiet));
  if (first != expected)
    h.fail(format("first AXI4-Lite handshake %ld cycles after the rise for a transfer presented at %u, expected %ld",
                  first, delay, expected));
}

void test_reset_window(Harness& h) {
  check_the_checker(h);

  // Access the registers in the cycles around the end of the reset
  const bool paged = h.read_reg(LHJ_REG_BUILD_INFO) & LHJ_BUILD_INFO_PAGED;
  std::vector<std::string> findings;
  for (unsigned delay = 0; delay <= kQuiet + 1; ++delay) access_after_reset(h, delay, findings);

  // Submit a job from the first cycle after a reset and check it
  h.reset(2 + unsigned(h.rng.below(6)));
  Release release;
  watch_release(h, release);
  if (paged) {
    // Run a zero-length job, which takes no page and writes its directory only
    lhj::Job j = make_radix_job(h, 0, LHJ_TUPLE_8, 1 + unsigned(h.rng.below(12)), 0);
    h.hbm.clear_logs();
    h.submit(j);
    h.set_deadline(h.cycle() + 20000, "zero-length job after reset");
    while (h.completions_waiting() == 0) h.step(16);
    h.clear_deadline();
    const Completion record = h.pop_completion();
    if (record.tag != j.tag || record.status != 0 || record.count != 0)
      h.fail(format("zero-length job completed with tag %u status 0x%02x count %u", record.tag, record.status,
                    record.count));
    const uint64_t directory = 16ull << j.bits;
    uint64_t bytes = 0;
    for (const ByteWrite& w : h.hbm.byte_writes()) {
      if (w.addr < j.meta_addr || w.addr >= j.meta_addr + directory)
        h.fail(format("zero-length job wrote byte %s outside its directory", hex(w.addr).c_str()));
      if (w.value) h.fail(format("zero-length job wrote 0x%02x at %s", w.value, hex(w.addr).c_str()));
      ++bytes;
    }
    if (bytes != directory || !h.hbm.reads().empty())
      h.fail(format("zero-length job wrote %llu directory bytes of %llu and made %zu reads",
                    (unsigned long long)bytes, (unsigned long long)directory, h.hbm.reads().size()));
  } else {
    lhj::Job j = make_radix_job(h, 2000, LHJ_TUPLE_16, 8, 4);
    fill(h, j);
    run_checked(h, j, "job submitted at the end of a reset");
  }
  h.monitor = nullptr;
  progress(format("first AR at %ld and first AW at %ld cycles from the rise", release.first_ar, release.first_aw));
  if (release.first_aw < 0 || (!paged && release.first_ar < 0)) h.fail("job after reset made no request");
  check_ready_rise(release, findings);

  if (!findings.empty())
    h.fail(format("%s, in %zu of %u resets", findings.front().c_str(), findings.size(), kQuiet + 3));
}

const RegisterTests registration{
    {"reset_window", "ports quiet for exactly the reset window, and accesses in the cycles around its end",
     test_reset_window},
};

}  // namespace

}  // namespace tb
