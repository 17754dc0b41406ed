// Engine write manager bench

#include "bp_wr_bench.h"

#include <algorithm>
#include <cstdio>

#include "Vlhj_bp_wr.h"
#include "verilated.h"

namespace bp_wr_tb {

namespace {

// Field positions of wr_line_t, counted from bit 0
constexpr unsigned kLineData = 0;
constexpr unsigned kLineStrb = 512;
constexpr unsigned kLineAddr = 576;
constexpr unsigned kLineClose = 624;
constexpr unsigned kLineStream = 625;
constexpr unsigned kLineWords = 20;

constexpr uint64_t kAddressMask = (uint64_t(1) << 48) - 1;

void set_bits(uint32_t* words, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned position = lsb + bit;
    const uint32_t mask = uint32_t(1) << (position % 32);
    if ((value >> bit) & 1)
      words[position / 32] |= mask;
    else
      words[position / 32] &= ~mask;
  }
}

unsigned count_bits(uint64_t value) { return unsigned(__builtin_popcountll(value)); }

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

void fail(const std::string& message) { throw TestFailure(message); }

// Staged lines may wait only as one run of beats inside a block that a next line could still extend
bool could_grow(const std::vector<Line>& lines) {
  std::vector<uint64_t> beats;
  for (const Line& line : lines) {
    if (line.strb & 0xffff'ffffull) beats.push_back(line.addr);
    if (line.strb >> 32) beats.push_back(line.addr + kBeatBytes);
  }
  if (beats.empty()) return true;
  std::sort(beats.begin(), beats.end());
  for (size_t index = 1; index < beats.size(); ++index)
    if (beats[index] != beats[index - 1] + kBeatBytes) return false;
  const uint64_t last = beats.back();
  return beats.front() / kBlockBytes == last / kBlockBytes && last % kLineBytes != 0 &&
         (last + kBeatBytes) % kBlockBytes != 0;
}

}  // namespace

WrBench::WrBench(VerilatedContext* context, uint64_t seed)
    : dut_(std::make_unique<Vlhj_bp_wr>(context)),
      context_(context),
      random_(seed),
      hbm_(std::make_unique<tb::HbmModel>(store_, seed)) {
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  set_traffic(Traffic{});
}

WrBench::~WrBench() { dut_->final(); }

void WrBench::set_traffic(const Traffic& traffic) {
  traffic_ = traffic;
  tb::HbmConfig& config = hbm_->config;
  config.fixed_latency = traffic.fixed_latency;
  config.fixed_cycles = traffic.latency;
  config.min_latency = 40;
  config.max_latency = 200;
  config.backpressure = traffic.backpressure;
  config.ready_probability = traffic.ready;
  config.gaps = traffic.b_gaps;
  config.gap_probability = 0.3;
  config.channels = traffic.b_gaps ? (tb::kChannelsWrite | tb::kChannelB) : tb::kChannelsWrite;
}

void WrBench::reset(unsigned cycles) {
  in_reset_ = true;
  line_valid_ = false;
  for (unsigned count = 0; count < cycles; ++count) step();
  hbm_->reset();
  clear_unissued();
  outstanding_.clear();
  w_owed_.clear();
  w_beat_in_burst_ = 0;
  abort_level_ = false;
  hold_aw_ = false;
  in_reset_ = false;
  cycles_out_of_reset_ = 0;
}

void WrBench::idle_cycles(unsigned cycles) {
  for (unsigned count = 0; count < cycles; ++count) step();
}

uint64_t WrBench::fresh_region(uint64_t bytes) {
  next_region_ = (next_region_ + kBlockBytes - 1) / kBlockBytes * kBlockBytes;
  next_region_ += kBlockBytes * random_.range(1, 4);
  const uint64_t base = next_region_;
  next_region_ += bytes + kBlockBytes;
  return base;
}

Shape WrBench::random_shape(Fill fill) {
  Shape shape;
  shape.fill = fill;
  shape.start_line = random_.chance(0.3) ? 0 : unsigned(random_.below(8));
  shape.empty_close = random_.chance(0.4);
  if (fill == Fill::kSparse) {
    shape.sparse_lines = unsigned(random_.range(1, 40));
    return shape;
  }
  const uint64_t pick = random_.below(100);
  if (pick < 25) {
    // End on a block boundary
    shape.bytes = random_.range(1, 8) * kBlockBytes - shape.start_line * kLineBytes;
  } else if (pick < 35) {
    shape.bytes = 0;
  } else if (pick < 50) {
    shape.bytes = random_.range(1, 128);
  } else if (pick < 75) {
    shape.bytes = random_.range(1, 4096);
  } else {
    shape.bytes = random_.range(4096, 8192);
  }
  return shape;
}

std::vector<Line> WrBench::make_instance(unsigned stream, const Shape& shape) {
  std::vector<Line> lines;
  auto random_line = [&](uint64_t addr, uint64_t strb) {
    Line line;
    line.stream = stream;
    line.addr = addr;
    line.strb = strb;
    for (auto& byte : line.data) byte = uint8_t(random_.next());
    return line;
  };

  if (shape.fill == Fill::kDense) {
    const uint64_t line_count = (shape.bytes + kLineBytes - 1) / kLineBytes;
    const uint64_t base = fresh_region((shape.start_line + line_count + 1) * kLineBytes);
    const uint64_t first = base + shape.start_line * kLineBytes;
    for (uint64_t index = 0; index < line_count; ++index) {
      const uint64_t remaining = shape.bytes - index * kLineBytes;
      const uint64_t strb = remaining >= kLineBytes ? ~uint64_t(0) : (uint64_t(1) << remaining) - 1;
      lines.push_back(random_line(first + index * kLineBytes, strb));
    }
    if (shape.empty_close || lines.empty())
      lines.push_back(random_line(first + line_count * kLineBytes, 0));
    lines.back().close = true;
    return lines;
  }

  // Sparse lines with every strobe pattern the rules allow
  const uint64_t base = fresh_region((shape.start_line + 3 * shape.sparse_lines + 1) * kLineBytes);
  uint64_t addr = base + shape.start_line * kLineBytes;
  for (unsigned index = 0; index < shape.sparse_lines; ++index) {
    uint64_t strb = 0;
    const uint64_t low = random_.next() | 1;
    const uint64_t high = random_.next() | (uint64_t(1) << 63);
    switch (random_.below(8)) {
      case 0:
      case 1: strb = ~uint64_t(0); break;
      case 2: strb = (uint64_t(1) << random_.range(1, 63)) - 1; break;
      case 3: strb = high & 0xffff'ffff'0000'0000ull; break;
      case 4: strb = low & 0x0000'0000'ffff'ffffull; break;
      case 5: strb = random_.next(); break;
      case 6: strb = 0; break;
      default: strb = ~uint64_t(0) << random_.range(1, 63); break;
    }
    lines.push_back(random_line(addr, strb));
    addr += kLineBytes * (random_.chance(0.15) ? random_.range(2, 3) : 1);
  }
  if (shape.empty_close) lines.push_back(random_line(addr, 0));
  lines.back().close = true;
  return lines;
}

void WrBench::queue(const std::vector<Line>& lines) {
  for (const Line& line : lines) pending_[line.stream].push_back(line);
}

size_t WrBench::queued() const { return pending_[0].size() + pending_[1].size() + (line_valid_ ? 1 : 0); }

void WrBench::discard_stimulus() {
  for (auto& queue : pending_) queue.clear();
}

void WrBench::begin_segment() {
  expected_bytes_.clear();
  line_taken_cycle_.clear();
  segment_lines_.clear();
  aw_bursts_.clear();
  hbm_->clear_logs();
  stats_ = RunStats{};
  aw_to_b_sum_ = 0.0;
  aw_to_b_count_ = 0;
  error_seen_ = false;
}

void WrBench::clear_unissued() {
  for (auto& lines : unissued_) lines.clear();
  closing_.fill(false);
}

bool WrBench::aw_held() const { return dut_->m_axi_awvalid_o && !dut_->m_axi_awready_i; }

bool WrBench::idle() const { return dut_->idle_o; }

void WrBench::drive_line(const Line& line) {
  uint32_t* words = dut_->line_i.data();
  for (unsigned word = 0; word < kLineWords; ++word) words[word] = 0;
  for (unsigned byte = 0; byte < kLineBytes; ++byte) set_bits(words, kLineData + 8 * byte, 8, line.data[byte]);
  set_bits(words, kLineStrb, 64, line.strb);
  set_bits(words, kLineAddr, 48, line.addr & kAddressMask);
  set_bits(words, kLineClose, 1, line.close);
  set_bits(words, kLineStream, 1, line.stream);
}

void WrBench::sample(tb::PortSample& port) {
  port.rst_n = !in_reset_;
  port.aw_valid = dut_->m_axi_awvalid_o;
  port.aw_ready = dut_->m_axi_awready_i;
  port.aw_id = dut_->m_axi_awid_o;
  port.aw_len = dut_->m_axi_awlen_o;
  port.aw_size = dut_->m_axi_awsize_o;
  port.aw_burst = dut_->m_axi_awburst_o;
  port.aw_addr = dut_->m_axi_awaddr_o;
  port.w_valid = dut_->m_axi_wvalid_o;
  port.w_ready = dut_->m_axi_wready_i;
  port.w_last = dut_->m_axi_wlast_o;
  port.w_strb = dut_->m_axi_wstrb_o;
  for (unsigned word = 0; word < 8; ++word) port.w_data[word] = dut_->m_axi_wdata_o[word];
  port.b_valid = dut_->m_axi_bvalid_i;
  port.b_ready = dut_->m_axi_bready_o;
  port.b_id = dut_->m_axi_bid_i;
  port.b_resp = dut_->m_axi_bresp_i;
}

void WrBench::step() {
  // Drive this cycle's inputs
  dut_->clk_i = 0;
  dut_->rst_ni = !in_reset_;
  tb::HbmDrive drive;
  if (!in_reset_) drive = hbm_->drive(cycle_);
  dut_->m_axi_awready_i = drive.aw_ready && !hold_aw_;
  dut_->m_axi_wready_i = drive.w_ready;
  dut_->m_axi_bvalid_i = drive.b_valid;
  dut_->m_axi_bid_i = drive.b_id & (kSlots - 1);
  dut_->m_axi_bresp_i = drive.b_resp;

  // Offer the next line, holding a presented one until it is taken
  if (!line_valid_ && reset_line_valid_) {
    line_ = reset_line_;
    line_valid_ = true;
    reset_line_valid_ = false;
  }
  if (!line_valid_ && !in_reset_ && !abort_level_ && cycle_ >= next_offer_cycle_ &&
      !random_.chance(traffic_.line_idle)) {
    const bool has0 = !pending_[0].empty();
    const bool has1 = !pending_[1].empty();
    if (has0 || has1) {
      const unsigned stream = (has0 && has1) ? unsigned(random_.below(2)) : (has1 ? 1u : 0u);
      line_ = pending_[stream].front();
      pending_[stream].pop_front();
      line_valid_ = true;
    }
  }
  dut_->line_valid_i = line_valid_;
  drive_line(line_);
  dut_->abort_i = abort_level_;
  dut_->eval();

  // Feed an error response back as abort in the same cycle, as the top does
  abort_in_cycle_ = abort_level_;
  const bool error_now = !in_reset_ && dut_->error_o;
  if (error_now) {
    dut_->abort_i = 1;
    abort_in_cycle_ = true;
    dut_->eval();
  }

  tb::PortSample port;
  sample(port);
  check_cycle(port);
  if (!in_reset_) hbm_->observe(port, cycle_);

  // Record a taken line
  if (line_valid_ && dut_->line_ready_o) {
    if (in_reset_) fail("a line was taken during reset");
    line_valid_ = false;
    next_offer_cycle_ = cycle_ + 1 + traffic_.line_gap;
    if (!abort_in_cycle_) {
      ++lines_accepted_;
      if (!stats_.lines) stats_.first_line_cycle = cycle_;
      stats_.last_line_cycle = cycle_;
      ++stats_.lines;
      if (line_.strb) {
        unissued_[line_.stream].push_back(line_);
        line_taken_cycle_[line_.addr] = cycle_;
        segment_lines_.push_back(line_);
        for (unsigned byte = 0; byte < kLineBytes; ++byte)
          if ((line_.strb >> byte) & 1) expected_bytes_[line_.addr + byte] = line_.data[byte];
      }
      if (line_.close) closing_[line_.stream] = !unissued_[line_.stream].empty();
    }
  }
  if (error_now) abort_level_ = true;

  // Drop the lines without an AW on an abort, as the unit does
  if (abort_in_cycle_) clear_unissued();

  // Clock edge
  dut_->clk_i = 1;
  dut_->eval();
  context_->timeInc(1);
  ++cycle_;
  previous_ = port;
  abort_prev_ = abort_in_cycle_;
  if (!in_reset_) ++cycles_out_of_reset_;
}

void WrBench::check_cycle(const tb::PortSample& port) {
  const std::string when = " in cycle " + std::to_string(cycle_);
  if (in_reset_) {
    if (port.aw_valid || port.w_valid || port.b_ready || dut_->line_ready_o || dut_->error_o)
      fail("an output is active during reset" + when);
    previous_ = tb::PortSample{};
    return;
  }

  // Ready outputs come from registers loaded at the first edge out of reset
  if (cycles_out_of_reset_ == 0 && (port.b_ready || dut_->line_ready_o))
    fail("a ready output is high in the first cycle out of reset" + when);
  if (cycles_out_of_reset_ > 0 && !port.b_ready) fail("BREADY is low" + when);

  // Idle against this cycle's state, before its AW, W and B are counted
  if (dut_->idle_o) check_idle(port, when);

  // Valid held with a stable payload until ready
  if (previous_.rst_n && previous_.aw_valid && !previous_.aw_ready) {
    if (!port.aw_valid || port.aw_id != previous_.aw_id || port.aw_addr != previous_.aw_addr ||
        port.aw_len != previous_.aw_len || port.aw_size != previous_.aw_size ||
        port.aw_burst != previous_.aw_burst)
      fail("AW changed or dropped before AWREADY" + when);
  }
  if (previous_.rst_n && previous_.w_valid && !previous_.w_ready) {
    if (!port.w_valid || port.w_strb != previous_.w_strb || port.w_last != previous_.w_last ||
        port.w_data != previous_.w_data)
      fail("W changed or dropped before WREADY" + when);
  }

  // A newly presented AW
  const bool aw_new = port.aw_valid && !(previous_.rst_n && previous_.aw_valid && !previous_.aw_ready);
  if (aw_new) {
    if (abort_prev_) fail("AW newly asserted in the cycle after abort" + when);
    if (port.aw_size != tb::kSizeBeat || port.aw_burst != tb::kBurstIncr)
      fail("AW size or burst type wrong" + when);
    if (port.aw_addr % kBeatBytes) fail("AW address " + hex(port.aw_addr) + " off a beat" + when);
    const uint64_t end = port.aw_addr + uint64_t(port.aw_len + 1) * kBeatBytes;
    if (port.aw_len >= kBurstBeats || (port.aw_addr / kBlockBytes) != ((end - 1) / kBlockBytes))
      fail("AW " + hex(port.aw_addr) + " length " + std::to_string(port.aw_len + 1) + " leaves its 512-byte block" +
           when);
    if (outstanding_.count(port.aw_id)) fail("slot " + std::to_string(port.aw_id) + " reused before its B" + when);
    if (outstanding_.size() >= kSlots) fail("more than 16 writes in flight" + when);
    for (uint64_t line = port.aw_addr / kLineBytes * kLineBytes; line < end; line += kLineBytes) {
      auto taken = line_taken_cycle_.find(line);
      if (taken == line_taken_cycle_.end() || taken->second >= cycle_)
        fail("AW " + hex(port.aw_addr) + " presented before line " + hex(line) + " was staged" + when);
    }
    for (unsigned stream = 0; stream < kStreams; ++stream) {
      auto& lines = unissued_[stream];
      auto covered = [&](const Line& line) { return line.addr < end && line.addr + kLineBytes > port.aw_addr; };
      lines.erase(std::remove_if(lines.begin(), lines.end(), covered), lines.end());
      if (lines.empty()) closing_[stream] = false;
    }
    outstanding_[port.aw_id] = cycle_;
    stats_.most_in_flight = std::max(stats_.most_in_flight, unsigned(outstanding_.size()));
    aw_bursts_.push_back({port.aw_addr, port.aw_len});
    w_owed_.push_back(port.aw_len);
    ++aw_presented_;
    ++stats_.bursts;
  }

  // W beats in AW order
  if (port.w_valid && port.w_ready) {
    if (!port.w_strb) fail("W beat without a strobed byte" + when);
    if (w_owed_.empty()) fail("W beat without a presented AW" + when);
    const bool last = w_beat_in_burst_ == w_owed_.front();
    if (port.w_last != last)
      fail("WLAST " + std::to_string(port.w_last) + " on beat " + std::to_string(w_beat_in_burst_) +
           " of a burst of " + std::to_string(w_owed_.front() + 1) + when);
    if (last) {
      w_owed_.pop_front();
      w_beat_in_burst_ = 0;
    } else {
      ++w_beat_in_burst_;
    }
    if (!stats_.w_beats) stats_.first_w_cycle = cycle_;
    stats_.last_w_cycle = cycle_;
    ++stats_.w_beats;
    stats_.w_bytes += count_bits(port.w_strb);
  }

  // B responses and the error flag
  const bool b_fire = port.b_valid && port.b_ready;
  if (b_fire) {
    auto found = outstanding_.find(port.b_id);
    if (found == outstanding_.end()) fail("B for slot " + std::to_string(port.b_id) + " not in flight" + when);
    aw_to_b_sum_ += double(cycle_ - found->second);
    ++aw_to_b_count_;
    outstanding_.erase(found);
    stats_.last_b_cycle = cycle_;
    const bool bad = port.b_resp != tb::kRespOkay;
    if (bool(dut_->error_o) != bad) fail("error_o does not follow BRESP" + when);
    if (bad) {
      error_seen_ = true;
      ++errors_flagged_;
    }
  } else if (dut_->error_o) {
    fail("error_o without a B handshake" + when);
  }
}

void WrBench::check_idle(const tb::PortSample& port, const std::string& when) const {
  if (port.aw_valid || port.w_valid) fail("idle_o high with an AW or W beat presented" + when);
  if (!w_owed_.empty()) fail("idle_o high with W beats still owed" + when);
  if (!outstanding_.empty())
    fail("idle_o high with " + std::to_string(outstanding_.size()) + " writes awaiting B" + when);
  for (unsigned stream = 0; stream < kStreams; ++stream) {
    const auto& lines = unissued_[stream];
    if (lines.empty()) continue;
    const std::string staged = std::to_string(lines.size()) + " lines of stream " + std::to_string(stream);
    if (closing_[stream]) fail("idle_o high with " + staged + " staged after its close" + when);
    if (!could_grow(lines)) fail("idle_o high with " + staged + " staged that form a burst" + when);
  }
}

RunStats WrBench::run(const Traffic& traffic, uint64_t limit) {
  set_traffic(traffic);
  const uint64_t end = cycle_ + limit;
  uint64_t quiet = 0;
  while (true) {
    if (abort_level_) discard_stimulus();
    const bool done = queued() == 0 && idle() && hbm_->writes_outstanding() == 0 && hbm_->unmatched_w_beats() == 0;
    quiet = done ? quiet + 1 : 0;
    if (quiet >= 4) {
      if (!abort_level_) break;
      abort_level_ = false;
      quiet = 0;
    }
    if (cycle_ >= end) fail("run did not finish within " + std::to_string(limit) + " cycles");
    step();
  }
  if (!outstanding_.empty() || !w_owed_.empty()) fail("writes left in flight at the end of a run");
  stats_.mean_aw_to_b = aw_to_b_count_ ? aw_to_b_sum_ / double(aw_to_b_count_) : 0.0;
  return stats_;
}

void WrBench::finish_abort(uint64_t limit) {
  raise_abort();
  discard_stimulus();
  run_until([&] { return !line_valid_ && idle() && hbm_->writes_outstanding() == 0 && hbm_->unmatched_w_beats() == 0; },
            limit, "the abort to end");
  idle_cycles(4);
  drop_abort();
  if (!outstanding_.empty()) fail("writes left in flight after the abort");
}

void WrBench::expected_bursts(std::vector<Burst>& bursts) const {
  // Bursts are the runs of strobed beats inside each block
  std::vector<uint64_t> beats;
  for (const Line& line : segment_lines_) {
    if (line.strb & 0xffff'ffffull) beats.push_back(line.addr);
    if (line.strb >> 32) beats.push_back(line.addr + kBeatBytes);
  }
  std::sort(beats.begin(), beats.end());
  for (size_t index = 0; index < beats.size();) {
    size_t next = index + 1;
    while (next < beats.size() && beats[next] == beats[next - 1] + kBeatBytes &&
           beats[next] / kBlockBytes == beats[index] / kBlockBytes)
      ++next;
    bursts.push_back({beats[index], unsigned(next - index - 1)});
    index = next;
  }
}

void WrBench::check_subset() {
  std::set<uint64_t> seen;
  for (const auto& write : hbm_->byte_writes()) {
    auto found = expected_bytes_.find(write.addr);
    if (found == expected_bytes_.end()) fail("byte " + hex(write.addr) + " written outside the lines sent");
    if (found->second != write.value) fail("byte " + hex(write.addr) + " written with a wrong value");
    if (!seen.insert(write.addr).second) fail("byte " + hex(write.addr) + " written twice");
  }
}

void WrBench::check_written(const std::vector<Line>& lines) const {
  for (const Line& line : lines)
    for (unsigned byte = 0; byte < kLineBytes; ++byte)
      if ((line.strb >> byte) & 1) {
        const uint64_t addr = line.addr + byte;
        if (!store_.written(addr) || store_.read(addr) != line.data[byte])
          fail("byte " + hex(addr) + " of a closed stream is not in memory");
      }
}

void WrBench::check_exact() {
  check_subset();
  std::vector<Burst> expected;
  expected_bursts(expected);
  std::vector<Burst> seen = aw_bursts_;
  std::sort(seen.begin(), seen.end());
  if (seen.size() != expected.size())
    fail("expected " + std::to_string(expected.size()) + " bursts, saw " + std::to_string(seen.size()));
  for (size_t index = 0; index < seen.size(); ++index) {
    if (seen[index].addr != expected[index].addr || seen[index].len != expected[index].len)
      fail("burst " + hex(seen[index].addr) + " of " + std::to_string(seen[index].len + 1) + " beats, expected " +
           hex(expected[index].addr) + " of " + std::to_string(expected[index].len + 1));
  }
  for (const auto& [addr, value] : expected_bytes_) {
    if (!store_.written(addr) || store_.read(addr) != value) fail("memory byte " + hex(addr) + " differs");
  }
  if (hbm_->byte_writes().size() != expected_bytes_.size())
    fail("wrote " + std::to_string(hbm_->byte_writes().size()) + " bytes, expected " +
         std::to_string(expected_bytes_.size()));
}

}  // namespace bp_wr_tb
