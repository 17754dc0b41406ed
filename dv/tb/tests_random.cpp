// Constrained-random regression

#include <algorithm>
#include <deque>
#include <unordered_map>

#include "job_runner.h"
#include "lhj_regs.h"
#include "paged_ring.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kInputBase = 0x0100'0000'0000ull;
constexpr uint64_t kOutputBase = 0x2100'0000'0000ull;
constexpr uint64_t kMetaBase = 0x3100'0000'0000ull;
constexpr uint64_t kSlotStride = 0x0100'0000ull;
constexpr unsigned kSlots = 0x8000;
constexpr uint64_t kPageRegions[2] = {0x5100'0000'0000ull, 0x6200'0000'0000ull};
constexpr uint64_t kAddressLimit = 1ull << 48;
constexpr unsigned kDefaultJobs = 50;
constexpr unsigned kPostCycles = 16;

// The post sets EVENTS bit 0 for the next cycle, and irq_o follows EVENTS a
// cycle later, so irq_o rises exactly two cycles after the post.
constexpr unsigned kIrqLag = 2;

// ABORT meeting the post leaves the job its own status when its handshake
// falls in the cycle of the post or in one of the two cycles before it
constexpr unsigned kPostWindow = 2;

enum class Keys { Uniform, Zipf, Hot, Single };
enum class Fault { None, ReadError, WriteError, BothErrors, Reset };

// ABORT written while no job runs
enum class IdleAbort { None, BeforeSubmit, Held, BeforePop };

const char* keys_text(Keys keys) {
  switch (keys) {
    case Keys::Uniform: return "uniform";
    case Keys::Zipf: return "zipf";
    case Keys::Hot: return "hot";
    case Keys::Single: return "one key";
  }
  return "";
}

const char* fault_text(Fault fault) {
  switch (fault) {
    case Fault::None: return "none";
    case Fault::ReadError: return "read error";
    case Fault::WriteError: return "write error";
    case Fault::BothErrors: return "read and write error";
    case Fault::Reset: return "reset";
  }
  return "";
}

struct Draw {
  lhj::Job job;
  Keys keys = Keys::Uniform;
  bool noise = false;
  HbmConfig fabric;
  Fault fault = Fault::None;
  uint64_t fault_delay = 0;
  uint8_t error_resp = kRespSlverr;
  bool abort = false;
  uint64_t abort_delay = 0;
  IdleAbort idle_abort = IdleAbort::None;
  unsigned page_level = lhj::kPageRingDepth;
  unsigned extra_pages = 0;
};

// Per-job record of the ports, kept by the monitor
struct Watch {
  uint64_t first_read_error = 0;
  uint64_t first_write_error = 0;
  uint64_t last_response = 0;
  uint64_t irq_rise = 0;
  uint64_t late_response = 0;
  uint64_t requests = 0;
};

struct State {
  bool paged = false;
  bool abort_enabled = true;
  unsigned slot = 0;
  uint16_t tag = 1;
  uint64_t page_cursor[2] = {kPageRegions[0], kPageRegions[1]};
  RingMirror ring;
  Watch watch;
};

State state;

void watch_ports(Harness& h) {
  h.monitor = [](const PortSample& s, uint64_t cycle) {
    Watch& w = state.watch;
    const bool r = s.r_valid && s.r_ready;
    const bool b = s.b_valid && s.b_ready;
    if (r && s.r_resp != kRespOkay && !w.first_read_error) w.first_read_error = cycle;
    if (b && s.b_resp != kRespOkay && !w.first_write_error) w.first_write_error = cycle;
    if (r || b) w.last_response = cycle;
    if ((r || b) && w.irq_rise && !w.late_response) w.late_response = cycle;
    if (s.irq && !w.irq_rise) w.irq_rise = cycle;
    if ((s.ar_valid && s.ar_ready) || (s.aw_valid && s.aw_ready)) ++w.requests;
  };
}

// Drawing

lhj::RingPage new_page(Harness& h, unsigned code) {
  uint64_t& cursor = state.page_cursor[h.rng.below(2)];
  const uint64_t addr = cursor + 4096 * h.rng.below(4);
  cursor = addr + (4096ull << code);
  return {addr, code};
}

uint32_t draw_length(Harness& h) {
  const unsigned roll = unsigned(h.rng.below(100));
  if (roll < 3) return 0;
  if (roll < 40) return 1 + uint32_t(h.rng.below(32));
  if (roll < 70) return 33 + uint32_t(h.rng.below(1000));
  if (roll < 93) return 1000 + uint32_t(h.rng.below(5000));
  return 6000 + uint32_t(h.rng.below(24000));
}

