// Emit unit bench

#include "bp_emit_bench.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "Vlhj_bp_emit.h"
#include "verilated.h"

namespace bp_emit_tb {

namespace {

// Field places in the packed ports
constexpr unsigned kTokenBits = 521;
constexpr unsigned kTokenLast = 512;
constexpr unsigned kTokenKind = 513;
constexpr unsigned kTokenContext = 515;
constexpr unsigned kJobCapacity = 113;
constexpr unsigned kJobOutAddr = 161;
constexpr unsigned kJobProbeSize = 287;
constexpr unsigned kJobBuildSize = 290;
constexpr unsigned kJobWords = 15;
constexpr unsigned kRoundDeferAddr = 1;
constexpr unsigned kRoundWords = 3;
constexpr unsigned kLineStrb = 512;
constexpr unsigned kLineAddr = 576;
constexpr unsigned kLineClose = 624;
constexpr unsigned kLineStream = 625;
constexpr unsigned kLineWords = 20;
constexpr unsigned kTupleBits = 512;

constexpr unsigned kMatch = 0;
constexpr unsigned kDefer = 1;
constexpr unsigned kRetire = 2;

constexpr uint64_t kAddrMask = (uint64_t(1) << 48) - 1;
constexpr uint64_t kNoProgressLimit = 20000;

void put_bits(uint32_t* words, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned place = lsb + bit;
    uint32_t mask = uint32_t(1) << (place % 32);
    if ((value >> bit) & 1)
      words[place / 32] |= mask;
    else
      words[place / 32] &= ~mask;
  }
}

uint64_t get_bits(const uint32_t* words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned place = lsb + bit;
    value |= uint64_t((words[place / 32] >> (place % 32)) & 1) << bit;
  }
  return value;
}

void put_bytes(uint32_t* words, unsigned lsb, const Bytes& bytes, unsigned count) {
  for (unsigned index = 0; index < count; ++index)
    put_bits(words, lsb + index * 8, 8, index < bytes.size() ? bytes[index] : 0);
}

unsigned size_code(unsigned bytes) {
  unsigned code = 0;
  while ((8u << code) < bytes) ++code;
  return code;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

}  // namespace

EmitBench::EmitBench(VerilatedContext* context, uint64_t seed)
    : top_(new Vlhj_bp_emit(context, "emit")), context_(context), random_(seed) {
  context_->fatalOnError(false);
  top_->clk_i = 0;
  top_->rst_ni = 0;
  for (unsigned port = 0; port < kPorts; ++port) answer_[port] = Bytes(64, 0);
  for (Context& context_entry : contexts_) context_entry.tuple = Bytes(64, 0);
  held_line_.assign(kLineWords, 0);
}

EmitBench::~EmitBench() { top_->final(); }

void EmitBench::fail(const std::string& message) const {
  std::ostringstream text;
  text << message << " [cycle " << cycle_;
  if (spec_) text << ", " << spec_->label << ", " << spec_->build_bytes << "+" << spec_->probe_bytes << " bytes";
  text << "]";
  throw TestFailure(text.str());
}

// Clock and check one cycle
void EmitBench::step() {
  drive();
  top_->clk_i = 0;
  top_->eval();
  sample();
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError()) fail("an RTL assertion failed (message above)");
  ++cycle_;
  job_start_ = round_start_ = close_ = false;
  if (cycle_ - last_progress_ > kNoProgressLimit + traffic_.stall_max) fail("no progress");
}

void EmitBench::idle_cycles(unsigned cycles) {
  for (unsigned count = 0; count < cycles; ++count) step();
}

// Assert reset with a falling edge, so that the flops clear before the first
// clock edge even from a random initial state
void EmitBench::reset(unsigned cycles) {
  top_->rst_ni = 1;
  top_->eval();
  top_->rst_ni = 0;
  top_->eval();
  idle_cycles(cycles);
  top_->rst_ni = 1;
  idle_cycles(2);
  last_progress_ = cycle_;
}

