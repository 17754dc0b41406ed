// Engine control unit bench

#include "ctrl_bench.h"

#include <algorithm>
#include <cstdio>

#include "Vlhj_bp_ctrl.h"
#include "lhj_bp_regs.h"
#include "verilated.h"

namespace bp_ctrl_tb {

namespace {

// Bits of a wide Verilator signal
template <typename Wide>
uint64_t field(const Wide& wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned index = lsb + bit;
    if ((wide[index / 32] >> (index % 32)) & 1u) value |= 1ull << bit;
  }
  return value;
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof(text), "0x%llx", (unsigned long long)value);
  return text;
}

}  // namespace

const char* phase_name(unsigned phase) {
  static const char* names[] = {"SWEEP", "IDLE",   "FETCH", "VALIDATE", "BUILD",
                                "PROBE", "SETTLE", "FINISH", "ABORT",   "POST"};
  return phase < 10 ? names[phase] : "?";
}

bool ReadCommand::operator==(const ReadCommand& other) const {
  return addr == other.addr && tuples == other.tuples && size == other.size && chain == other.chain &&
         resume == other.resume && build == other.build;
}

std::string ReadCommand::text() const {
  return "{addr " + hex(addr) + ", tuples " + std::to_string(tuples) + ", size " + std::to_string(size) +
         ", chain " + std::to_string(chain) + ", resume " + std::to_string(resume) + ", build " +
         std::to_string(build) + "}";
}

bool RoundSettings::operator==(const RoundSettings& other) const {
  return round == other.round && table_number == other.table_number && defer_addr == other.defer_addr &&
         last_round == other.last_round;
}

std::string RoundSettings::text() const {
  return "{round " + std::to_string(round) + ", table " + std::to_string(table_number) + ", defer " +
         hex(defer_addr) + ", last " + std::to_string(last_round) + "}";
}

std::string Completion::text() const {
  return "{tag " + std::to_string(tag) + ", status " + hex(status) + ", rounds " + std::to_string(rounds) +
         ", count " + std::to_string(count) + "}";
}

std::array<uint32_t, 16> Descriptor::words() const {
  std::array<uint32_t, 16> word = {};
  word[LHJ_BP_DESC_BUILD_ADDR_LO] = uint32_t(build_addr);
  word[LHJ_BP_DESC_BUILD_ADDR_HI] = LHJ_BP_ADDR_HI(build_addr);
  word[LHJ_BP_DESC_PROBE_ADDR_LO] = uint32_t(probe_addr);
  word[LHJ_BP_DESC_PROBE_ADDR_HI] = LHJ_BP_ADDR_HI(probe_addr);
  word[LHJ_BP_DESC_BUILD_COUNT] = build_count;
  word[LHJ_BP_DESC_PROBE_COUNT] = probe_count;
  word[LHJ_BP_DESC_FORMAT] = LHJ_BP_FORMAT_BUILD_SIZE(build_size) | LHJ_BP_FORMAT_PROBE_SIZE(probe_size) |
                             (key_64 ? LHJ_BP_FORMAT_KEY_64 : 0) | (hash_mode ? LHJ_BP_FORMAT_MODE_HASH : 0) |
                             (build_chain ? LHJ_BP_FORMAT_BUILD_CHAIN : 0) |
                             (probe_chain ? LHJ_BP_FORMAT_PROBE_CHAIN : 0) | LHJ_BP_FORMAT_BITS(bits) |
                             LHJ_BP_FORMAT_SHIFT(shift) | (irq ? LHJ_BP_FORMAT_IRQ : 0);
  word[LHJ_BP_DESC_HASH_LO] = uint32_t(hash_const);
  word[LHJ_BP_DESC_HASH_HI] = uint32_t(hash_const >> 32);
  word[LHJ_BP_DESC_OUT_ADDR_LO] = uint32_t(out_addr);
  word[LHJ_BP_DESC_OUT_ADDR_HI] = LHJ_BP_ADDR_HI(out_addr) | LHJ_BP_OUT_HI_TAG(tag);
  word[LHJ_BP_DESC_CAPACITY_LO] = uint32_t(capacity);
  word[LHJ_BP_DESC_CAPACITY_HI] = LHJ_BP_ADDR_HI(capacity);
  word[LHJ_BP_DESC_OVF_ADDR_LO] = uint32_t(ovf_addr);
  word[LHJ_BP_DESC_OVF_ADDR_HI] = LHJ_BP_ADDR_HI(ovf_addr) | LHJ_BP_OVF_HI_LENGTH(ovf_length);
  word[LHJ_BP_DESC_OVF_LENGTH_LO] = uint32_t(ovf_length);
  return word;
}