// Break one field so that validation rejects the job
void break_field(Harness& h, lhj::Job& j) {
  switch (h.rng.below(6)) {
    case 0: j.bits = h.rng.below(2) ? 0 : 13 + unsigned(h.rng.below(3)); break;
    case 1: j.tuple_code = 4 + unsigned(h.rng.below(4)); break;
    case 2:
      if (state.paged)
        j.page_code = 5 + unsigned(h.rng.below(3));
      else
        j.out_addr += 1 + h.rng.below(63);
      break;
    case 3: j.meta_addr += 1 + h.rng.below(63); break;
    case 4:
      j.hash_mode = true;
      j.hash_const &= ~1ull;
      break;
    default:
      if (j.in_bytes() > 1) {
        j.in_addr = kAddressLimit - j.in_bytes() + 1 + h.rng.below(std::min<uint64_t>(j.in_bytes() - 1, 63));
      } else {
        j.bits = std::max(j.bits, 3u);
        j.meta_addr = kAddressLimit - 64;
      }
      break;
  }
}

HbmConfig draw_fabric(Harness& h) {
  HbmConfig f;
  if (h.rng.below(6) == 0) {
    f.fixed_latency = true;
    f.fixed_cycles = 40 + unsigned(h.rng.below(161));
  } else {
    f.min_latency = 40 + unsigned(h.rng.below(161));
    f.max_latency = f.min_latency + unsigned(h.rng.below(201 - f.min_latency));
  }
  static const unsigned masks[] = {0,          kChannelAr, kChannelAw,     kChannelW,   kChannelR,
                                   kChannelB,  kChannelsWrite, kChannelsWrite | kChannelB,
                                   kChannelAr | kChannelR, kChannelsAll, kChannelsAll};
  f.channels = masks[h.rng.below(sizeof masks / sizeof masks[0])];
  f.backpressure = f.channels != 0;
  f.gaps = f.channels != 0;
  f.ready_probability = 0.3 + 0.6 * h.rng.unit();
  f.gap_probability = 0.1 + 0.4 * h.rng.unit();
  f.interleave_reads = h.rng.below(2) != 0;
  f.oldest_read_last = h.rng.below(10) == 0;
  return f;
}

std::string fabric_text(const HbmConfig& f) {
  std::string text = f.fixed_latency ? format("latency %u", f.fixed_cycles)
                                     : format("latency %u to %u", f.min_latency, f.max_latency);
  if (f.oldest_read_last) text += ", oldest read last";
  if (!f.channels) return text + ", no backpressure";
  std::string channels;
  const char* names[] = {"AR", "AW", "W", "R", "B"};
  for (unsigned i = 0; i < 5; ++i)
    if (f.channels & (1u << i)) channels += std::string(channels.empty() ? "" : "+") + names[i];
  return text + format(", %s ready %.2f gap %.2f%s", channels.c_str(), f.ready_probability, f.gap_probability,
                       f.interleave_reads ? ", interleaved" : "");
}