void EmitBench::drive() {
  top_->job_start_i = job_start_;
  top_->round_start_i = round_start_;
  top_->abort_i = abort_;
  top_->close_i = close_;
  top_->close_stream_i = close_ ? close_stream_ : random_.below(2);

  // Start new probe tuples and offer tokens
  if (top_->rst_ni && !abort_) {
    for (unsigned port = 0; port < kPorts; ++port) {
      if (probes_left_ && !random_.chance(traffic_.alloc_idle)) allocate(port);
      if (!offered_[port] && !random_.chance(traffic_.token_idle)) present(port);
    }
  }

  uint32_t* token_words = top_->token_i.data();
  uint8_t valid = 0;
  for (unsigned port = 0; port < kPorts; ++port) {
    unsigned base = port * kTokenBits;
    if (offered_[port]) {
      const Context& owner = contexts_[offered_context_[port]];
      const Token& token = owner.tokens[owner.next];
      valid |= uint8_t(1u << port);
      put_bytes(token_words, base, token.build, 64);
      put_bits(token_words, base + kTokenLast, 1, token.last);
      put_bits(token_words, base + kTokenKind, 2, token.kind);
      put_bits(token_words, base + kTokenContext, 6, offered_context_[port]);
    } else {
      for (unsigned bit = 0; bit < kTokenBits; bit += 32)
        put_bits(token_words, base + bit, std::min(32u, kTokenBits - bit), random_.next());
    }
  }
  top_->token_valid_i = valid;

  // Answer the context reads of the last cycle
  uint32_t* tuple_words = top_->context_tuple_i.data();
  for (unsigned port = 0; port < kPorts; ++port) put_bytes(tuple_words, port * kTupleBits, answer_[port], 64);

  // Apply backpressure
  if (stall_left_) {
    --stall_left_;
    line_ready_ = false;
  } else if (traffic_.stall_max && random_.chance(traffic_.stall_chance)) {
    stall_left_ = unsigned(random_.range(1, traffic_.stall_max));
    line_ready_ = false;
  } else {
    line_ready_ = !random_.chance(abort_ ? 0.5 : traffic_.ready_drop);
  }
  top_->line_ready_i = line_ready_;
}

void EmitBench::sample() {
  if (!top_->rst_ni) {
    if (top_->token_ready_o || top_->line_valid_o || top_->context_free_valid_o || top_->close_done_o)
      fail("a port is active in reset");
    return;
  }

  // Take tokens
  for (unsigned port = 0; port < kPorts; ++port) {
    if (!offered_[port] || !((top_->token_ready_o >> port) & 1)) continue;
    Context& owner = contexts_[offered_context_[port]];
    if (owner.tokens[owner.next].last) {
      owner.last_taken = true;
      owner.last_take_cycle = cycle_;
    }
    ++owner.next;
    offered_[port] = false;
    if (!result_.first_take) result_.first_take = cycle_;
    result_.last_take = cycle_;
    last_progress_ = cycle_;
  }

  // Read the context store for the next cycle
  for (unsigned port = 0; port < kPorts; ++port) {
    unsigned read = (top_->context_read_o >> (6 * port)) & 63;
    answer_[port] = contexts_[read].tuple;
  }

  // Take returned contexts
  for (unsigned port = 0; port < kPorts; ++port) {
    if (!((top_->context_free_valid_o >> port) & 1)) continue;
    unsigned number = (top_->context_free_o >> (6 * port)) & 63;
    Context& owner = contexts_[number];
    if (abort_) fail("context " + std::to_string(number) + " returned during an abort");
    if (number % kPorts != port)
      fail("context " + std::to_string(number) + " returned on port " + std::to_string(port));
    if (!owner.busy) fail("context " + std::to_string(number) + " returned while free");
    if (!owner.last_taken) fail("context " + std::to_string(number) + " returned before its last token");
    if (cycle_ <= owner.last_take_cycle)
      fail("context " + std::to_string(number) + " returned before its tuple was read");
    owner.busy = false;
    for (uint8_t& byte : owner.tuple) byte = uint8_t(random_.next());
    owner.free_cycle = cycle_ + 1 + random_.below(4);
    last_progress_ = cycle_;
  }

  // Check the line handshake
  const uint32_t* line_words = top_->line_o.data();
  if (line_held_) {
    if (!top_->line_valid_o) fail("line_valid_o dropped before its handshake");
    if (!std::equal(held_line_.begin(), held_line_.end(), line_words)) fail("line_o changed before its handshake");
  }
  line_held_ = top_->line_valid_o && !line_ready_;
  if (line_held_) held_line_.assign(line_words, line_words + kLineWords);
  if (top_->line_valid_o && line_ready_) {
    check_line();
    last_progress_ = cycle_;
  }

  // Match close_done_o to a close line
  if (top_->close_done_o && checking_) {
    bool matched = false;
    for (Region& region : regions_) {
      if (region.close_line && region.close_dones == 0) {
        region.close_dones = 1;
        matched = true;
        break;
      }
    }
    if (!matched) fail("close_done_o without a close line taken");
  }
}