std::string Descriptor::differences(const Descriptor& other) const {
  std::string text;
  auto compare = [&text](const char* name, uint64_t mine, uint64_t theirs) {
    if (mine != theirs) text += std::string(" ") + name + " " + hex(mine) + " vs " + hex(theirs);
  };
  compare("build_addr", build_addr, other.build_addr);
  compare("probe_addr", probe_addr, other.probe_addr);
  compare("build_count", build_count, other.build_count);
  compare("probe_count", probe_count, other.probe_count);
  compare("build_size", build_size, other.build_size);
  compare("probe_size", probe_size, other.probe_size);
  compare("key_64", key_64, other.key_64);
  compare("hash_mode", hash_mode, other.hash_mode);
  compare("build_chain", build_chain, other.build_chain);
  compare("probe_chain", probe_chain, other.probe_chain);
  compare("bits", bits, other.bits);
  compare("shift", shift, other.shift);
  compare("hash_const", hash_const, other.hash_const);
  compare("out_addr", out_addr, other.out_addr);
  compare("capacity", capacity, other.capacity);
  compare("ovf_addr", ovf_addr, other.ovf_addr);
  compare("ovf_length", ovf_length, other.ovf_length);
  compare("tag", tag, other.tag);
  compare("irq", irq, other.irq);
  return text;
}

CtrlBench::CtrlBench(VerilatedContext* context, uint64_t seed)
    : top_(std::make_unique<Vlhj_bp_ctrl>(context)), random_(seed) {}

CtrlBench::~CtrlBench() { top_->final(); }

void CtrlBench::reset() {
  top_->rst_ni = 0;
  top_->clk_i = 0;
  top_->s_axil_awvalid_i = 0;
  top_->s_axil_wvalid_i = 0;
  top_->s_axil_arvalid_i = 0;
  top_->s_axil_bready_i = 1;
  top_->s_axil_rready_i = 1;
  top_->s_axil_awprot_i = 0;
  top_->s_axil_arprot_i = 0;
  pending_.clear();
  closing_ = false;
  wr_idle_ = true;
  units_idle_ = true;
  result_count_ = 0;
  deferred_count_ = 0;
  for (int step = 0; step < 4; ++step) {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
  }
  top_->clk_i = 0;
  top_->eval();
  top_->rst_ni = 1;
  last_phase_ = kSweep;
  last_abort_ = false;
  std::printf("reset released at cycle %llu\n", (unsigned long long)cycle_);
}

void CtrlBench::idle_cycles(unsigned count) {
  for (unsigned step = 0; step < count; ++step) tick();
}

void CtrlBench::schedule(uint64_t cycle, unsigned what) { pending_.push_back({cycle, what}); }

void CtrlBench::pulse_error(ErrorKind kind, uint64_t cycle) {
  schedule(cycle, kind == kReadError ? kRead : kind == kChainError ? kChain : kWriteErr);
}

unsigned CtrlBench::phase() const { return top_->phase_o; }
bool CtrlBench::abort_out() const { return top_->abort_o; }
bool CtrlBench::irq() const { return top_->irq_o; }

