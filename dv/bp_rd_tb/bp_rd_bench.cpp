// Read manager unit bench

#include "bp_rd_bench.h"

#include <algorithm>

namespace bp_rd_tb {

namespace {

// Bit positions of the packed read command and beat
constexpr unsigned kReadBuild = 0;
constexpr unsigned kReadResume = 1;
constexpr unsigned kReadChain = 2;
constexpr unsigned kReadSize = 3;
constexpr unsigned kReadTuples = 6;
constexpr unsigned kReadAddr = 38;
constexpr unsigned kBeatLast = 0;
constexpr unsigned kBeatStart = 1;
constexpr unsigned kBeatValid = 5;
constexpr unsigned kBeatData = 9;

template <typename Wide>
void put_bits(Wide& wide, unsigned low, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned position = low + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1)
      wide[position / 32] |= mask;
    else
      wide[position / 32] &= ~mask;
  }
}

template <typename Wide>
uint64_t get_bits(const Wide& wide, unsigned low, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned position = low + bit;
    value |= uint64_t((wide[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

uint64_t page_bytes(unsigned size_code) { return kPageBytes << size_code; }

}  // namespace

BpRdBench::BpRdBench(VerilatedContext* context, uint64_t seed)
    : top_(std::make_unique<Vlhj_bp_rd>(context)), hbm_(memory_, seed), random_(seed) {}

BpRdBench::~BpRdBench() { top_->final(); }

void BpRdBench::fail(const std::string& message) const {
  throw TestFailure(tb::format("cycle %llu: ", (unsigned long long)cycle_) + message);
}

// Hold reset, then check that RREADY rises on the first edge after it
void BpRdBench::reset() {
  hbm_.reset();
  top_->rst_ni = 0;
  top_->clk_i = 0;
  top_->start_i = 0;
  top_->abort_i = 0;
  top_->m_axi_arready_i = 0;
  top_->m_axi_rvalid_i = 0;
  top_->beat_ready_i = 0;
  top_->eval();
  for (unsigned edge = 0; edge < 4; ++edge) {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    if (top_->m_axi_rready_o) fail("RREADY high in reset");
  }
  top_->rst_ni = 1;
  top_->eval();
  rready_due_ = false;
  step();
  rready_due_ = true;
  if (!top_->m_axi_rready_o) fail("RREADY low after the first edge out of reset");
  if (!top_->idle_o) fail("not idle after reset");
}

void BpRdBench::idle_cycles(unsigned cycles) {
  for (unsigned index = 0; index < cycles; ++index) step();
}

PageHeader BpRdBench::read_header(uint64_t page) const {
  uint8_t bytes[16];
  memory_.read_block(page, bytes, sizeof bytes);
  PageHeader header;
  for (unsigned index = 0; index < 8; ++index) header.next |= uint64_t(bytes[index]) << (8 * index);
  for (unsigned index = 0; index < 4; ++index) header.tuples |= uint32_t(bytes[8 + index]) << (8 * index);
  header.partition = uint16_t(bytes[12] | (bytes[13] << 8));
  header.flags = bytes[14];
  header.size_code = bytes[15];
  return header;
}

void BpRdBench::write_header(uint64_t page, const PageHeader& header) {
  uint8_t bytes[16];
  for (unsigned index = 0; index < 8; ++index) bytes[index] = uint8_t(header.next >> (8 * index));
  for (unsigned index = 0; index < 4; ++index) bytes[8 + index] = uint8_t(header.tuples >> (8 * index));
  bytes[12] = uint8_t(header.partition);
  bytes[13] = uint8_t(header.partition >> 8);
  bytes[14] = header.flags;
  bytes[15] = header.size_code;
  memory_.write_block(page, bytes, sizeof bytes);
}

// Walk the chain as the contract describes it
Expectation BpRdBench::expect(const ReadCommand& command, const ResumePoint& resume) const {
  Expectation expected;
  const uint64_t tuple_bytes = 8ull << command.size;
  if (!command.chain) {
    expected.segments.push_back({command.addr, command.tuples});
    return expected;
  }

  const uint64_t capacity_of_round = 32768ull >> command.size;
  uint64_t page = command.resume ? resume.page : command.addr;
  uint64_t index = command.resume ? resume.index : 0;
  uint64_t remaining = command.tuples;
  uint64_t to_resume = capacity_of_round;
  if (command.resume && !resume.valid) throw TestFailure("resumed read without a resume point");

  for (;;) {
    expected.header_pages.push_back(page);
    const PageHeader header = read_header(page);
    bool bad = header.tuples <= index;
    if (header.size_code > 4) {
      bad = true;
    } else {
      const uint64_t page_capacity = (page_bytes(header.size_code) - 64) / tuple_bytes;
      if (header.tuples > page_capacity) bad = true;
      if (page + page_bytes(header.size_code) > kAddressLimit) bad = true;
    }
    const uint64_t available = bad ? 0 : header.tuples - index;
    const bool more = remaining > available;
    if (more && ((header.next % kPageBytes) != 0 || header.next >= kAddressLimit || (header.flags & 1))) bad = true;
    if (bad) {
      expected.chain_error = true;
      return expected;
    }

    const uint64_t taken = more ? available : remaining;
    expected.segments.push_back({page + 64 + index * tuple_bytes, taken});
    if (command.build && !expected.records) {
      if (to_resume < taken) {
        expected.records = true;
        expected.record_page = page;
        expected.record_index = index + to_resume;
      } else {
        to_resume -= taken;
      }
    }
    if (!more) return expected;
    remaining -= available;
    page = header.next;
    index = 0;
  }
}

// One clock cycle, with the top level's error path around the unit
void BpRdBench::step() {
  const tb::HbmDrive drive = hbm_.drive(cycle_);
  top_->m_axi_arready_i = drive.ar_ready;
  top_->m_axi_rvalid_i = drive.r_valid;
  top_->m_axi_rid_i = drive.r_id;
  top_->m_axi_rresp_i = drive.r_resp;
  top_->m_axi_rlast_i = drive.r_last;
  for (unsigned word = 0; word < 8; ++word) top_->m_axi_rdata_i[word] = drive.r_data[word];
  top_->beat_ready_i = random_.chance(beat_ready_);
  top_->start_i = start_;
  for (unsigned word = 0; word < 3; ++word) top_->read_i[word] = 0;
  put_bits(top_->read_i, kReadBuild, 1, command_.build);
  put_bits(top_->read_i, kReadResume, 1, command_.resume);
  put_bits(top_->read_i, kReadChain, 1, command_.chain);
  put_bits(top_->read_i, kReadSize, 3, command_.size);
  put_bits(top_->read_i, kReadTuples, 32, command_.tuples);
  put_bits(top_->read_i, kReadAddr, 48, command_.addr);
  top_->abort_i = abort_;
  top_->clk_i = 0;
  top_->eval();
  if (top_->error_o || top_->chain_error_o) {
    top_->abort_i = 1;
    top_->eval();
  }

  tb::PortSample sample;
  sample.rst_n = top_->rst_ni;
  sample.ar_valid = top_->m_axi_arvalid_o;
  sample.ar_ready = top_->m_axi_arready_i;
  sample.ar_id = top_->m_axi_arid_o;
  sample.ar_len = top_->m_axi_arlen_o;
  sample.ar_size = top_->m_axi_arsize_o;
  sample.ar_burst = top_->m_axi_arburst_o;
  sample.ar_addr = top_->m_axi_araddr_o;
  sample.r_valid = top_->m_axi_rvalid_i;
  sample.r_ready = top_->m_axi_rready_o;
  sample.r_last = top_->m_axi_rlast_i;
  sample.r_id = top_->m_axi_rid_i;
  sample.r_resp = top_->m_axi_rresp_i;

  if (top_->abort_i && !stopped_) {
    stopped_ = true;
    stop_cycle_ = cycle_;
  }
  if (top_->error_o) abort_ = true;
  if (top_->chain_error_o) abort_ = true;
  step_error_ = top_->error_o;
  step_chain_error_ = top_->chain_error_o;
  step_idle_ = top_->idle_o;

  // Check the address channel
  const bool accepted_error = sample.r_valid && sample.r_ready && sample.r_resp != tb::kRespOkay;
  if (bool(top_->error_o) != accepted_error) fail("error_o differs from an accepted error response");
  if (!sample.r_ready && rready_due_) fail("RREADY low out of reset");
  if (ar_held_ && (!sample.ar_valid || sample.ar_addr != ar_held_addr_ || sample.ar_id != ar_held_id_ ||
                   sample.ar_len != ar_held_len_))
    fail("address request changed before ARREADY");
  const bool fresh = sample.ar_valid && (!previous_arvalid_ || previous_handshake_);
  if (fresh && stopped_ && cycle_ > stop_cycle_) fail("ARVALID newly asserted after the stop");
  if (fresh) result_.last_fresh_ar_cycle = cycle_;
  if (sample.ar_valid && sample.ar_id == kHeaderId && outstanding_[kHeaderId] != 0)
    fail(tb::format("header read at %s presented while a header burst is outstanding",
                    tb::hex(sample.ar_addr).c_str()));
  if (sample.ar_valid && sample.ar_ready) check_ar(sample);
  ar_held_ = sample.ar_valid && !sample.ar_ready;
  ar_held_addr_ = sample.ar_addr;
  ar_held_id_ = sample.ar_id;
  ar_held_len_ = sample.ar_len;
  previous_arvalid_ = sample.ar_valid;
  previous_handshake_ = sample.ar_valid && sample.ar_ready;

  // Time each header request from the arrival of the header before it
  if (sample.r_valid && sample.r_ready && sample.r_id == kHeaderId && header_first_beat_) {
    header_arrival_ = cycle_;
    ++header_arrivals_;
    if (expected_ && header_arrivals_ == expected_->header_pages.size()) result_.last_header_cycle = cycle_;
  }
  if (sample.r_valid && sample.r_ready && sample.r_id == kHeaderId) header_first_beat_ = sample.r_last;
  if (sample.ar_valid && sample.ar_ready && sample.ar_id == kHeaderId && header_next_ > 1)
    result_.header_gap = std::max(result_.header_gap, cycle_ - header_arrival_);

  // Check that a malformed header is found in the fourth cycle after its first beat
  if (top_->chain_error_o) {
    result_.chain_error_cycle = cycle_;
    if (cycle_ != header_arrival_ + 4)
      fail(tb::format("chain error %llu cycles after the header's first beat, expected 4",
                      (unsigned long long)(cycle_ - header_arrival_)));
  }

  // Track bursts by ID
  if (sample.r_valid && sample.r_ready) {
    if (outstanding_[sample.r_id] == 0) fail(tb::format("R beat for ID %u with no burst", sample.r_id));
    if (sample.r_last) --outstanding_[sample.r_id];
  }

  // Check the beats
  if (top_->beat_valid_o && stopped_ && cycle_ > stop_cycle_) fail("beat offered after the stop");
  if (top_->beat_valid_o && top_->beat_ready_i) check_beat();

  hbm_.observe(sample, cycle_);
  top_->clk_i = 1;
  top_->eval();
  ++cycle_;
}

void BpRdBench::check_ar(const tb::PortSample& sample) {
  if (sample.ar_size != tb::kSizeBeat || sample.ar_burst != tb::kBurstIncr) fail("AR size or burst type wrong");
  const unsigned beats = unsigned(sample.ar_len) + 1;
  if (sample.ar_id == kHeaderId) {
    if (sample.ar_len != 1) fail("header read is not two beats");
    if (header_next_ >= expected_->header_pages.size())
      fail(tb::format("header read at %s that the chain does not reach", tb::hex(sample.ar_addr).c_str()));
    if (sample.ar_addr != expected_->header_pages[header_next_])
      fail(tb::format("header read at %s, expected %s", tb::hex(sample.ar_addr).c_str(),
                      tb::hex(expected_->header_pages[header_next_]).c_str()));
    ++header_next_;
  } else {
    if (outstanding_[sample.ar_id] != 0) fail(tb::format("body ID %u reused while in flight", sample.ar_id));
    if (beats > 16) fail("burst longer than 16 beats");
    if ((sample.ar_addr % 512) + beats * 32 > 512) fail("burst crosses 512 bytes");
    for (unsigned beat = 0; beat < beats; ++beat) {
      const uint64_t addr = sample.ar_addr + beat * 32;
      if (body_next_ >= body_beats_.size() || body_beats_[body_next_] != addr)
        fail(tb::format("body beat %s read out of order or outside the input", tb::hex(addr).c_str()));
      ++body_next_;
    }
  }
  ++outstanding_[sample.ar_id];
}

void BpRdBench::check_beat() {
  OutBeat beat;
  for (unsigned lane = 0; lane < kLanes; ++lane) beat.lanes[lane] = get_bits(top_->beat_o, kBeatData + 64 * lane, 64);
  beat.lane_valid = unsigned(get_bits(top_->beat_o, kBeatValid, 4));
  beat.tuple_start = unsigned(get_bits(top_->beat_o, kBeatStart, 4));
  beat.last = get_bits(top_->beat_o, kBeatLast, 1);

  if (out_next_ >= out_expected_.size()) fail("beat beyond the expected stream");
  const OutBeat& want = out_expected_[out_next_];
  if (beat.lane_valid != want.lane_valid || beat.tuple_start != want.tuple_start || beat.last != want.last)
    fail(tb::format("beat %zu: valid %x start %x last %d, expected %x %x %d", out_next_, beat.lane_valid,
                    beat.tuple_start, beat.last, want.lane_valid, want.tuple_start, want.last));
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    if (!((want.lane_valid >> lane) & 1)) continue;
    if (beat.lanes[lane] != want.lanes[lane])
      fail(tb::format("beat %zu lane %u: %s, expected %s", out_next_, lane, tb::hex(beat.lanes[lane]).c_str(),
                      tb::hex(want.lanes[lane]).c_str()));
  }
  if (out_next_ == 0) result_.first_beat_cycle = cycle_;
  result_.last_beat_cycle = cycle_;
  ++out_next_;
}

RunResult BpRdBench::run(const ReadCommand& command, const Expectation& expected, const RunOptions& options) {
  const uint64_t tuple_bytes = 8ull << command.size;
  const unsigned lanes_per_tuple = unsigned(tuple_bytes / 8);

  // Lay out the memory beats and output beats of every segment
  expected_ = &expected;
  body_beats_.clear();
  out_expected_.clear();
  for (size_t number = 0; number < expected.segments.size(); ++number) {
    const Segment& segment = expected.segments[number];
    const uint64_t end = segment.addr + segment.tuples * tuple_bytes;
    for (uint64_t beat = segment.addr & ~31ull; beat < end; beat += 32) body_beats_.push_back(beat);
    const uint64_t lanes = segment.tuples * lanes_per_tuple;
    for (uint64_t first = 0; first < lanes; first += kLanes) {
      OutBeat beat{};
      for (unsigned lane = 0; lane < kLanes && first + lane < lanes; ++lane) {
        uint8_t bytes[8];
        memory_.read_block(segment.addr + (first + lane) * 8, bytes, 8);
        for (unsigned byte = 0; byte < 8; ++byte) beat.lanes[lane] |= uint64_t(bytes[byte]) << (8 * byte);
        beat.lane_valid |= 1u << lane;
        if ((first + lane) % lanes_per_tuple == 0) beat.tuple_start |= 1u << lane;
      }
      beat.last = !expected.chain_error && number + 1 == expected.segments.size() && first + kLanes >= lanes;
      out_expected_.push_back(beat);
    }
  }
  body_next_ = 0;
  header_next_ = 0;
  header_arrivals_ = 0;
  out_next_ = 0;
  stopped_ = false;
  abort_ = false;
  beat_ready_ = options.beat_ready;
  result_ = RunResult{};
  result_.start_cycle = cycle_;
  for (auto& count : outstanding_) count = 0;

  // Start the read
  if (!step_idle_) fail("read started while not idle");
  const uint64_t start_cycle = cycle_;
  start_ = true;
  command_ = command;
  step();
  start_ = false;
  command_ = ReadCommand{};

  // Run until idle with nothing in flight
  unsigned chain_errors = 0;
  bool chain_error_previous = false;
  for (;;) {
    if (options.abort_cycle && cycle_ == start_cycle + options.abort_cycle) {
      abort_ = true;
      result_.aborted = true;
    }
    step();
    if (step_error_) result_.read_error = true;
    if (step_chain_error_) {
      if (chain_error_previous) fail("chain error longer than one cycle");
      ++chain_errors;
    }
    chain_error_previous = step_chain_error_;
    if (step_idle_ && hbm_.reads_outstanding() == 0 && cycle_ > start_cycle + 2) break;
    if (cycle_ - start_cycle > options.limit) fail("read did not finish within the cycle limit");
  }
  abort_ = false;
  step();
  if (!step_idle_) fail("idle dropped with no read");

  // Check the whole read
  result_.cycles = cycle_ - start_cycle;
  result_.beats = out_next_;
  result_.chain_error = chain_errors != 0;
  if (chain_errors > 1) fail("more than one chain error");
  if (result_.chain_error != expected.chain_error)
    fail(expected.chain_error ? "expected a chain error" : "unexpected chain error");
  if (result_.read_error != options.expect_read_error)
    fail(options.expect_read_error ? "expected a read error" : "unexpected read error");
  for (unsigned id = 0; id < 16; ++id)
    if (outstanding_[id] != 0) fail(tb::format("ID %u still has a burst", id));
  const bool complete = !result_.aborted && !result_.read_error && !result_.chain_error;
  if (complete) {
    if (out_next_ != out_expected_.size())
      fail(tb::format("%zu of %zu beats delivered", out_next_, out_expected_.size()));
    if (body_next_ != body_beats_.size())
      fail(tb::format("%zu of %zu body beats read", body_next_, body_beats_.size()));
  }
  if (!result_.aborted && !result_.read_error && header_next_ != expected.header_pages.size())
    fail(tb::format("%zu of %zu headers read", header_next_, expected.header_pages.size()));
  tb::progress(tb::format("read done: %zu beats, %zu body beats, %zu headers, %llu cycles, header gap %llu%s%s%s",
                          out_next_, body_next_, header_next_, (unsigned long long)result_.cycles,
                          (unsigned long long)result_.header_gap,
                          result_.chain_error ? ", chain error" : "", result_.read_error ? ", read error" : "",
                          result_.aborted ? ", aborted" : ""));
  expected_ = nullptr;
  return result_;
}

}  // namespace bp_rd_tb