void EmitBench::allocate(unsigned port) {
  std::vector<unsigned> free_contexts;
  for (unsigned number = port; number < kContexts; number += kPorts) {
    const Context& candidate = contexts_[number];
    if (!candidate.busy && candidate.free_cycle <= cycle_) free_contexts.push_back(number);
  }
  if (free_contexts.empty()) return;
  --probes_left_;

  const Mix& mix = spec_->mix;
  unsigned build_bytes = spec_->build_bytes;
  unsigned probe_bytes = spec_->probe_bytes;
  Bytes tuple(64, 0);
  for (unsigned index = 0; index < probe_bytes; ++index) tuple[index] = uint8_t(random_.next());

  std::vector<Token> tokens;
  if (random_.chance(mix.defer_chance)) {
    Token token;
    token.kind = kDefer;
    token.build.assign(64, 0);
    tokens.push_back(token);
    expected_deferred_[Bytes(tuple.begin(), tuple.begin() + probe_bytes)]++;
    ++defer_tokens_;
  }
  unsigned matches = unsigned(random_.range(mix.match_min, mix.match_max));
  for (unsigned match = 0; match < matches; ++match) {
    Token token;
    token.kind = kMatch;
    token.build.assign(64, 0);
    for (unsigned index = 0; index < build_bytes; ++index) token.build[index] = uint8_t(random_.next());
    Bytes record(record_bytes_, 0);
    std::copy(token.build.begin(), token.build.begin() + build_bytes, record.begin());
    std::copy(tuple.begin(), tuple.begin() + probe_bytes, record.begin() + build_bytes);
    expected_results_[record]++;
    ++match_tokens_;
    tokens.push_back(token);
  }

  // A probe tuple without tokens is freed by probe and never reaches emit
  if (tokens.empty()) return;
  if (random_.chance(mix.retire_chance)) {
    Token token;
    token.kind = kRetire;
    token.build.assign(64, 0);
    tokens.push_back(token);
  }
  tokens.back().last = true;

  unsigned number = free_contexts[random_.below(free_contexts.size())];
  Context& owner = contexts_[number];
  owner.busy = true;
  owner.tuple = tuple;
  owner.tokens = tokens;
  owner.next = 0;
  owner.last_taken = false;
}

void EmitBench::present(unsigned port) {
  std::vector<unsigned> ready_contexts;
  for (unsigned number = port; number < kContexts; number += kPorts) {
    const Context& candidate = contexts_[number];
    if (candidate.busy && candidate.next < candidate.tokens.size()) ready_contexts.push_back(number);
  }
  if (ready_contexts.empty()) return;
  offered_[port] = true;
  offered_context_[port] = ready_contexts[random_.below(ready_contexts.size())];
}

void EmitBench::check_line() {
  const uint32_t* words = top_->line_o.data();
  unsigned stream = unsigned(get_bits(words, kLineStream, 1));
  bool close = get_bits(words, kLineClose, 1);
  uint64_t addr = get_bits(words, kLineAddr, 48);
  uint64_t strobes = get_bits(words, kLineStrb, 64);
  if (!checking_) return;
  ++result_.lines;

  const char* name = stream == kResult ? "result" : "deferred";
  Region& region = regions_[stream];
  std::string where = std::string(name) + " line at " + hex(addr);
  if (region.close_line) fail(where + " after the close line of its stream");
  if (addr % kLineBytes) fail(where + " not on a line boundary");
  if (close) {
    if (!region.close_asked) fail(where + " has close set without a close request");
    region.close_line = true;
  } else if (!strobes) {
    fail(where + " has no strobes");
  }
  if (region.seen && addr <= region.last_addr) fail(where + " follows line " + hex(region.last_addr));
  region.seen = true;
  region.last_addr = addr;

  // Store the strobed bytes, each once
  for (unsigned index = 0; index < kLineBytes; ++index) {
    if (!((strobes >> index) & 1)) continue;
    uint64_t byte_addr = addr + index;
    if (byte_addr < region.base) fail(where + " writes below the stream base " + hex(region.base));
    uint64_t offset = byte_addr - region.base;
    if (offset >= region.limit) fail(where + " writes byte " + hex(byte_addr) + " past the capacity");
    if (offset >= region.data.size()) {
      region.data.resize(offset + 4096, 0);
      region.written.resize(offset + 4096, false);
    }
    if (region.written[offset]) fail(where + " writes byte " + hex(byte_addr) + " twice");
    region.written[offset] = true;
    region.data[offset] = uint8_t(get_bits(words, index * 8, 8));
    region.high = std::max(region.high, offset + 1);
  }
}