Draw draw_job(Harness& h) {
  Draw d;
  lhj::Job& j = d.job;
  const unsigned slot = state.slot++ % kSlots;
  j.length = draw_length(h);
  j.tuple_code = unsigned(h.rng.below(4));
  j.key64 = h.rng.below(2) != 0;
  j.hash_mode = h.rng.below(2) != 0;
  j.bits = 1 + unsigned(h.rng.below(kPartitionBitsMax));
  j.shift = unsigned(h.rng.below(64));
  j.hash_const = h.rng.next() | 1;
  j.page_code = unsigned(h.rng.below(5));
  j.in_addr = kInputBase + slot * kSlotStride + h.rng.below(4096);
  if (h.rng.below(40) == 0 && j.length) j.in_addr = kAddressLimit - j.in_bytes();
  j.out_addr = kOutputBase + slot * kSlotStride + 64 * h.rng.below(1024);
  j.meta_addr = kMetaBase + slot * kSlotStride + 64 * h.rng.below(1024);
  j.tag = state.tag++;
  j.irq = h.rng.below(4) != 0;

  // Keep most radix shifts inside the key, so that partitions are used
  if (!j.hash_mode && h.rng.below(4) != 0)
    j.shift = unsigned(h.rng.below((j.key64 ? 64 : 32) - j.bits + 1));
  if (h.rng.below(30) == 0) break_field(h, j);
  d.noise = h.rng.below(4) == 0;

  // Keys, fabric and faults
  const unsigned key_roll = unsigned(h.rng.below(10));
  d.keys = key_roll < 4 ? Keys::Uniform : key_roll < 7 ? Keys::Zipf : key_roll < 9 ? Keys::Hot : Keys::Single;
  d.fabric = draw_fabric(h);
  const uint64_t span = 400 + 6ull * j.length * std::max(1u, j.tuple_bytes() / 8);
  const unsigned fault_roll = unsigned(h.rng.below(100));
  d.fault = fault_roll < 5 ? Fault::ReadError
            : fault_roll < 10 ? Fault::WriteError
            : fault_roll < 12 ? Fault::BothErrors
            : fault_roll < 16 ? Fault::Reset
                              : Fault::None;
  d.fault_delay = h.rng.below(span);
  d.error_resp = h.rng.below(2) ? kRespSlverr : kRespDecerr;
  d.abort = state.abort_enabled && d.fault != Fault::Reset && h.rng.below(7) == 0;
  d.abort_delay = h.rng.below(4) == 0 ? h.rng.below(40) : h.rng.below(span);
  if (d.abort || d.fault != Fault::None) j.irq = true;
  if (state.abort_enabled && d.fault != Fault::Reset && h.rng.below(5) == 0) {
    static const IdleAbort kinds[] = {IdleAbort::BeforeSubmit, IdleAbort::Held, IdleAbort::BeforePop};
    d.idle_abort = kinds[h.rng.below(3)];
  }
  if (state.paged) {
    d.page_level = h.rng.below(4) == 0 ? 1 + unsigned(h.rng.below(8)) : lhj::kPageRingDepth;
    d.extra_pages = unsigned(h.rng.below(3));
  }
  return d;
}

// Write keys from the drawn distribution over the filled input
void fill_keys(Harness& h, const Draw& d) {
  const lhj::Job& j = d.job;
  lhj::StimSpec spec;
  if (d.keys == Keys::Zipf) {
    spec.dist = lhj::KeyDist::Zipf;
    static const double exponents[] = {0.6, 1.0, 1.5, 2.5};
    spec.zipf_s = exponents[h.rng.below(4)];
    spec.zipf_n = h.rng.below(2) ? j.partitions() : 1 + unsigned(h.rng.below(4096));
    spec.shift_ranks = !j.hash_mode;
  } else if (d.keys == Keys::Single) {
    spec.dist = lhj::KeyDist::Single;
    spec.single_key = h.rng.next();
  }
  lhj::fill_input(h.memory, j, h.rng.next(), spec);
  if (d.keys != Keys::Hot) return;

  // Send most tuples to a few hot keys
  std::vector<uint64_t> hot(1 + h.rng.below(4));
  for (auto& key : hot) key = h.rng.next();
  for (uint32_t i = 0; i < j.length; ++i) {
    if (h.rng.below(20) == 0) continue;
    const uint64_t key = hot[h.rng.below(hot.size())];
    const uint64_t addr = j.in_addr + uint64_t(i) * j.tuple_bytes();
    for (unsigned b = 0; b < j.key_bytes(); ++b) h.memory.write(addr + b, uint8_t(key >> (8 * b)));
  }
}

const char* idle_text(IdleAbort kind) {
  switch (kind) {
    case IdleAbort::None: return "";
    case IdleAbort::BeforeSubmit: return ", idle ABORT before the submit";
    case IdleAbort::Held: return ", ABORT with the job held by ENABLE";
    case IdleAbort::BeforePop: return ", idle ABORT before the pop";
  }
  return "";
}

// Write ABORT while no job runs and check that nothing changes
void idle_abort(Harness& h, uint32_t control, unsigned waiting, unsigned records, const char* when) {
  const size_t reads = h.hbm.reads().size(), writes = h.hbm.writes().size();
  const uint64_t valid_cycles = h.checker.request_valid_cycles;
  const uint64_t handshake = timed_write(h, LHJ_REG_CONTROL, control);
  h.step(24);
  progress(format("[%llu] ABORT %s, handshake at cycle %llu", (unsigned long long)h.cycle(), when,
                  (unsigned long long)handshake));
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY, 0, format("STATUS after ABORT %s", when));
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, waiting, format("RING_COUNT after ABORT %s", when));
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, records, format("CPL_COUNT after ABORT %s", when));
  expect_reg(h, LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT, control & LHJ_CONTROL_ENABLE,
             format("CONTROL after ABORT %s", when));
  if (h.hbm.reads().size() != reads || h.hbm.writes().size() != writes ||
      h.checker.request_valid_cycles != valid_cycles)
    h.fail(format("memory requests after ABORT %s", when));
}