ReadCommand CtrlBench::read_command() const {
  ReadCommand command;
  command.build = field(top_->read_o, 0, 1);
  command.resume = field(top_->read_o, 1, 1);
  command.chain = field(top_->read_o, 2, 1);
  command.size = field(top_->read_o, 3, 3);
  command.tuples = field(top_->read_o, 6, 32);
  command.addr = field(top_->read_o, 38, 48);
  return command;
}

RoundSettings CtrlBench::round_settings() const {
  RoundSettings round;
  round.last_round = field(top_->round_o, 0, 1);
  round.defer_addr = field(top_->round_o, 1, 48);
  round.table_number = field(top_->round_o, 49, 22);
  round.round = field(top_->round_o, 71, 20);
  return round;
}

Descriptor CtrlBench::job_fields() const {
  Descriptor job;
  job.irq = field(top_->job_o, 0, 1);
  job.tag = uint16_t(field(top_->job_o, 1, 16));
  job.ovf_length = field(top_->job_o, 17, 48);
  job.ovf_addr = field(top_->job_o, 65, 48);
  job.capacity = field(top_->job_o, 113, 48);
  job.out_addr = field(top_->job_o, 161, 48);
  job.hash_const = field(top_->job_o, 209, 64);
  job.shift = unsigned(field(top_->job_o, 273, 6));
  job.bits = unsigned(field(top_->job_o, 279, 4));
  job.probe_chain = field(top_->job_o, 283, 1);
  job.build_chain = field(top_->job_o, 284, 1);
  job.hash_mode = field(top_->job_o, 285, 1);
  job.key_64 = field(top_->job_o, 286, 1);
  job.probe_size = unsigned(field(top_->job_o, 287, 3));
  job.build_size = unsigned(field(top_->job_o, 290, 3));
  job.probe_count = uint32_t(field(top_->job_o, 293, 32));
  job.build_count = uint32_t(field(top_->job_o, 325, 32));
  job.probe_addr = field(top_->job_o, 357, 48);
  job.build_addr = field(top_->job_o, 405, 48);
  return job;
}

// Drive the inputs of the other units for this cycle
void CtrlBench::drive_units() {
  bool sweep_done = false, build_done = false, probe_done = false, close_done = false;
  bool read_error = false, chain_error = false, write_error = false;
  std::vector<Pending> later;
  for (const Pending& item : pending_) {
    if (item.cycle > cycle_) {
      later.push_back(item);
      continue;
    }
    if (hold_done_ && (item.what == kBuildDone || item.what == kProbeDone)) {
      later.push_back({cycle_ + 1, item.what});
      continue;
    }
    switch (item.what) {
      case kSweepDone: sweep_done = true; break;
      case kBuildDone: build_done = true; break;
      case kProbeDone:
        probe_done = true;
        deferred_count_ = probe_round_ < script.deferred.size() ? script.deferred[probe_round_] : 0;
        result_count_ += probe_round_ < script.results.size() ? script.results[probe_round_] : 0;
        units_idle_ = true;
        break;
      case kCloseDone:
        close_done = true;
        closing_ = false;
        break;
      case kWriteIdle: wr_idle_ = true; break;
      case kUnitsIdle:
        units_idle_ = true;
        wr_idle_ = true;
        break;
      case kRead: read_error = true; break;
      case kChain: chain_error = true; break;
      case kWriteErr: write_error = true; break;
    }
  }
  pending_.swap(later);
  top_->sweep_done_i = sweep_done;
  top_->build_done_i = build_done;
  top_->probe_done_i = probe_done;
  top_->close_done_i = close_done;
  top_->rd_error_i = read_error;
  top_->chain_error_i = chain_error;
  top_->wr_error_i = write_error;
  top_->wr_idle_i = wr_idle_;
  top_->units_idle_i = units_idle_ && wr_idle_;
  top_->result_count_i = result_count_;
  top_->deferred_count_i = deferred_count_;
}