void EmitBench::start_job(const JobSpec& spec) {
  spec_ = &spec;
  traffic_ = spec.traffic;
  record_bytes_ = 2 * std::max(spec.build_bytes, spec.probe_bytes);
  uint64_t capacity = std::min(spec.capacity, kAddrMask);
  limit_ = capacity / record_bytes_;
  out_addr_ = (random_.range(1, uint64_t(1) << 30) * kLineBytes) & kAddrMask;
  if (out_addr_ + capacity > kAddrMask) out_addr_ = 0;

  // Fill the job with noise and set the fields emit reads
  uint32_t* job_words = top_->job_i.data();
  for (unsigned word = 0; word < kJobWords; ++word) job_words[word] = uint32_t(random_.next());
  put_bits(job_words, kJobCapacity, 48, capacity);
  put_bits(job_words, kJobOutAddr, 48, out_addr_);
  put_bits(job_words, kJobProbeSize, 3, size_code(spec.probe_bytes));
  put_bits(job_words, kJobBuildSize, 3, size_code(spec.build_bytes));

  expected_results_.clear();
  expected_deferred_.clear();
  match_tokens_ = defer_tokens_ = 0;
  result_ = JobResult();
  regions_[kResult] = Region();
  regions_[kResult].base = out_addr_;
  regions_[kResult].limit = limit_ * record_bytes_;
  job_start_ = true;
  idle_cycles(1 + unsigned(random_.below(4)));
}

void EmitBench::run_round(const JobSpec& spec, unsigned round, double stop_fraction) {
  defer_addr_ = ((uint64_t(1) << 46) + random_.below(uint64_t(1) << 30) * kLineBytes) & kAddrMask;
  uint32_t* round_words = top_->round_i.data();
  for (unsigned word = 0; word < kRoundWords; ++word) round_words[word] = uint32_t(random_.next());
  put_bits(round_words, kRoundDeferAddr, 48, defer_addr_);
  put_bits(round_words, 0, 1, round + 1 == spec.rounds);

  expected_deferred_.clear();
  defer_tokens_ = 0;
  regions_[kDeferred] = Region();
  regions_[kDeferred].base = defer_addr_;
  regions_[kDeferred].limit = uint64_t(1) << 40;
  round_start_ = true;
  step();

  // Feed the round's probe tuples until every context is back
  probes_left_ = spec.probes;
  unsigned stop_after = unsigned(spec.probes * (1.0 - stop_fraction));
  for (;;) {
    step();
    if (stop_fraction < 1.0 && probes_left_ <= stop_after) return;
    if (probes_left_ || offered_[0] || offered_[1]) continue;
    bool busy = false;
    for (const Context& owner : contexts_) busy |= owner.busy;
    if (!busy) break;
  }
  idle_cycles(unsigned(random_.below(4)));
  std::printf("round %u: %llu deferred, %llu results so far, cycle %llu\n", round,
              (unsigned long long)defer_tokens_, (unsigned long long)match_tokens_, (unsigned long long)cycle_);
  std::fflush(stdout);
  close_stream(kDeferred);
  check_deferred();
}

void EmitBench::close_stream(unsigned stream) {
  Region& region = regions_[stream];
  region.close_asked = true;
  close_ = true;
  close_stream_ = stream;
  uint64_t start = cycle_;
  while (region.close_dones == 0) {
    step();
    if (cycle_ - start > kNoProgressLimit + 4 * traffic_.stall_max) fail("no close_done_o after the close request");
  }
  idle_cycles(4);
}

void EmitBench::check_deferred() {
  Region& region = regions_[kDeferred];
  unsigned probe_bytes = spec_->probe_bytes;
  uint64_t bytes = defer_tokens_ * probe_bytes;
  if (top_->deferred_count_o != uint32_t(defer_tokens_))
    fail("deferred_count_o is " + std::to_string(top_->deferred_count_o) + ", expected " +
         std::to_string(defer_tokens_));
  if (region.high > bytes) fail("deferred stream wrote up to byte " + std::to_string(region.high) + " of " +
                                std::to_string(bytes));
  std::map<Bytes, uint64_t> left = expected_deferred_;
  for (uint64_t index = 0; index < defer_tokens_; ++index) {
    uint64_t offset = index * probe_bytes;
    for (unsigned byte = 0; byte < probe_bytes; ++byte)
      if (offset + byte >= region.written.size() || !region.written[offset + byte])
        fail("deferred tuple " + std::to_string(index) + " not written in full");
    Bytes tuple(region.data.begin() + offset, region.data.begin() + offset + probe_bytes);
    auto found = left.find(tuple);
    if (found == left.end() || found->second == 0)
      fail("deferred tuple " + std::to_string(index) + " is not a deferred probe tuple of the round");
    --found->second;
  }
  result_.deferred += defer_tokens_;
}