// One job

struct Outcome {
  Completion record{};
  uint64_t abort_cycle = 0;
  uint64_t reset_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t pages_taken = 0;
};

uint64_t job_bound(const Draw& d, uint64_t pages) {
  const lhj::Job& j = d.job;
  const uint64_t out_lines = j.in_bytes() / 64 + 2;
  const uint64_t bound = 20000 + 16 * input_beats(j) + 12 * out_lines + (64ull << j.bits) + 300 * pages;
  return d.fabric.backpressure ? 4 * bound : bound;
}

// Drop pages of another size from the ring ahead of the job
void drop_leftovers(Harness& h, unsigned page_code) {
  RingMirror& ring = state.ring;
  const bool other = std::any_of(ring.queued.begin(), ring.queued.end(),
                                 [&](const lhj::RingPage& page) { return page.size_code != page_code; });
  if (!other) return;
  while (!ring.queued.empty()) discard_head(h, ring, ring.queued.front());
}

// Fail a job that has not completed in time, with the state of the block and the fabric
[[noreturn]] void report_stall(Harness& h, size_t supply) {
  const uint32_t status = h.read_reg(LHJ_REG_STATUS);
  std::string pages;
  if (state.paged)
    pages = format(", PAGE_COUNT %u, head %s, %zu pages in the mirror, %zu left to push", page_count(h),
                   page_text(read_head(h)).c_str(), state.ring.queued.size(), supply);
  const uint64_t last_ar = h.hbm.reads().empty() ? 0 : h.hbm.reads().back().cycle;
  const uint64_t last_aw = h.hbm.writes().empty() ? 0 : h.hbm.writes().back().aw_cycle;
  h.fail(format("job not completed in time: STATUS %s%s, %zu reads and %zu writes outstanding, %zu reads and %zu "
                "writes in all, last AR at %llu, last AW at %llu",
                hex(status).c_str(), pages.c_str(), h.hbm.reads_outstanding(), h.hbm.writes_outstanding(),
                h.hbm.reads().size(), h.hbm.writes().size(), (unsigned long long)last_ar, (unsigned long long)last_aw));
}

// Status the specification gives for what the ports showed. The post is
// found from irq_o, which every job with an error or an abort asks for.
uint8_t expected_status(Harness& h, const JobCase& c, const Outcome& o) {
  if (c.expected.status != LHJ_STATUS_OK) return c.expected.status;
  const Watch& w = state.watch;
  uint64_t error = 0;
  uint8_t own = LHJ_STATUS_OK;
  if (w.first_read_error && (!w.first_write_error || w.first_read_error <= w.first_write_error))
    error = w.first_read_error, own = LHJ_STATUS_READ_ERROR;
  else if (w.first_write_error)
    error = w.first_write_error, own = LHJ_STATUS_WRITE_ERROR;
  if (!o.abort_cycle) return own;
  if (!w.irq_rise) h.fail("irq_o never rose for a job with an ABORT write");
  const uint64_t post = w.irq_rise - kIrqLag;
  if (o.abort_cycle + kPostWindow >= post) return own;
  if (error && error <= o.abort_cycle) return own;
  return LHJ_STATUS_ABORTED;
}

void check_contiguous(Harness& h, JobCase& c, bool clean) {
  std::vector<JobCase> batch{c};
  if (clean) check_read_sequence(h, c);
  check_jobs(h, batch);
}

// Header lines must be single full 2-beat bursts
void check_headers(Harness& h, const std::vector<lhj::RingPage>& used) {
  std::unordered_map<uint64_t, std::vector<uint32_t>> lines;
  for (const lhj::RingPage& page : used) lines[page.addr];
  for (const ByteWrite& w : h.hbm.byte_writes()) {
    auto it = lines.find(w.addr & ~uint64_t(63));
    if (it != lines.end()) it->second.push_back(w.burst);
  }
  for (const auto& [line, writers] : lines) {
    const WriteRecord* first = writers.empty() ? nullptr : &h.hbm.writes()[writers.front()];
    const bool one_burst = writers.size() == 64 &&
                           std::all_of(writers.begin(), writers.end(), [&](uint32_t b) { return b == writers[0]; });
    if (!one_burst || first->len != 1 || first->addr != line)
      h.fail(format("header line %s written by %zu strobed bytes, not one full burst (first AW cycle %llu)",
                    hex(line).c_str(), writers.size(), first ? (unsigned long long)first->aw_cycle : 0ull));
  }
}

