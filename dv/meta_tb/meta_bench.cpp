// Metadata unit bench

#include "meta_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <map>

#include "Vlhj_meta_tb_top.h"
#include "verilated.h"

namespace meta_tb {

namespace {

constexpr unsigned kOffsetEntries = 16;
constexpr unsigned kDirectoryEntries = 4;
constexpr unsigned kHistLatency = 6;
constexpr unsigned kHistDepth = 8;
constexpr unsigned kStateLatency = 3;
constexpr unsigned kStateDepth = 4;
constexpr uint64_t kCycleLimit = 400000;
constexpr unsigned kPageShift = 12;

void put(std::array<uint8_t, 64>& bytes, unsigned offset, unsigned size, uint64_t value) {
  for (unsigned index = 0; index < size; ++index) bytes[offset + index] = uint8_t(value >> (8 * index));
}

uint64_t strobe_of(unsigned first_byte, unsigned bytes) {
  uint64_t mask = 0;
  for (unsigned index = first_byte; index < first_byte + bytes; ++index) mask |= uint64_t(1) << index;
  return mask;
}

}  // namespace

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

MetaBench::MetaBench(VerilatedContext* context, uint64_t seed)
    : top_(new Vlhj_meta_tb_top(context)), context_(context), random_(seed) {
  context_->fatalOnError(false);
}

MetaBench::~MetaBench() { top_->final(); }

void MetaBench::fail(const std::string& message) const {
  throw TestFailure("cycle " + std::to_string(cycle_) + ": " + message);
}

void MetaBench::eval_low() {
  top_->clk_i = 0;
  top_->eval();
}

void MetaBench::eval_high() {
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;
  if (context_->gotError()) fail("an RTL assertion failed (message above)");
}

void MetaBench::step() {
  eval_low();
  eval_high();
}

// Hold every input at rest and apply reset
void MetaBench::reset(unsigned cycles) {
  top_->rst_ni = 0;
  top_->offset_phase_i = kPhaseIdle;
  top_->page_phase_i = kPhaseIdle;
  top_->offset_phase_start_i = 0;
  top_->page_phase_start_i = 0;
  top_->offset_abort_i = 0;
  top_->page_abort_i = 0;
  top_->offset_req_ready_i = 0;
  top_->offset_rsp_valid_i = 0;
  top_->offset_wr_ready_i = 0;
  top_->offset_writes_idle_i = 1;
  top_->state_req_ready_i = 0;
  top_->state_rsp_valid_i = 0;
  top_->close_valid_i = 0;
  top_->line_valid_i = 0;
  top_->line_ready_i = 0;
  top_->page_wr_ready_i = 0;
  top_->page_writes_idle_i = 1;
  for (unsigned index = 0; index < cycles; ++index) step();
  top_->rst_ni = 1;
  step();
}

void MetaBench::idle_cycles(unsigned cycles) {
  for (unsigned index = 0; index < cycles; ++index) step();
}

Line MetaBench::offset_write() const {
  Line line;
  line.addr = top_->offset_wr_addr_o;
  line.strb = top_->offset_wr_strb_o;
  std::memcpy(line.bytes.data(), top_->offset_wr_data_o.data(), 64);
  return line;
}

Line MetaBench::page_write() const {
  Line line;
  line.addr = top_->page_wr_addr_o;
  line.strb = top_->page_wr_strb_o;
  std::memcpy(line.bytes.data(), top_->page_wr_data_o.data(), 64);
  return line;
}

// Compare the strobe and every strobed byte
void MetaBench::expect_line(const Line& seen, const Line& expected, const char* what) const {
  if (seen.addr != expected.addr)
    fail(std::string(what) + ": address " + hex(seen.addr) + ", expected " + hex(expected.addr));
  if (seen.strb != expected.strb)
    fail(std::string(what) + " at " + hex(seen.addr) + ": strobe " + hex(seen.strb) + ", expected " +
         hex(expected.strb));
  for (unsigned index = 0; index < 64; ++index) {
    if (!((expected.strb >> index) & 1)) continue;
    if (seen.bytes[index] != expected.bytes[index])
      fail(std::string(what) + " at " + hex(seen.addr) + ": byte " + std::to_string(index) + " is " +
           hex(seen.bytes[index]) + ", expected " + hex(expected.bytes[index]));
  }
}

// Lay out a page header as the interface specification gives it
Line MetaBench::header_line(const Close& close, bool last, unsigned page_code) const {
  Line line;
  line.addr = close.page << kPageShift;
  line.strb = ~uint64_t(0);
  put(line.bytes, 0, 8, close.next << kPageShift);
  put(line.bytes, 8, 4, close.tuples);
  put(line.bytes, 12, 2, close.part);
  put(line.bytes, 14, 1, last ? 1 : 0);
  put(line.bytes, 15, 1, page_code);
  return line;
}

// Hand out distinct random pages below 2^48
uint64_t MetaBench::take_page() {
  ++page_serial_;
  return ((random_.next() & 0xffffull) << 16) | (page_serial_ & 0xffff);
}

OffsetStats MetaBench::run_offsets(const OffsetJob& job) {
  const unsigned partitions = 1u << job.bits;
  if (job.ends.size() != partitions) fail("test setup: end offsets do not match the partitions");

  // Expected lines of both arrays
  const uint64_t array_bytes = std::max<uint64_t>(64, 4ull * partitions);
  std::map<uint64_t, Line> expected;
  for (unsigned part = 0; part < partitions; ++part) {
    const uint32_t count = job.ends[part] - (part ? job.ends[part - 1] : 0);
    for (int array = 0; array < 2; ++array) {
      const uint64_t addr = job.meta_addr + array * array_bytes + 4ull * part;
      Line& line = expected[addr & ~63ull];
      line.addr = addr & ~63ull;
      line.strb |= strobe_of(addr & 63, 4);
      put(line.bytes, addr & 63, 4, array ? job.ends[part] : count);
    }
  }

  // Load the job fields a cycle before the phase starts, as the fetch does
  top_->part_bits_i = job.bits;
  top_->meta_addr_i = job.meta_addr;
  top_->page_size_i = 0;

  // Withdraw a response that an aborted job left offered, because hist has none between jobs
  top_->offset_rsp_valid_i = 0;
  step();

  OffsetStats stats;
  std::deque<Response> responses;
  std::deque<unsigned> stage;
  std::deque<uint64_t> bresp;
  std::map<uint64_t, bool> written;
  unsigned outstanding = 0;
  bool ready = true;
  unsigned next_request = 0;
  bool offered = false;
  Line offered_line;
  unsigned dones = 0;
  bool idle_before = false;

  // Start the phase
  top_->offset_phase_i = kPhaseMeta;
  top_->offset_phase_start_i = 1;
  stats.start_cycle = cycle_;
  const uint64_t limit = cycle_ + kCycleLimit;
  bool first = true;

  while (true) {
    if (cycle_ > limit) fail("no done pulse within " + std::to_string(kCycleLimit) + " cycles");
    if (!first) top_->offset_phase_start_i = 0;
    first = false;

    // Drive hist and flush
    top_->offset_req_ready_i = ready && !random_.chance(job.response_gap);
    const bool response_ready = !responses.empty() && responses.front().ready_cycle <= cycle_;
    top_->offset_rsp_valid_i = response_ready;
    top_->offset_rsp_i = response_ready ? responses.front().value : 0;
    top_->offset_wr_ready_i = stage.size() < kStageDepth && random_.chance(job.write_ready);
    const bool writes_idle = stage.empty() && bresp.empty();
    top_->offset_writes_idle_i = writes_idle;
    eval_low();

    // Requests come in partition order
    if (top_->offset_req_valid_o && top_->offset_req_ready_i) {
      if (next_request >= partitions) fail("request beyond the last partition");
      if (top_->offset_req_part_o != next_request)
        fail("request for partition " + std::to_string(top_->offset_req_part_o) + ", expected " +
             std::to_string(next_request));
      responses.push_back({cycle_ + kHistLatency + random_.below(job.extra_latency + 1), job.ends[next_request]});
      for (size_t index = responses.size() - 1; index > 0; --index)
        responses[index].ready_cycle = std::max(responses[index].ready_cycle, responses[index - 1].ready_cycle);
      ++next_request;
      ++outstanding;
    }
    if (response_ready && !top_->offset_rsp_ready_o) ++stats.response_stalls;
    if (response_ready && top_->offset_rsp_ready_o) {
      responses.pop_front();
      --outstanding;
    }

    // A line presented and not taken stays with the same contents
    const Line line = offset_write();
    if (offered) {
      if (!top_->offset_wr_valid_o) fail("metadata write withdrawn before it was taken");
      if (line.addr != offered_line.addr || line.strb != offered_line.strb || line.bytes != offered_line.bytes)
        fail("metadata write changed before it was taken");
    }
    offered = top_->offset_wr_valid_o && !top_->offset_wr_ready_i;
    offered_line = line;

    // Check each write against the arrays
    if (top_->offset_wr_valid_o && top_->offset_wr_ready_i) {
      auto found = expected.find(line.addr);
      if (found == expected.end()) fail("write to " + hex(line.addr) + ", outside both arrays");
      if (written[line.addr]) fail("second write to " + hex(line.addr));
      expect_line(line, found->second, "metadata line");
      written[line.addr] = true;
      if (!stats.writes) stats.first_write_cycle = cycle_;
      stats.last_write_cycle = cycle_;
      ++stats.writes;
      stage.push_back(2);
      if (job.abort_after_writes >= 0 && int64_t(stats.writes) == job.abort_after_writes) {
        eval_high();
        top_->offset_abort_i = 1;
        top_->offset_phase_i = kPhaseAbort;
        step();
        top_->offset_abort_i = 0;
        idle_cycles(4);
        top_->offset_phase_i = kPhaseIdle;
        for (unsigned wait = 0; !top_->offset_idle_o; ++wait) {
          if (wait > 8) fail("not idle 8 cycles after the abort");
          step();
        }
        if (top_->offset_done_o) fail("done pulse after an abort");
        return stats;
      }
    }

    // Done comes once, after every line and every response
    if (top_->offset_done_o) {
      ++dones;
      if (!idle_before) fail("done pulse while a write was outstanding");
      if (written.size() != expected.size())
        fail("done pulse after " + std::to_string(written.size()) + " of " + std::to_string(expected.size()) +
             " lines");
      stats.done_cycle = cycle_;
    }
    idle_before = writes_idle;

    // Drain the staging ring at one beat a cycle and return responses after the latency
    if (!stage.empty() && --stage.front() == 0) {
      stage.pop_front();
      bresp.push_back(cycle_ + job.response_latency);
    }
    while (!bresp.empty() && bresp.front() <= cycle_) bresp.pop_front();
    ready = outstanding < kHistDepth;
    eval_high();
    if (dones) break;
  }

  // The unit goes idle and stays quiet
  top_->offset_phase_i = kPhaseIdle;
  for (unsigned index = 0; index < 8; ++index) {
    eval_low();
    if (top_->offset_done_o) fail("second done pulse");
    if (top_->offset_wr_valid_o || top_->offset_req_valid_o) fail("request after the done pulse");
    eval_high();
  }
  if (!top_->offset_idle_o) fail("not idle after the done pulse");
  return stats;
}

PagedStats MetaBench::run_paged(const PagedJob& job, const RingScript& script) {
  const unsigned partitions = 1u << job.bits;
  const unsigned page_lines = 64u << job.page_code;
  top_->part_bits_i = job.bits;
  top_->meta_addr_i = job.meta_addr;
  top_->page_size_i = job.page_code;

  PagedStats stats;
  std::vector<PartitionPages> pages(partitions);
  std::deque<StageEntry> stage;
  std::deque<size_t> stage_serials;
  std::deque<AddressRequest> addresses;
  std::deque<Close> headers;
  std::deque<uint64_t> bresp;
  std::deque<Response> states;
  std::vector<Line> meta_writes;
  std::vector<bool> meta_headers;
  size_t meta_next = 0;
  size_t next_line = 0;
  size_t lines_staged = 0;
  size_t stage_serial = 0;
  bool fill_valid = false;
  bool kept_place = false;
  uint64_t pending_before = 0;
  bool offered = false;
  Line offered_line;
  unsigned next_state = 0;
  unsigned dones = 0;
  bool idle_before = false;
  bool in_meta = false;
  uint64_t settle_start = 0;
  Phase phase = kPhaseScatter;
  bool start_pulse = false;

  // Scripted ring and write channel
  int script_step = 0;
  bool ring_blocked = false;
  bool writes_stalled = false;
  unsigned writes_allowed = 0;
  size_t staged_at_release = 0;

  top_->page_phase_i = phase;
  const uint64_t limit = cycle_ + kCycleLimit;

  while (true) {
    if (cycle_ > limit)
      fail("paged job did not finish within " + std::to_string(kCycleLimit) + " cycles: " +
           std::to_string(next_line) + " of " + std::to_string(job.lines.size()) + " lines presented, " +
           std::to_string(stage.size()) + " staged, " + std::to_string(addresses.size()) + " waiting for an address, " +
           std::to_string(headers.size()) + " headers waiting, " + std::to_string(meta_next) + " of " +
           std::to_string(meta_writes.size()) + " metadata writes");
    top_->page_phase_start_i = start_pulse;
    start_pulse = false;

    // Advance the script
    if (script.enabled) {
      if (script_step == 0 && lines_staged >= script.empty_after_lines) {
        script_step = 1;
        ring_blocked = true;
      } else if (script_step == 1 && addresses.size() >= script.refill_after_staged && fill_valid) {
        script_step = 2;
        ring_blocked = false;
        writes_stalled = true;
      } else if (script_step == 2 && addresses.empty()) {
        script_step = 3;
        writes_allowed = script.write_stall_entries;
        staged_at_release = lines_staged;
      } else if (script_step == 3 && writes_allowed == 0 && addresses.empty() && lines_staged > staged_at_release) {
        script_step = 4;
        writes_stalled = false;
      }
    }

    // Drive fill, flush and hist as the top level connects them
    const bool flush_ready = stage.size() < kStageDepth;
    const bool hold = top_->hold_lines_o;
    const bool presented = fill_valid && !hold;
    if (kept_place && hold) fail("lines held while a presented line waited for flush");
    if (hold && pending_before == 0 && !in_meta) fail("lines held with no page header waiting");
    top_->line_valid_i = fill_valid;
    top_->line_ready_i = flush_ready;
    top_->page_wr_ready_i = flush_ready && !presented;
    top_->page_writes_idle_i = stage.empty() && bresp.empty() && addresses.empty();

    // The oldest line takes its address, a page if it needs one, and closes the full page
    bool go = false;
    bool need_page = false;
    bool closes = false;
    Close close;
    if (!addresses.empty() && addresses.front().ready_cycle <= cycle_) {
      const AddressRequest& request = addresses.front();
      const PartitionPages& state = pages[request.line.part];
      need_page = !state.has_page || state.line == page_lines;
      closes = need_page && state.has_page;
      const bool usable = !need_page || !ring_blocked;
      go = usable && (!closes || top_->close_ready_o);
      if (usable && closes && !top_->close_ready_o) ++stats.close_stall_cycles;
      if (closes) close = {state.page, 0, state.page_tuples, request.line.part};
    }
    uint64_t new_page = 0;
    if (go && need_page) new_page = take_page();
    close.next = new_page;
    top_->close_valid_i = go && closes;
    top_->close_page_i = close.page;
    top_->close_next_i = close.next;
    top_->close_tuples_i = close.tuples;
    top_->close_part_i = close.part;

    // Hist answers chain reads in order
    top_->state_req_ready_i = in_meta && states.size() < kStateDepth && !random_.chance(job.state_gap);
    const bool state_ready = !states.empty() && states.front().ready_cycle <= cycle_;
    top_->state_rsp_valid_i = state_ready;
    if (state_ready) {
      const PartitionPages& state = pages[states.front().value];
      top_->state_has_page_i = state.has_page;
      top_->state_page_i = state.page;
      top_->state_line_i = state.line;
      top_->state_first_i = state.first;
      top_->state_pages_i = state.pages;
      top_->state_page_tuples_i = state.page_tuples;
      top_->state_tuples_i = state.tuples;
    }
    eval_low();

    // Count the pending headers as the unit saw them at the start of the cycle
    pending_before = headers.size();
    if (top_->hold_lines_o && fill_valid) ++stats.lines_held_cycles;
    stats.max_close_count = std::max<unsigned>(stats.max_close_count, top_->close_count_o);
    if (top_->close_count_o > kCloseDepth) fail("closed-page queue count above its depth");

    // A line enters flush
    kept_place = presented && !flush_ready;
    if (presented && flush_ready) {
      if (in_meta) fail("line presented in the metadata phase");
      stage.push_back({true, false, 2});
      stage_serials.push_back(stage_serial);
      addresses.push_back({cycle_ + job.address_latency, stage_serial, job.lines[next_line]});
      ++stage_serial;
      ++next_line;
      ++lines_staged;
      fill_valid = false;
    }

    // A header or directory write enters flush
    const Line line = page_write();
    if (offered) {
      if (!top_->page_wr_valid_o) fail("page write withdrawn before it was taken");
      if (line.addr != offered_line.addr || line.strb != offered_line.strb || line.bytes != offered_line.bytes)
        fail("page write changed before it was taken");
    }
    offered = top_->page_wr_valid_o && !top_->page_wr_ready_i;
    offered_line = line;
    if (top_->page_wr_valid_o && top_->page_wr_ready_i) {
      if (!in_meta) {
        if (headers.empty()) fail("header write " + hex(line.addr) + " with no page closed");
        expect_line(line, header_line(headers.front(), false, job.page_code), "header of a closed page");
        headers.pop_front();
        ++stats.headers;
      } else {
        if (meta_next >= meta_writes.size()) fail("write " + hex(line.addr) + " after the directory");
        const bool header = meta_headers[meta_next];
        expect_line(line, meta_writes[meta_next], header ? "header of a last page" : "directory line");
        if (header)
          ++stats.headers;
        else
          ++stats.directory_lines;
        ++meta_next;
      }
      stage.push_back({false, true, 2});
      stage_serials.push_back(stage_serial++);
    }

    // Hist updates the chain of the line that went
    if (go) {
      const AddressRequest request = addresses.front();
      addresses.pop_front();
      PartitionPages& state = pages[request.line.part];
      if (need_page) {
        ++stats.pages_taken;
        if (closes) {
          headers.push_back(close);
          ++stats.closes;
          ++state.pages;
          state.tuples += request.line.tuples;
        } else {
          state.has_page = true;
          state.first = new_page;
          state.pages = 1;
          state.tuples = request.line.tuples;
        }
        state.page = new_page;
        state.line = 2;
        state.page_tuples = request.line.tuples;
      } else {
        ++state.line;
        state.page_tuples += request.line.tuples;
        state.tuples += request.line.tuples;
      }
      for (size_t index = 0; index < stage.size(); ++index)
        if (stage_serials[index] == request.stage_serial) stage[index].addressed = true;
    }

    // Chain reads
    if (top_->state_req_valid_o && top_->state_req_ready_i) {
      if (!in_meta) fail("chain read outside the metadata phase");
      if (next_state >= partitions) fail("chain read beyond the last partition");
      if (top_->state_req_part_o != next_state)
        fail("chain read of partition " + std::to_string(top_->state_req_part_o) + ", expected " +
             std::to_string(next_state));
      states.push_back({cycle_ + kStateLatency, next_state});
      ++next_state;
    }
    if (state_ready && top_->state_rsp_ready_o) states.pop_front();

    // Done comes once, after the directory and every response
    if (top_->page_done_o) {
      ++dones;
      if (!in_meta) fail("done pulse outside the metadata phase");
      if (!idle_before) fail("done pulse while a write was outstanding");
      if (meta_next != meta_writes.size())
        fail("done pulse after " + std::to_string(meta_next) + " of " + std::to_string(meta_writes.size()) +
             " metadata writes");
    }
    idle_before = stage.empty() && bresp.empty() && addresses.empty();

    // Write out the oldest staged entry once it has its address
    bool write_beat = !writes_stalled || writes_allowed > 0;
    write_beat = write_beat && random_.chance(job.write_ready);
    if (!stage.empty() && stage.front().addressed && write_beat && --stage.front().beats_left == 0) {
      stage.pop_front();
      stage_serials.pop_front();
      bresp.push_back(cycle_ + job.response_latency);
      if (writes_allowed) --writes_allowed;
    }
    while (!bresp.empty() && bresp.front() <= cycle_) bresp.pop_front();

    // Fill presents its next line and keeps it until flush takes it
    if (!fill_valid && next_line < job.lines.size() && !random_.chance(job.line_gap)) fill_valid = true;

    // Abort in the scatter
    const bool abort_now =
        job.abort_after_lines >= 0 && int64_t(lines_staged) >= job.abort_after_lines && !headers.empty() && !in_meta;
    eval_high();

    if (abort_now) {
      top_->page_abort_i = 1;
      top_->page_phase_i = kPhaseAbort;
      top_->line_valid_i = 0;
      top_->close_valid_i = 0;
      top_->page_wr_ready_i = 1;
      step();
      top_->page_abort_i = 0;
      idle_cycles(4);
      top_->page_phase_i = kPhaseIdle;
      for (unsigned wait = 0; !top_->page_idle_o; ++wait) {
        if (wait > 8) fail("not idle 8 cycles after the abort");
        step();
      }
      if (top_->page_wr_valid_o || top_->hold_lines_o) fail("write or hold after the abort");
      return stats;
    }

    // Settle once every line, header and write is out, then start the metadata phase
    if (!in_meta && next_line == job.lines.size() && !fill_valid && addresses.empty() && headers.empty() &&
        stage.empty()) {
      if (phase == kPhaseScatter) {
        phase = kPhaseSettle;
        settle_start = cycle_;
        top_->page_phase_i = phase;
      } else if (cycle_ >= settle_start + 4) {
        if (top_->close_count_o || top_->page_wr_valid_o) fail("header left over at the end of the pass");
        in_meta = true;
        phase = kPhaseMeta;
        top_->page_phase_i = phase;
        start_pulse = true;
        for (unsigned part = 0; part < partitions; ++part) {
          const PartitionPages& state = pages[part];
          if (state.has_page) {
            meta_writes.push_back(header_line({state.page, 0, state.page_tuples, part}, true, job.page_code));
            meta_headers.push_back(true);
          }
          if (part % kDirectoryEntries == kDirectoryEntries - 1 || part == partitions - 1) {
            Line directory;
            const unsigned first_entry = part - part % kDirectoryEntries;
            directory.addr = job.meta_addr + 16ull * first_entry;
            for (unsigned entry = first_entry; entry <= part; ++entry) {
              const unsigned offset = 16 * (entry - first_entry);
              directory.strb |= strobe_of(offset, 16);
              if (pages[entry].has_page) {
                put(directory.bytes, offset, 8, pages[entry].first << kPageShift);
                put(directory.bytes, offset + 8, 4, pages[entry].tuples);
                put(directory.bytes, offset + 12, 4, pages[entry].pages);
              }
            }
            meta_writes.push_back(directory);
            meta_headers.push_back(false);
          }
        }
      }
    }
    if (dones) break;
  }

  // The unit goes idle and stays quiet
  top_->page_phase_i = kPhaseIdle;
  for (unsigned index = 0; index < 8; ++index) {
    eval_low();
    if (top_->page_done_o) fail("second done pulse");
    if (top_->page_wr_valid_o || top_->state_req_valid_o || top_->hold_lines_o) fail("request after the done pulse");
    eval_high();
  }
  if (!top_->page_idle_o) fail("not idle after the done pulse");
  if (script.enabled && script_step != 4) fail("test setup: the ring and write script stopped at step " +
                                               std::to_string(script_step));
  return stats;
}

}  // namespace meta_tb