void EmitBench::check_results() {
  Region& region = regions_[kResult];
  uint64_t written = std::min<uint64_t>(match_tokens_, limit_);
  uint64_t bytes = written * record_bytes_;
  if (top_->result_count_o != match_tokens_)
    fail("result_count_o is " + std::to_string(top_->result_count_o) + ", expected " + std::to_string(match_tokens_));
  if (region.high > bytes)
    fail("results written up to byte " + std::to_string(region.high) + " of " + std::to_string(bytes));
  std::map<Bytes, uint64_t> left = expected_results_;
  for (uint64_t index = 0; index < written; ++index) {
    uint64_t offset = index * record_bytes_;
    for (unsigned byte = 0; byte < record_bytes_; ++byte)
      if (offset + byte >= region.written.size() || !region.written[offset + byte])
        fail("result " + std::to_string(index) + " not written in full (byte " + std::to_string(byte) + ")");
    Bytes record(region.data.begin() + offset, region.data.begin() + offset + record_bytes_);
    auto found = left.find(record);
    if (found == left.end() || found->second == 0)
      fail("result " + std::to_string(index) + " is not an expected record or is repeated");
    --found->second;
  }
  result_.matches = match_tokens_;
  result_.written = written;
}

void EmitBench::wait_idle(unsigned limit) {
  for (unsigned count = 0; !top_->idle_o; ++count) {
    if (count >= limit) fail("idle_o not high " + std::to_string(limit) + " cycles after the job");
    step();
  }
}

// Reset in mid-round and start the next job in the first cycle after it
void EmitBench::reset_job(const JobSpec& spec, double fraction) {
  std::printf("job %s: reset after %.0f%% of round 0\n", spec.label.c_str(), fraction * 100.0);
  std::fflush(stdout);
  start_job(spec);
  run_round(spec, 0, fraction);
  drop_work();
  line_held_ = false;
  stall_left_ = 0;
  top_->rst_ni = 0;
  idle_cycles(unsigned(random_.range(1, 6)));
  top_->rst_ni = 1;
  spec_ = nullptr;
  last_progress_ = cycle_;
}

JobResult EmitBench::run_job(const JobSpec& spec) {
  std::printf("job %s: %u+%u bytes, capacity %s, %u rounds of %u probe tuples\n", spec.label.c_str(),
              spec.build_bytes, spec.probe_bytes,
              spec.capacity >= kAddrMask ? "ample" : std::to_string(spec.capacity).c_str(), spec.rounds,
              spec.probes);
  std::fflush(stdout);
  start_job(spec);
  for (unsigned round = 0; round < spec.rounds; ++round) run_round(spec, round, 1.0);
  close_stream(kResult);
  check_results();
  wait_idle(64);
  std::printf("job %s: %llu results, %llu written, %llu deferred, %llu lines\n", spec.label.c_str(),
              (unsigned long long)result_.matches, (unsigned long long)result_.written,
              (unsigned long long)result_.deferred, (unsigned long long)result_.lines);
  std::fflush(stdout);
  spec_ = nullptr;
  return result_;
}

void EmitBench::drop_work() {
  for (Context& owner : contexts_) {
    owner.busy = false;
    owner.tokens.clear();
    owner.next = 0;
    for (uint8_t& byte : owner.tuple) byte = uint8_t(random_.next());
  }
  offered_.fill(false);
  probes_left_ = 0;
}

// Abort part way through a round
// Probe empties its own contexts on an abort, so the bench frees them all and
// expects none back from emit.
void EmitBench::abort_job(const JobSpec& spec, double fraction) {
  std::printf("job %s: abort after %.0f%% of round 0\n", spec.label.c_str(), fraction * 100.0);
  std::fflush(stdout);
  start_job(spec);
  run_round(spec, 0, fraction);
  checking_ = false;
  abort_ = true;
  drop_work();
  unsigned hold = unsigned(random_.range(2, 20));
  idle_cycles(hold);
  wait_idle(200);
  abort_ = false;
  step();
  checking_ = true;
  spec_ = nullptr;
  last_progress_ = cycle_;
}

}  // namespace bp_emit_tb