// Reads of a clean paged job are one pass over the input
void check_single_pass(Harness& h, const lhj::Job& j) {
  std::vector<std::pair<uint64_t, unsigned>> pass;
  if (j.length) {
    const uint64_t end = (j.in_addr + j.in_bytes() + kBeatBytes - 1) & ~uint64_t(kBeatBytes - 1);
    for (uint64_t addr = j.in_addr & ~uint64_t(kBeatBytes - 1); addr < end;) {
      const uint64_t stop = std::min(end, (addr | 511) + 1);
      pass.push_back({addr, unsigned((stop - addr) / kBeatBytes - 1)});
      addr = stop;
    }
  }
  const auto& reads = h.hbm.reads();
  if (reads.size() != pass.size())
    h.fail(format("%zu read bursts, expected one pass of %zu", reads.size(), pass.size()));
  for (size_t i = 0; i < reads.size(); ++i)
    if (reads[i].addr != pass[i].first || reads[i].len != pass[i].second)
      h.fail(format("read burst %zu is ARADDR %s ARLEN %u at cycle %llu, expected %s ARLEN %u", i,
                    hex(reads[i].addr).c_str(), reads[i].len, (unsigned long long)reads[i].cycle,
                    hex(pass[i].first).c_str(), pass[i].second));
}

void report_paged(Harness& h, const lhj::PagedCheck& check) {
  if (check.ok()) return;
  std::unordered_map<uint64_t, uint32_t> first_burst;
  for (const ByteWrite& w : h.hbm.byte_writes()) first_burst.emplace(w.addr, w.burst);
  for (size_t i = 0; i < check.findings.size() && i < 8; ++i) {
    const lhj::PagedFinding& finding = check.findings[i];
    auto it = first_burst.find(finding.addr);
    if (it == first_burst.end()) {
      progress("  page error: " + finding.text);
      continue;
    }
    const WriteRecord& r = h.hbm.writes()[it->second];
    progress(format("  page error: %s, written by burst AWADDR %s AWID %u AWLEN %u (AW cycle %llu)",
                    finding.text.c_str(), hex(r.addr).c_str(), r.id, r.len, (unsigned long long)r.aw_cycle));
  }
  h.fail(format("%zu page errors, first: %s", check.findings.size(), check.findings[0].text.c_str()));
}

void check_paged_job(Harness& h, const JobCase& c, Outcome& o, bool clean) {
  RingMirror& ring = state.ring;
  const unsigned count = page_count(h);
  if (count > ring.queued.size())
    h.fail(format("PAGE_COUNT %u with %zu pages pushed and not taken", count, ring.queued.size()));
  o.pages_taken = ring.queued.size() - count;
  if (clean && o.pages_taken != c.expected.pages_needed)
    h.fail(format("job took %llu pages, model %llu", (unsigned long long)o.pages_taken,
                  (unsigned long long)c.expected.pages_needed));
  if (c.expected.status != LHJ_STATUS_OK && o.pages_taken)
    h.fail(format("rejected job took %llu pages", (unsigned long long)o.pages_taken));

  std::vector<uint64_t> written;
  written.reserve(h.hbm.byte_writes().size());
  for (const ByteWrite& w : h.hbm.byte_writes()) written.push_back(w.addr);
  const lhj::PagedCheck check = clean ? lhj::check_paged(c.job, c.expected, h.memory, ring.offered, written)
                                      : lhj::check_paged_bounds(c.job, ring.offered, o.pages_taken, written);
  report_paged(h, check);
  if (clean && c.expected.status == LHJ_STATUS_OK) {
    check_headers(h, check.used);
    check_single_pass(h, c.job);
  }
  for (uint64_t i = 0; i < o.pages_taken; ++i) ring.queued.pop_front();
  ring.offered.assign(ring.queued.begin(), ring.queued.end());
  const lhj::RingPage head = read_head(h);
  const lhj::RingPage want = ring.queued.empty() ? lhj::RingPage{} : ring.queued.front();
  if (!(head == want))
    h.fail(format("PAGE_HEAD reads %s after the job, expected %s", page_text(head).c_str(),
                  ring.queued.empty() ? "zero" : page_text(want).c_str()));
  progress(format("  checked %llu pages taken, %zu bytes written", (unsigned long long)o.pages_taken, written.size()));
}