// Log what the unit shows in this cycle and answer it as the other units would
void CtrlBench::observe() {
  unsigned phase = top_->phase_o;
  bool start = top_->phase_start_o;
  // A stream ends only once its close is accepted and the writes have drained
  if (phase != last_phase_ && (last_phase_ == kSettle || last_phase_ == kFinish) && phase != kAbort &&
      !top_->abort_o && (closing_ || !wr_idle_))
    throw TestFailure(std::string("left ") + phase_name(last_phase_) + " in cycle " + std::to_string(cycle_) +
                      " before the stream was closed and drained");

  if (phase != last_phase_ || start) {
    Event event;
    event.kind = kPhaseEnter;
    event.cycle = cycle_;
    event.phase = phase;
    event.start = start;
    if (phase == kBuild || phase == kProbe) {
      event.read = read_command();
      event.round = round_settings();
      event.job = std::make_shared<Descriptor>(job_fields());
    }
    events.push_back(event);
    if (start && phase == kBuild) {
      if (event.round.round == 0) result_count_ = 0;
      units_idle_ = false;
      schedule(cycle_ + script.build_cycles, kBuildDone);
    }
    if (start && phase == kProbe) {
      deferred_count_ = 0;
      probe_round_ = event.round.round;
      units_idle_ = false;
      schedule(cycle_ + script.probe_cycles, kProbeDone);
    }
    if (phase == kPost) ++posts_;
    if (on_event) on_event(event);
  }
  last_phase_ = phase;

  if (top_->sweep_start_o) {
    Event event;
    event.kind = kSweepStart;
    event.cycle = cycle_;
    event.phase = phase;
    events.push_back(event);
    schedule(cycle_ + script.sweep_cycles, kSweepDone);
    if (on_event) on_event(event);
  }

  if (top_->close_o) {
    Event event;
    event.kind = kClose;
    event.cycle = cycle_;
    event.phase = phase;
    event.stream = top_->close_stream_o;
    events.push_back(event);
    wr_idle_ = false;
    closing_ = true;
    schedule(cycle_ + script.close_cycles, kCloseDone);
    schedule(cycle_ + script.close_cycles + script.drain_cycles, kWriteIdle);
    if (on_event) on_event(event);
  }

  // Drop the work of the other units once the abort is seen
  bool abort = top_->abort_o;
  if (abort && !last_abort_) {
    Event event;
    event.kind = kAbortRise;
    event.cycle = cycle_;
    event.phase = phase;
    events.push_back(event);
    pending_.erase(std::remove_if(pending_.begin(), pending_.end(),
                                  [](const Pending& item) {
                                    return item.what == kBuildDone || item.what == kProbeDone ||
                                           item.what == kCloseDone || item.what == kWriteIdle;
                                  }),
                   pending_.end());
    units_idle_ = false;
    closing_ = false;
    schedule(cycle_ + script.abort_idle_cycles, kUnitsIdle);
    if (on_event) on_event(event);
  }
  last_abort_ = abort;
}

void CtrlBench::tick() {
  drive_units();
  top_->clk_i = 0;
  top_->eval();
  observe();
  aw_fire_ = top_->s_axil_awvalid_i && top_->s_axil_awready_o;
  w_fire_ = top_->s_axil_wvalid_i && top_->s_axil_wready_o;
  b_fire_ = top_->s_axil_bvalid_o && top_->s_axil_bready_i;
  ar_fire_ = top_->s_axil_arvalid_i && top_->s_axil_arready_o;
  r_fire_ = top_->s_axil_rvalid_o && top_->s_axil_rready_i;
  if (b_fire_ && top_->s_axil_bresp_o != 0) throw TestFailure("write response not OKAY");
  if (r_fire_) {
    rdata_ = top_->s_axil_rdata_o;
    if (top_->s_axil_rresp_o != 0) throw TestFailure("read response not OKAY");
  }
  top_->clk_i = 1;
  top_->eval();
  ++cycle_;
  if (cycle_ > 5000000) throw TestFailure("cycle limit reached");
}

