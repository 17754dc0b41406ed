// Engine job checker

#include "bp_checker.h"

#include <algorithm>

namespace bp {

using tb::format;
using tb::hex;

namespace {

constexpr uint64_t kBeat = 32;
constexpr unsigned kHeaderId = 15;
constexpr uint64_t kHeaderCheckCycles = 4;

std::string bytes_hex(const Bytes& bytes) {
  std::string text;
  for (size_t i = 0; i < bytes.size() && i < 24; ++i) text += format("%02x", bytes[i]);
  if (bytes.size() > 24) text += "..";
  return text;
}

uint64_t key_of(const uint8_t* tuple, bool key64) {
  uint64_t key = 0;
  for (unsigned i = 0; i < (key64 ? 8u : 4u); ++i) key |= uint64_t(tuple[i]) << (8 * i);
  return key;
}

// First difference of two sorted multisets, for the failure message
std::string first_difference(const std::vector<Bytes>& got, const std::vector<Bytes>& want) {
  std::vector<Bytes> extra, missing;
  std::set_difference(got.begin(), got.end(), want.begin(), want.end(), std::back_inserter(extra));
  std::set_difference(want.begin(), want.end(), got.begin(), got.end(), std::back_inserter(missing));
  std::string text = format("%zu unexpected, %zu missing", extra.size(), missing.size());
  if (!extra.empty()) text += ", first unexpected " + bytes_hex(extra.front());
  if (!missing.empty()) text += ", first missing " + bytes_hex(missing.front());
  return text;
}

}  // namespace

std::string describe(const Completion& c) {
  return format("tag %u status 0x%02x rounds %u count %llu", c.tag, c.status, c.rounds, (unsigned long long)c.count);
}

JobChecker::JobChecker(tb::Harness& h, const lhj_bp::Job& job, const Side& build, const Side& probe,
                       const lhj_bp::Outcome& expected)
    : h_(h),
      job_(job),
      build_(build),
      probe_(probe),
      expected_(expected),
      build_size_(job.build_bytes()),
      probe_size_(job.probe_bytes()),
      record_size_(job.record_bytes()) {
  record_limit_ = std::min<uint64_t>(expected.count, job.writable_records());
  output_tracked_ = record_limit_ * record_size_;
  output_.assign(output_tracked_, 0);
  output_written_.assign(output_tracked_, 0);
  irq_previous_ = h.sample().irq;
  trace_ = h.plusarg("trace", 0);
  h_.monitor = [this](const tb::PortSample& s, uint64_t cycle) { observe(s, cycle); };
}

JobChecker::~JobChecker() { h_.monitor = nullptr; }

void JobChecker::fail(uint64_t cycle, const std::string& what) const {
  throw tb::TestFailure(format("job %u: %s at cycle %llu", job_.tag, what.c_str(), (unsigned long long)cycle));
}

void JobChecker::abort_at(uint64_t handshake_cycle) {
  cut_at(handshake_cycle + 1, format("the ABORT of cycle %llu", (unsigned long long)handshake_cycle));
}

// Keep the earliest cut
void JobChecker::cut_at(uint64_t cycle, const std::string& reason) {
  if (cut_ && cut_cycle_ <= cycle) return;
  cut_ = true;
  cut_cycle_ = cycle;
  cut_reason_ = reason;
}

JobChecker::Source JobChecker::classify(uint64_t addr, bool header, uint64_t& page) const {
  const Side* sides[2] = {&build_, &probe_};
  const uint64_t counts[2] = {job_.build_count, job_.probe_count};
  const unsigned sizes[2] = {build_size_, probe_size_};
  for (unsigned k = 0; k < 2; ++k) {
    const Side& side = *sides[k];
    const Source source = k ? Source::Probe : Source::Build;
    if (side.chain) {
      for (const Page& p : side.pages) {
        const uint64_t bytes = 4096ull << p.size_code;
        if (header ? addr == p.addr : addr >= p.addr + 64 && addr < p.addr + bytes) {
          page = p.addr;
          return source;
        }
      }
    } else if (!header) {
      const uint64_t begin = side.addr & ~(kBeat - 1);
      const uint64_t end = side.addr + counts[k] * sizes[k];
      if (addr >= begin && addr < end) return source;
    }
  }
  if (!header && job_.build_count > job_.node_capacity()) {
    for (unsigned region = 0; region < 2; ++region) {
      const uint64_t begin = job_.region_addr(region);
      if (addr >= begin && addr < begin + job_.region_bytes()) return region ? Source::Region1 : Source::Region0;
    }
  }
  return Source::Outside;
}

void JobChecker::on_read(const tb::PortSample& s, uint64_t cycle) {
  const bool header = s.ar_id == kHeaderId;
  uint64_t page = 0;
  const uint64_t end = s.ar_addr + (uint64_t(s.ar_len) + 1) * kBeat;
  const Source source = classify(s.ar_addr, header, page);
  if (source == Source::Outside)
    fail(cycle, format("%s read %s len %u (ARID %u) outside the sources of the job", header ? "header" : "body",
                       hex(s.ar_addr).c_str(), s.ar_len, s.ar_id));
  if (header && s.ar_len != 1) fail(cycle, format("header read %s with ARLEN %u", hex(s.ar_addr).c_str(), s.ar_len));
  if (!header) {
    uint64_t last_page = 0;
    if (classify(end - kBeat, false, last_page) != source || last_page != page)
      fail(cycle, format("read %s len %u runs past its source", hex(s.ar_addr).c_str(), s.ar_len));
  }

  // Start a phase when the side changes
  const bool build = source == Source::Build;
  if (phases_.empty() || phases_.back().build != build) {
    if (build && !phases_.empty() && deferred_writes_)
      fail(cycle, format("round %zu starts with %u deferred writes of the previous round outstanding",
                         phases_.size() / 2, deferred_writes_));
    phases_.emplace_back();
    phases_.back().build = build;
  }
  Phase& phase = phases_.back();
  if (build && !saw_build_read) saw_build_read = true, first_build_read = cycle;
  if (source == Source::Probe && !saw_probe_read) saw_probe_read = true, first_probe_read = cycle;

  if (header) {
    ++phase.headers[s.ar_addr];
    header_outstanding_ = true;
    header_addr_ = s.ar_addr;
    return;
  }
  auto last = phase.last_read.find(page);
  if (last != phase.last_read.end() && s.ar_addr <= last->second)
    fail(cycle, format("read %s issued after %s in the same phase", hex(s.ar_addr).c_str(), hex(last->second).c_str()));
  phase.last_read[page] = s.ar_addr;
  for (uint64_t beat = s.ar_addr; beat < end; beat += kBeat) ++phase.beats[beat];
}

void JobChecker::on_write_byte(uint64_t addr, uint8_t value, uint64_t cycle) {
  // Record an output byte
  if (addr >= job_.out_addr && addr - job_.out_addr < job_.out_capacity) {
    const uint64_t offset = addr - job_.out_addr;
    if (offset >= output_tracked_) {
      if (ends_in_error) return;
      fail(cycle, format("byte %s written past the last record (record %llu of %llu written)", hex(addr).c_str(),
                         (unsigned long long)(offset / record_size_), (unsigned long long)record_limit_));
    }
    if (output_written_[offset]) fail(cycle, format("output byte %s written twice", hex(addr).c_str()));
    output_written_[offset] = 1;
    output_[offset] = value;
    return;
  }

  // Record a deferred byte, starting a round when the region changes
  uint64_t page = 0;
  const Source source = classify(addr & ~(kBeat - 1), false, page);
  if (source == Source::Region0 || source == Source::Region1) {
    const unsigned region = source == Source::Region1 ? 1 : 0;
    if (captures_.empty() || captures_.back().region != region) {
      if (captures_.size() % 2 != region)
        fail(cycle, format("deferred write %s to region %u in round %zu", hex(addr).c_str(), region, captures_.size()));
      captures_.emplace_back();
      captures_.back().region = region;
      captures_.back().data.assign(job_.region_bytes(), 0);
      captures_.back().written.assign(job_.region_bytes(), 0);
    }
    Capture& capture = captures_.back();
    const uint64_t offset = addr - job_.region_addr(region);
    if (capture.written[offset])
      fail(cycle, format("deferred byte %s written twice in round %zu", hex(addr).c_str(), captures_.size() - 1));
    capture.written[offset] = 1;
    capture.data[offset] = value;
    return;
  }
  fail(cycle, format("byte %s written outside the output range and the overflow regions", hex(addr).c_str()));
}

// Each stream is written in increasing address order, and a region's stream
// starts again when the other region is written
void JobChecker::on_write_request(const tb::PortSample& s, uint64_t cycle) {
  ++writes;
  bursts_.push_back({s.aw_addr, s.aw_len, 0});
  unsigned stream = 0;
  uint64_t page = 0;
  if (s.aw_addr >= job_.out_addr && s.aw_addr - job_.out_addr < job_.out_capacity) {
    stream = 0;
  } else {
    const Source source = classify(s.aw_addr, false, page);
    if (source != Source::Region0 && source != Source::Region1) return;
    stream = source == Source::Region1 ? 2 : 1;
    have_aw_[3 - stream] = false;
    deferred_ids_ |= 1u << s.aw_id;
    ++deferred_writes_;
  }
  if (have_aw_[stream] && s.aw_addr <= last_aw_[stream])
    fail(cycle, format("write %s requested after %s in the same stream", hex(s.aw_addr).c_str(),
                       hex(last_aw_[stream]).c_str()));
  have_aw_[stream] = true;
  last_aw_[stream] = s.aw_addr;
}

void JobChecker::drain_writes(uint64_t cycle) {
  while (!bursts_.empty() && !beats_.empty()) {
    Burst& burst = bursts_.front();
    const WriteBeat beat = beats_.front();
    beats_.pop_front();
    const uint64_t addr = burst.addr + uint64_t(burst.beat) * kBeat;
    for (unsigned i = 0; i < kBeat; ++i)
      if ((beat.strb >> i) & 1) on_write_byte(addr + i, uint8_t(beat.data[i / 4] >> (8 * (i % 4))), cycle);
    if (burst.beat == burst.len)
      bursts_.pop_front();
    else
      ++burst.beat;
  }
}

void JobChecker::observe(const tb::PortSample& s, uint64_t cycle) {
  if (!s.rst_n) return;
  const tb::PortSample& p = previous_;

  // Catch requests after the cut
  if (cut_ && cycle > cut_cycle_) {
    const bool new_ar = s.ar_valid && !(have_previous_ && p.ar_valid && !p.ar_ready);
    const bool new_aw = s.aw_valid && !(have_previous_ && p.aw_valid && !p.aw_ready);
    if (new_ar || new_aw)
      fail(cycle, format("%s newly asserted (%s) after %s", new_ar ? "ARVALID" : "AWVALID",
                         hex(new_ar ? s.ar_addr : s.aw_addr).c_str(), cut_reason_.c_str()));
  }

  // Print the transactions when +trace+1 asks for them
  if (trace_) {
    const unsigned long long at = cycle;
    if (s.ar_valid && s.ar_ready) tb::progress(format("[%llu] AR id %u %s len %u", at, s.ar_id, hex(s.ar_addr).c_str(), s.ar_len));
    if (s.r_valid && s.r_ready && s.r_last) tb::progress(format("[%llu] R last id %u resp %u", at, s.r_id, s.r_resp));
    if (s.aw_valid && s.aw_ready) tb::progress(format("[%llu] AW id %u %s len %u", at, s.aw_id, hex(s.aw_addr).c_str(), s.aw_len));
    if (s.b_valid && s.b_ready) tb::progress(format("[%llu] B id %u resp %u", at, s.b_id, s.b_resp));
  }

  if (s.ar_valid && s.ar_ready) {
    ++reads;
    on_read(s, cycle);
  }

  // Cut on an error response, or in the fourth cycle after the first beat of a malformed header
  if (s.r_valid && s.r_ready) {
    last_r = cycle;
    if (s.r_resp != tb::kRespOkay) cut_at(cycle, format("the read error of cycle %llu", (unsigned long long)cycle));
    if (s.r_id == kHeaderId && header_outstanding_) {
      const bool bad = header_addr_ && (header_addr_ == build_.bad_header || header_addr_ == probe_.bad_header);
      if (bad && !header_beats_)
        cut_at(cycle + kHeaderCheckCycles, format("the malformed header %s found in cycle %llu",
                                                  hex(header_addr_).c_str(),
                                                  (unsigned long long)(cycle + kHeaderCheckCycles)));
      ++header_beats_;
      if (s.r_last) header_outstanding_ = false, header_beats_ = 0;
    }
  }

  if (s.aw_valid && s.aw_ready) on_write_request(s, cycle);
  if (s.w_valid && s.w_ready) beats_.push_back({s.w_data, s.w_strb});
  drain_writes(cycle);

  if (s.b_valid && s.b_ready) {
    saw_b = true;
    if (deferred_ids_ >> s.b_id & 1) deferred_ids_ &= ~(1u << s.b_id), --deferred_writes_;
    last_b = cycle;
    if (s.b_resp != tb::kRespOkay) cut_at(cycle, format("the write error of cycle %llu", (unsigned long long)cycle));
  }

  // Check that nothing is outstanding once the completion is posted
  if (s.irq && !irq_previous_ && !irq_cycle) {
    irq_cycle = cycle;
    if (h_.checker.reads_in_flight() || h_.checker.writes_in_flight() || h_.checker.aw_without_data())
      fail(cycle, format("interrupt with %u reads and %u writes outstanding", h_.checker.reads_in_flight(),
                         h_.checker.writes_in_flight()));
  }
  irq_previous_ = s.irq;

  previous_ = s;
  have_previous_ = true;
}

void JobChecker::expect_side(Phase& phase, const Side& side, unsigned size, uint64_t from, uint64_t to) const {
  if (!side.chain) {
    const uint64_t begin = (side.addr + from * size) & ~(kBeat - 1);
    const uint64_t end = side.addr + to * size;
    for (uint64_t beat = begin; beat < end; beat += kBeat) ++phase.beats[beat];
    return;
  }
  for (const Page& page : side.pages) {
    const uint64_t lo = std::max<uint64_t>(from, page.first);
    const uint64_t hi = std::min<uint64_t>(to, uint64_t(page.first) + page.count);
    if (lo >= hi) continue;
    ++phase.headers[page.addr];
    const uint64_t begin = (page.addr + 64 + (lo - page.first) * size) & ~(kBeat - 1);
    const uint64_t end = page.addr + 64 + (hi - page.first) * size;
    for (uint64_t beat = begin; beat < end; beat += kBeat) ++phase.beats[beat];
  }
}

void JobChecker::check_reads() {
  // Expect the build side from r*C in each round, then S or the previous deferred list
  std::vector<Phase> want;
  const uint64_t capacity = job_.node_capacity();
  for (uint32_t round = 0; round < expected_.rounds; ++round) {
    want.emplace_back();
    want.back().build = true;
    expect_side(want.back(), build_, build_size_, uint64_t(round) * capacity, job_.build_count);
    want.emplace_back();
    want.back().build = false;
    if (round == 0) {
      expect_side(want.back(), probe_, probe_size_, 0, job_.probe_count);
    } else {
      Side region;
      region.addr = job_.region_addr((round - 1) % 2);
      expect_side(want.back(), region, probe_size_, 0, expected_.deferred.at(round - 1).size());
    }
  }

  if (phases_.size() != want.size())
    fail(h_.cycle(), format("reads fall into %zu phases, expected %zu", phases_.size(), want.size()));
  for (size_t k = 0; k < want.size(); ++k) {
    const char* name = want[k].build ? "build" : "probe";
    for (const auto* kind : {"header", "body"}) {
      const bool headers = kind[0] == 'h';
      const auto& got = headers ? phases_[k].headers : phases_[k].beats;
      const auto& need = headers ? want[k].headers : want[k].beats;
      if (got == need) continue;
      for (const auto& [addr, times] : got) {
        auto found = need.find(addr);
        if (found == need.end() || found->second != times)
          fail(h_.cycle(), format("%s phase of round %zu read %s beat %s %u times, expected %u", name, k / 2, kind,
                                  hex(addr).c_str(), times, found == need.end() ? 0 : found->second));
      }
      for (const auto& [addr, times] : need)
        if (!got.count(addr))
          fail(h_.cycle(), format("%s phase of round %zu never read %s beat %s", name, k / 2, kind, hex(addr).c_str()));
    }
  }
}

void JobChecker::check_output(const Completion& c) {
  // Check that every byte of the records below the limit is written
  for (uint64_t offset = 0; offset < output_tracked_; ++offset)
    if (!output_written_[offset])
      fail(h_.cycle(), format("output byte %s of record %llu never written", hex(job_.out_addr + offset).c_str(),
                              (unsigned long long)(offset / record_size_)));

  // Check that every record pairs equal keys of a build and a probe tuple
  std::vector<Bytes> build_set = build_.tuples, probe_set = probe_.tuples;
  std::sort(build_set.begin(), build_set.end());
  std::sort(probe_set.begin(), probe_set.end());
  std::vector<Bytes> records(record_limit_);
  for (uint64_t i = 0; i < record_limit_; ++i) {
    const uint8_t* record = output_.data() + i * record_size_;
    records[i].assign(record, record + record_size_);
    const Bytes r(record, record + build_size_), s(record + build_size_, record + build_size_ + probe_size_);
    if (!std::binary_search(build_set.begin(), build_set.end(), r))
      fail(h_.cycle(), format("record %llu starts with %s, no build tuple", (unsigned long long)i, bytes_hex(r).c_str()));
    if (!std::binary_search(probe_set.begin(), probe_set.end(), s))
      fail(h_.cycle(), format("record %llu holds %s, no probe tuple", (unsigned long long)i, bytes_hex(s).c_str()));
    if (key_of(r.data(), job_.key64) != key_of(s.data(), job_.key64))
      fail(h_.cycle(), format("record %llu pairs keys %s and %s", (unsigned long long)i,
                              hex(key_of(r.data(), job_.key64)).c_str(), hex(key_of(s.data(), job_.key64)).c_str()));
    for (unsigned b = build_size_ + probe_size_; b < record_size_; ++b)
      if (record[b]) fail(h_.cycle(), format("record %llu padding byte %u is %u", (unsigned long long)i, b, record[b]));
  }

  // Compare the written records with the model's
  std::sort(records.begin(), records.end());
  const bool full = c.count > record_limit_;
  if (!full && records != expected_.records)
    fail(h_.cycle(), "records differ from the model: " + first_difference(records, expected_.records));
  if (full && !std::includes(expected_.records.begin(), expected_.records.end(), records.begin(), records.end()))
    fail(h_.cycle(), "records are not a sub-multiset of the model's: " + first_difference(records, expected_.records));
}

void JobChecker::check_deferred() {
  size_t rounds_deferring = 0;
  while (rounds_deferring < expected_.deferred.size() && !expected_.deferred[rounds_deferring].empty())
    ++rounds_deferring;
  if (captures_.size() != rounds_deferring)
    fail(h_.cycle(), format("deferred lists written in %zu rounds, expected %zu", captures_.size(), rounds_deferring));
  for (size_t round = 0; round < captures_.size(); ++round) {
    const Capture& capture = captures_[round];
    const std::vector<Bytes>& want = expected_.deferred[round];
    const uint64_t bytes = uint64_t(want.size()) * probe_size_;
    for (uint64_t offset = 0; offset < capture.written.size(); ++offset)
      if (bool(capture.written[offset]) != (offset < bytes))
        fail(h_.cycle(), format("deferred list of round %zu: byte %s %s", round,
                                hex(job_.region_addr(round % 2) + offset).c_str(),
                                offset < bytes ? "never written" : "written past the list"));
    std::vector<Bytes> got(want.size());
    for (size_t i = 0; i < want.size(); ++i)
      got[i].assign(capture.data.begin() + i * probe_size_, capture.data.begin() + (i + 1) * probe_size_);
    std::sort(got.begin(), got.end());
    if (got != want)
      fail(h_.cycle(), format("deferred list of round %zu differs from the model: ", round) + first_difference(got, want));
    tb::progress(format("deferred list of round %zu: %zu tuples match", round, got.size()));
  }
}

void JobChecker::finish(const Completion& c) {
  drain_writes(h_.cycle());
  if (!bursts_.empty() || !beats_.empty())
    fail(h_.cycle(), format("%zu bursts and %zu W beats unmatched at the completion", bursts_.size(), beats_.size()));

  // Check the guard bytes
  for (const GuardBand& guard : guards)
    for (size_t i = 0; i < guard.pattern.size(); ++i)
      if (h_.memory.read(guard.addr + i) != guard.pattern[i])
        fail(h_.cycle(), format("guard byte %s changed", hex(guard.addr + i).c_str()));

  // Check that a validation failure touched no memory
  if (c.status >= lhj_bp::kStatusBadBits && c.status <= lhj_bp::kStatusBadOverflow && (reads || writes))
    fail(h_.cycle(), format("status 0x%02x after %llu reads and %llu writes", c.status, (unsigned long long)reads,
                            (unsigned long long)writes));
  if (ends_in_error) return;

  check_reads();
  check_output(c);
  check_deferred();
}

}  // namespace bp