// Reset the block in the middle of the job and check it comes back idle
void reset_block(Harness& h, const JobCase& c, Outcome& o) {
  o.reset_cycle = h.cycle();
  const size_t reads = h.hbm.reads().size(), writes = h.hbm.writes().size();
  h.reset(3 + unsigned(h.rng.below(5)));
  progress(format("[%llu] reset after %zu reads and %zu writes", (unsigned long long)o.reset_cycle, reads, writes));
  expect_reg(h, LHJ_REG_STATUS, LHJ_STATUS_BUSY | LHJ_STATUS_PAGE_WAIT, 0, "STATUS after reset");
  expect_reg(h, LHJ_REG_RING_COUNT, 0x7F, 0, "RING_COUNT after reset");
  expect_reg(h, LHJ_REG_CPL_COUNT, 0x7F, 0, "CPL_COUNT after reset");
  expect_reg(h, LHJ_REG_EVENTS, 0x3F, 0, "EVENTS after reset");
  expect_reg(h, LHJ_REG_IRQ_ENABLE, 0x3F, 0, "IRQ_ENABLE after reset");
  if (state.paged) expect_reg(h, LHJ_REG_PAGE_COUNT, LHJ_PAGE_COUNT_MASK, 0, "PAGE_COUNT after reset");
  h.step(300);
  if (h.hbm.reads().size() != reads || h.hbm.writes().size() != writes || h.checker.reads_in_flight() ||
      h.checker.writes_in_flight())
    h.fail("memory requests after reset with no job submitted");

  // Only the bounds of the abandoned job are checked
  if (state.paged) {
    uint64_t offered = 0;
    for (const lhj::RingPage& page : state.ring.offered) offered += page.size_code == c.job.page_code;
    std::vector<uint64_t> written;
    for (const ByteWrite& w : h.hbm.byte_writes()) written.push_back(w.addr);
    report_paged(h, lhj::check_paged_bounds(c.job, state.ring.offered, offered, written));
    state.ring = RingMirror{};
  } else {
    JobCase bounded = c;
    bounded.error_injected = true;
    std::vector<JobCase> batch{bounded};
    check_jobs(h, batch);
  }
}