uint64_t CtrlBench::write(uint32_t addr, uint32_t data, unsigned strb) {
  top_->s_axil_awaddr_i = addr;
  top_->s_axil_wdata_i = data;
  top_->s_axil_wstrb_i = strb;
  top_->s_axil_awvalid_i = 1;
  top_->s_axil_wvalid_i = 1;
  bool address_done = false, data_done = false;
  uint64_t handshake = 0;
  for (unsigned wait = 0; !(address_done && data_done); ++wait) {
    if (wait > 1000) throw TestFailure("write handshake timed out");
    tick();
    if (aw_fire_) {
      address_done = true;
      top_->s_axil_awvalid_i = 0;
      handshake = cycle_ - 1;
    }
    if (w_fire_) {
      data_done = true;
      top_->s_axil_wvalid_i = 0;
      handshake = cycle_ - 1;
    }
  }
  for (unsigned wait = 0; !b_fire_; ++wait) {
    if (wait > 1000) throw TestFailure("write response timed out");
    tick();
  }
  return handshake;
}

uint64_t CtrlBench::write_at(uint64_t cycle, uint32_t addr, uint32_t data) {
  if (cycle < cycle_) throw TestFailure("write wanted in cycle " + std::to_string(cycle) + ", already past");
  while (cycle_ < cycle) tick();
  uint64_t handshake = write(addr, data);
  if (handshake != cycle)
    throw TestFailure("write wanted in cycle " + std::to_string(cycle) + " took cycle " +
                      std::to_string(handshake));
  return handshake;
}

uint32_t CtrlBench::read(uint32_t addr) {
  top_->s_axil_araddr_i = addr;
  top_->s_axil_arvalid_i = 1;
  for (unsigned wait = 0;; ++wait) {
    if (wait > 1000) throw TestFailure("read handshake timed out");
    tick();
    if (ar_fire_) break;
  }
  top_->s_axil_arvalid_i = 0;
  for (unsigned wait = 0; !r_fire_; ++wait) {
    if (wait > 1000) throw TestFailure("read data timed out");
    tick();
  }
  return rdata_;
}

uint64_t CtrlBench::submit(const Descriptor& descriptor) {
  std::array<uint32_t, 16> words = descriptor.words();
  for (unsigned index = 0; index < 16; ++index) write(LHJ_BP_REG_DESC(index), words[index]);
  return write(LHJ_BP_REG_SUBMIT, 0);
}

void CtrlBench::enable(bool on) { write(LHJ_BP_REG_CONTROL, on ? LHJ_BP_CONTROL_ENABLE : 0); }

Completion CtrlBench::pop_completion() {
  Completion record;
  uint32_t low = read(LHJ_BP_REG_CPL_HEAD_LO);
  record.tag = LHJ_BP_CPL_TAG(low);
  record.status = LHJ_BP_CPL_STATUS(low);
  if (low >> 24) throw TestFailure("CPL_HEAD_LO bits 31:24 are not zero");
  record.rounds = read(LHJ_BP_REG_CPL_HEAD_ROUNDS);
  record.count = read(LHJ_BP_REG_CPL_HEAD_COUNT_LO);
  record.count |= uint64_t(read(LHJ_BP_REG_CPL_HEAD_COUNT_HI)) << 32;
  write(LHJ_BP_REG_CPL_POP, 0);
  return record;
}

bool CtrlBench::wait_phase(unsigned wanted, uint64_t limit) {
  for (uint64_t step = 0; step < limit; ++step) {
    if (top_->phase_o == wanted) return true;
    tick();
  }
  return false;
}

void CtrlBench::wait_cpl_count(unsigned count, uint64_t limit) {
  uint64_t end = cycle_ + limit;
  while (cpl_count() < count) {
    if (cycle_ > end) throw TestFailure("completion count " + std::to_string(count) + " not reached");
    idle_cycles(16);
  }
}

void CtrlBench::wait_idle(uint64_t limit) {
  uint64_t end = cycle_ + limit;
  while (top_->phase_o != kIdle || ring_count() != 0) {
    if (cycle_ > end) throw TestFailure("engine did not go idle");
    idle_cycles(8);
  }
}

}  // namespace bp_ctrl_tb
