// Register writes on chosen cycles

#include "bp_timing.h"

namespace bp {

using tb::format;
using tb::hex;

size_t WriteTimer::plan(uint32_t addr, uint32_t data, uint64_t present) {
  TimedWrite write;
  write.addr = addr;
  write.data = data;
  write.present = present;
  writes_.push_back(write);
  return writes_.size() - 1;
}

size_t WriteTimer::plan_read(uint32_t addr, uint64_t present) {
  TimedRead read;
  read.addr = addr;
  read.present = present;
  reads_.push_back(read);
  return reads_.size() - 1;
}

void WriteTimer::step() {
  tb::LiteDrive& lite = h_.lite;
  TimedWrite* write = current_ < writes_.size() ? &writes_[current_] : nullptr;
  TimedRead* read = current_read_ < reads_.size() ? &reads_[current_read_] : nullptr;

  // Present the current read from its planned cycle
  lite.ar_valid = read && h_.cycle() >= read->present && !read->ar_done;
  if (read) lite.ar_addr = uint16_t(read->addr);
  lite.r_ready = true;

  // Present the current write from its planned cycle
  const bool presenting = write && h_.cycle() >= write->present;
  lite.aw_valid = presenting && !write->aw_done;
  lite.w_valid = presenting && !write->w_done;
  if (write) {
    lite.aw_addr = uint16_t(write->addr);
    lite.w_data = write->data;
    lite.w_strb = 0xF;
  }
  lite.b_ready = true;
  h_.step();
  const tb::PortSample& s = h_.sample();
  const uint64_t cycle = h_.cycle() - 1;

  // Record the handshakes, the later of AW and W counting
  if (write) {
    if (lite.aw_valid && s.lite_aw_ready) write->aw_done = true, write->handshake = cycle;
    if (lite.w_valid && s.lite_w_ready) write->w_done = true, write->handshake = cycle;
  }
  if (s.lite_b_valid) {
    for (TimedWrite& earlier : writes_) {
      if (earlier.b_done || !earlier.aw_done || !earlier.w_done) continue;
      if (s.lite_b_resp != tb::kRespOkay)
        h_.fail(format("register write %s response %u", hex(earlier.addr).c_str(), s.lite_b_resp));
      earlier.b_done = true;
      break;
    }
  }
  if (write && write->aw_done && write->w_done) ++current_;
  lite.aw_valid = lite.w_valid = false;

  // Record the AR handshake and the data of the reads in order
  if (read && lite.ar_valid && s.lite_ar_ready) read->ar_done = true, read->handshake = cycle;
  if (s.lite_r_valid) {
    for (TimedRead& earlier : reads_) {
      if (earlier.r_done || !earlier.ar_done) continue;
      if (s.lite_r_resp != tb::kRespOkay)
        h_.fail(format("register read %s response %u", hex(earlier.addr).c_str(), s.lite_r_resp));
      earlier.data = s.lite_r_data;
      earlier.r_done = true;
      break;
    }
  }
  if (read && read->ar_done) ++current_read_;
  lite.ar_valid = false;
  if (each_cycle) each_cycle(s, cycle);
}

void WriteTimer::step_until(uint64_t cycle) {
  while (h_.cycle() < cycle) step();
}

void WriteTimer::finish(unsigned limit) {
  const uint64_t end = h_.cycle() + limit;
  auto open = [&] {
    for (const TimedWrite& write : writes_)
      if (!write.b_done) return true;
    for (const TimedRead& read : reads_)
      if (!read.r_done) return true;
    return false;
  };
  while (open()) {
    if (h_.cycle() > end) h_.fail("planned register writes or reads did not complete");
    step();
  }
  h_.lite.b_ready = false;
  h_.lite.r_ready = false;
}

uint64_t write_at(tb::Harness& h, uint32_t addr, uint32_t data, uint64_t at, unsigned lag) {
  if (h.cycle() + lag > at) h.fail(format("write %s planned for cycle %llu, too late", hex(addr).c_str(),
                                          (unsigned long long)at));
  WriteTimer timer(h);
  timer.plan(addr, data, at - lag);
  timer.finish(at - h.cycle() + 200);
  const uint64_t handshake = timer.write(0).handshake;
  if (handshake != at)
    h.fail(format("write %s planned for cycle %llu had its handshake in cycle %llu", hex(addr).c_str(),
                  (unsigned long long)at, (unsigned long long)handshake));
  return handshake;
}

uint32_t read_at(tb::Harness& h, uint32_t addr, uint64_t at, unsigned lag) {
  if (h.cycle() + lag > at) h.fail(format("read %s planned for cycle %llu, too late", hex(addr).c_str(),
                                          (unsigned long long)at));
  WriteTimer timer(h);
  timer.plan_read(addr, at - lag);
  timer.finish(unsigned(at - h.cycle() + 200));
  const TimedRead& read = timer.read(0);
  if (read.handshake != at)
    h.fail(format("read %s planned for cycle %llu had its handshake in cycle %llu", hex(addr).c_str(),
                  (unsigned long long)at, (unsigned long long)read.handshake));
  return read.data;
}

unsigned lite_lag(tb::Harness& h) { return tb::write_lag(h); }

unsigned read_lag(tb::Harness& h) {
  // Wait out the reset synchronizer, then present one read on the idle port
  h.step(16);
  WriteTimer timer(h);
  const uint64_t presented = h.cycle();
  timer.plan_read(kRegId, presented);
  timer.finish();
  if (timer.read(0).data != kIdValue) h.fail("ID read wrong while measuring the read lag");
  const unsigned lag = unsigned(timer.read(0).handshake - presented);
  tb::progress(format("register read handshake %u cycles after it is presented", lag));
  return lag;
}

uint64_t restart(tb::Harness& h) {
  h.auto_enable = false;
  h.reset(4);
  const uint64_t first = h.cycle();
  apply_rules(h);
  const uint64_t limit = h.cycle() + kSweepLimit;
  while (h.read_reg(kRegStatus) & kStatusSweeping)
    if (h.cycle() > limit) h.fail("head table sweep after reset did not end");
  return first;
}

void PhaseWatch::observe(const tb::PortSample& s, uint64_t cycle) {
  if (!s.rst_n) return;
  const bool active = (s.ar_valid && s.ar_ready) || (s.aw_valid && s.aw_ready) || (s.w_valid && s.w_ready) ||
                      (s.r_valid && s.r_ready) || (s.b_valid && s.b_ready);
  if (active) last_activity = cycle;
  if (s.aw_valid && s.aw_ready) {
    ++aws;
    const lhj_bp::Job& job = plan_.job;
    for (unsigned r = 0; r < 2; ++r)
      if (s.aw_addr >= job.region_addr(r) && s.aw_addr - job.region_addr(r) < job.region_bytes())
        deferred_open |= 1u << s.aw_id;
  }
  if (s.b_valid && s.b_ready) deferred_open &= ~(1u << s.b_id);
  if (!(s.ar_valid && s.ar_ready)) return;
  if (!saw_ar) saw_ar = true, first_ar = cycle;

  // Tell the build source from the probe source and the deferred regions
  const lhj_bp::Job& job = plan_.job;
  bool build = false;
  if (plan_.build.chain) {
    for (const Page& page : plan_.build.pages)
      if (s.ar_addr >= page.addr && s.ar_addr < page.addr + (4096ull << page.size_code)) build = true;
  } else {
    const uint64_t begin = job.build_addr & ~31ull;
    build = s.ar_addr >= begin && s.ar_addr < job.build_addr + uint64_t(job.build_count) * job.build_bytes();
  }
  const Phase next = build ? Phase::Build : Phase::Probe;
  if (next != phase) {
    if (build) ++round;
    phase = next;
    phase_start = cycle;
    reads_in_phase = 0;
    beats_in_phase = 0;
  }
  ++reads_in_phase;
  beats_in_phase += uint64_t(s.ar_len) + 1;
}

static uint64_t beats_of(uint64_t addr, uint64_t bytes) {
  if (!bytes) return 0;
  return ((addr + bytes + 31) / 32) - addr / 32;
}

uint64_t PhaseWatch::probe_beats(unsigned round_number, const lhj_bp::Outcome& expected) const {
  const lhj_bp::Job& job = plan_.job;
  if (round_number == 0) return beats_of(job.probe_addr, uint64_t(job.probe_count) * job.probe_bytes());
  const uint64_t tuples = expected.deferred.at(round_number - 1).size();
  return beats_of(job.region_addr((round_number - 1) % 2), tuples * job.probe_bytes());
}

void PhaseWatch::count_writes(const tb::Harness& h) {
  const lhj_bp::Job& job = plan_.job;
  const std::vector<tb::ByteWrite>& bytes = h.hbm.byte_writes();
  for (; counted_ < bytes.size(); ++counted_) {
    const uint64_t addr = bytes[counted_].addr;
    if (addr >= job.out_addr && addr - job.out_addr < job.out_capacity) ++output_written;
    for (unsigned r = 0; r < 2; ++r)
      if (addr >= job.region_addr(r) && addr - job.region_addr(r) < job.region_bytes()) ++region_written[r];
  }
}

}  // namespace bp