// Run one drawn job and return its status, or -1 when a reset abandoned it
int run_job(Harness& h, unsigned index, unsigned total) {
  Draw d = draw_job(h);
  const lhj::Job& j = d.job;
  h.hbm.config = d.fabric;
  h.hbm.timed = TimedError{};
  const bool valid = lhj::validate(j, kPartitionBitsMax, state.paged ? lhj::Build::Paged : lhj::Build::Contiguous) ==
                     LHJ_STATUS_OK;
  if (valid) fill_keys(h, d);
  progress(format("[%llu] job %u of %u: %s%s, %s keys, %s, fault %s%s%s", (unsigned long long)h.cycle(), index + 1,
                  total, describe(j).c_str(), state.paged ? format(" page code %u", j.page_code).c_str() : "",
                  keys_text(d.keys), fabric_text(d.fabric).c_str(), fault_text(d.fault),
                  d.abort ? ", abort" : "", idle_text(d.idle_abort)));

  JobCase c = state.paged ? JobCase{} : prepare(h, j, format("random %u", index + 1));
  if (state.paged) {
    c.job = j;
    c.label = format("random %u", index + 1);
    c.expected = lhj::run_model(j, h.memory, kPartitionBitsMax, paged_options());
  }
  c.noise = d.noise;

  // Pages for the job
  std::deque<lhj::RingPage> supply;
  if (state.paged) {
    if (valid) drop_leftovers(h, j.page_code);
    state.ring.offered.assign(state.ring.queued.begin(), state.ring.queued.end());
    const uint64_t pages = valid ? c.expected.pages_needed + d.extra_pages : d.extra_pages;
    const unsigned code = valid ? j.page_code : unsigned(h.rng.below(5));
    for (uint64_t i = 0; i < pages; ++i) supply.push_back(new_page(h, code));
  }

  // Arm the checks and submit
  h.write_reg(LHJ_REG_IRQ_ENABLE, LHJ_EVENT_COMPLETION);
  arm_jobs(h, {j});
  h.checker.watch_abort = true;
  h.checker.cut_name = "the error response";
  state.watch = Watch{};
  Outcome o;
  const uint64_t limit = h.cycle() + job_bound(d, supply.size()) + 8 * supply.size();
  h.set_deadline(limit + 20000, format("random job %u", index + 1));
  if (d.idle_abort == IdleAbort::BeforeSubmit) {
    idle_abort(h, LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT, 0, 0, "with no job");
    expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_COMPLETION | LHJ_EVENT_JOB_ERROR, 0, "EVENTS after ABORT with no job");
  }
  if (d.idle_abort == IdleAbort::Held) h.write_reg(LHJ_REG_CONTROL, 0);
  if (c.noise)
    h.submit(noisy_descriptor(h, j));
  else
    h.submit(j);

  // Hold the job in the ring, which an ABORT must leave there
  if (d.idle_abort == IdleAbort::Held) {
    idle_abort(h, LHJ_CONTROL_ABORT, 1, 0, "with ENABLE clear and the job waiting");
    h.write_reg(LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE);
  }
  const uint64_t submitted = h.cycle();
  if (d.fault == Fault::ReadError || d.fault == Fault::WriteError || d.fault == Fault::BothErrors) {
    h.hbm.timed.armed = true;
    h.hbm.timed.from_cycle = submitted + d.fault_delay;
    h.hbm.timed.on_read = d.fault != Fault::WriteError;
    h.hbm.timed.on_write = d.fault != Fault::ReadError;
    h.hbm.timed.resp = d.error_resp;
  }

  // Feed pages, abort or reset on time, and wait for the completion
  bool aborting = d.abort;
  while (true) {
    if (!supply.empty()) {
      for (unsigned count = page_count(h); count < d.page_level && !supply.empty(); ++count) {
        push_page(h, state.ring, supply.front());
        supply.pop_front();
      }
    }
    h.step(4 + unsigned(h.rng.below(16)));
    if (d.fault == Fault::Reset && h.cycle() >= submitted + d.fault_delay) {
      reset_block(h, c, o);
      break;
    }
    if (aborting && h.cycle() >= submitted + d.abort_delay) {
      const uint32_t status = h.read_reg(LHJ_REG_STATUS);
      if (status & LHJ_STATUS_BUSY) {
        o.abort_cycle = timed_write(h, LHJ_REG_CONTROL, LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT);
        aborting = false;
        if (!h.checker.error_seen) {
          h.checker.error_seen = true;
          // A request may still rise in the cycle after the ABORT handshake
          h.checker.first_error_cycle = o.abort_cycle + 1;
          h.checker.cut_name = "the ABORT write";
        }
        progress(format("[%llu] ABORT written at cycle %llu", (unsigned long long)h.cycle(),
                        (unsigned long long)o.abort_cycle));
      }
    }
    if (h.completions_waiting()) break;
    if (h.cycle() > limit) report_stall(h, supply.size());
  }
  h.clear_deadline();
  h.hbm.timed.armed = false;
  h.checker.watch_abort = false;
  if (o.reset_cycle) return -1;

  // The record must keep its status through an ABORT written after the post
  if (d.idle_abort == IdleAbort::BeforePop) idle_abort(h, LHJ_CONTROL_ENABLE | LHJ_CONTROL_ABORT, 0, 1, "behind the post");

  // Take the completion
  if (h.hbm.reads_outstanding() || h.hbm.writes_outstanding() || h.checker.aw_without_data() ||
      h.checker.w_without_address())
    h.fail(format("completion posted with %zu reads and %zu writes outstanding", h.hbm.reads_outstanding(),
                  h.hbm.writes_outstanding()));
  o.record = h.pop_completion();
  o.done_cycle = h.cycle();
  const Watch& w = state.watch;
  const uint8_t status = expected_status(h, c, o);
  const uint32_t count = status == LHJ_STATUS_OK ? j.length : 0;
  const std::string placed =
      o.abort_cycle && w.irq_rise
          ? format(" (ABORT handshake at cycle %llu, %lld cycles from the post)", (unsigned long long)o.abort_cycle,
                   (long long)o.abort_cycle - (long long)(w.irq_rise - kIrqLag))
          : "";
  progress(format("[%llu] done: status 0x%02x count %u, expected 0x%02x, irq_o rose at %llu%s",
                  (unsigned long long)o.done_cycle, o.record.status, o.record.count, status,
                  (unsigned long long)w.irq_rise, placed.c_str()));
  if (o.record.tag != j.tag || o.record.status != status || o.record.count != count)
    h.fail(format("completion tag %u status 0x%02x count %u, expected tag %u status 0x%02x count %u%s", o.record.tag,
                  o.record.status, o.record.count, j.tag, status, count, placed.c_str()));

  // Check the interrupt, the post time and the events
  if (j.irq) {
    if (!w.irq_rise) h.fail("irq_o never rose for a job that asks for an interrupt");
    if (w.late_response)
      h.fail(format("R or B handshake at cycle %llu after irq_o rose at cycle %llu", (unsigned long long)w.late_response,
                    (unsigned long long)w.irq_rise));
    uint64_t cut = 0;
    if (status == LHJ_STATUS_ABORTED) cut = o.abort_cycle;
    if (status == LHJ_STATUS_READ_ERROR) cut = w.first_read_error;
    if (status == LHJ_STATUS_WRITE_ERROR) cut = w.first_write_error;
    const uint64_t later = std::max(cut, w.last_response);
    if (cut && w.irq_rise > later + kPostCycles + kIrqLag)
      h.fail(format("irq_o rose at cycle %llu, more than %u cycles after the cut at %llu and the last response at %llu",
                    (unsigned long long)w.irq_rise, kPostCycles, (unsigned long long)cut,
                    (unsigned long long)w.last_response));
  }
  const uint32_t events = (j.irq ? LHJ_EVENT_COMPLETION : 0) | (status != LHJ_STATUS_OK ? LHJ_EVENT_JOB_ERROR : 0);
  expect_reg(h, LHJ_REG_EVENTS, LHJ_EVENT_COMPLETION | LHJ_EVENT_JOB_ERROR, events, "EVENTS bits 0 and 1");
  h.write_reg(LHJ_REG_EVENTS, 0x3F);
  if (c.expected.status != LHJ_STATUS_OK && (h.checker.request_valid_cycles || w.requests))
    h.fail("rejected job made memory requests");

  // Check the written bytes
  const bool clean = status == LHJ_STATUS_OK;
  c.error_injected = !clean;
  if (state.paged)
    check_paged_job(h, c, o, clean);
  else
    check_contiguous(h, c, clean && c.expected.status == LHJ_STATUS_OK);
  return status;
}

void run_random(Harness& h, bool paged) {
  const uint32_t info = h.read_reg(LHJ_REG_BUILD_INFO);
  if (bool(info & LHJ_BUILD_INFO_PAGED) != paged)
    h.fail(format("BUILD_INFO reads %s, not the %s build", hex(info).c_str(), paged ? "paged" : "contiguous"));
  state = State{};
  state.paged = paged;
  state.abort_enabled = h.plusarg("abort", 1) != 0;
  const unsigned total = unsigned(h.plusarg("jobs", kDefaultJobs));
  progress(format("%u random jobs, ABORT %s", total, state.abort_enabled ? "on" : "off"));
  watch_ports(h);
  unsigned ok = 0, aborted = 0, errors = 0, resets = 0, rejected = 0;
  for (unsigned i = 0; i < total; ++i) {
    int status = 0;
    try {
      status = run_job(h, i, total);
    } catch (const TestFailure& failure) {
      throw TestFailure(format("random job %u of seed %llu: %s", i + 1, (unsigned long long)h.seed, failure.what()));
    }
    if (status < 0)
      ++resets;
    else if (status == LHJ_STATUS_OK)
      ++ok;
    else if (status == LHJ_STATUS_ABORTED)
      ++aborted;
    else if (status == LHJ_STATUS_READ_ERROR || status == LHJ_STATUS_WRITE_ERROR)
      ++errors;
    else
      ++rejected;
  }
  progress(format("%u jobs: %u completed, %u aborted, %u ended by an error response, %u rejected, %u reset", total,
                  ok, aborted, errors, rejected, resets));
}

void test_random(Harness& h) { run_random(h, false); }
void test_paged_random(Harness& h) { run_random(h, true); }

}  // namespace

static RegisterTests random_registration{
    {"random", "random jobs, fabric, errors, resets and aborts", test_random},
    {"paged_random", "paged build: random jobs, fabric, errors, resets and aborts", test_paged_random},
};

}  // namespace tb
