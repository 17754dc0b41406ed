// Probe unit bench

#include "probe_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <sstream>
#include <unordered_map>

#include "Vlhj_bp_probe.h"
#include "verilated.h"

namespace bp_probe_tb {

namespace {

// Field positions of the packed structs, counted from bit 0
constexpr unsigned kBeatLast = 0;
constexpr unsigned kBeatPart = 1;
constexpr unsigned kBeatStart = 61;
constexpr unsigned kBeatValid = 65;
constexpr unsigned kBeatData = 69;
constexpr unsigned kBeatWords = 11;
constexpr unsigned kBucketWidth = 15;

constexpr unsigned kEntryNode = 0;
constexpr unsigned kEntryHasNode = 15;
constexpr unsigned kEntryFlag = 16;
constexpr unsigned kEntryNumber = 17;
constexpr unsigned kEntryWidth = 39;

constexpr unsigned kTokenTuple = 0;
constexpr unsigned kTokenLast = 512;
constexpr unsigned kTokenKind = 513;
constexpr unsigned kTokenContext = 515;
constexpr unsigned kTokenWidth = 521;

constexpr unsigned kHeadRowWidth = 11;
constexpr unsigned kNodeRowWidth = 8;
constexpr unsigned kRowBits = 512;
constexpr unsigned kLinkRowBits = 120;
constexpr unsigned kNodeWidth = 15;
constexpr unsigned kContextWidth = 6;

constexpr unsigned kKindMatch = 0;
constexpr unsigned kKindDefer = 1;
constexpr unsigned kKindRetire = 2;

constexpr uint64_t kHangCycles = 20000;

void set_bits(uint32_t* words, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned position = lsb + bit;
    uint32_t mask = uint32_t(1) << (position % 32);
    if ((value >> bit) & 1)
      words[position / 32] |= mask;
    else
      words[position / 32] &= ~mask;
  }
}

uint64_t get_bits(const uint32_t* words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned position = lsb + bit;
    value |= uint64_t((words[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

// Copy 64-bit lanes that start on a word boundary
void set_lane(uint32_t* words, unsigned lsb, uint64_t value) {
  if (lsb % 32 == 0) {
    words[lsb / 32] = uint32_t(value);
    words[lsb / 32 + 1] = uint32_t(value >> 32);
  } else {
    set_bits(words, lsb, 64, value);
  }
}

uint64_t get_lane(const uint32_t* words, unsigned lsb) {
  if (lsb % 32 == 0) return uint64_t(words[lsb / 32]) | (uint64_t(words[lsb / 32 + 1]) << 32);
  return get_bits(words, lsb, 64);
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

std::string lanes_text(const std::string& bytes) {
  std::ostringstream text;
  for (size_t lane = 0; lane * 8 < bytes.size(); ++lane) {
    uint64_t value = 0;
    std::memcpy(&value, bytes.data() + lane * 8, 8);
    text << (lane ? " " : "") << hex(value);
  }
  return text.str();
}

}  // namespace

uint32_t bucket_of(uint64_t key, unsigned bits) {
  return uint32_t((key * 0x9e3779b97f4a7c15ull) >> (64 - bits));
}

uint64_t key_of(const Tuple& tuple, bool key64) { return key64 ? tuple[0] : (tuple[0] & 0xffffffffull); }

ProbeBench::ProbeBench(VerilatedContext* context, uint64_t seed)
    : top_(std::make_unique<Vlhj_bp_probe>(context)), context_(context), random_(seed) {
  top_->clk_i = 0;
  top_->rst_ni = 0;
}

ProbeBench::~ProbeBench() { top_->final(); }

void ProbeBench::fail(const std::string& message) const {
  throw TestFailure("cycle " + std::to_string(cycle_) + ": " + message);
}

std::string ProbeBench::tuple_bytes(const Tuple& tuple, unsigned bytes) const {
  std::string text(bytes, '\0');
  std::memcpy(&text[0], tuple.data(), bytes);
  return text;
}

void ProbeBench::reset(unsigned cycles, unsigned settle) {
  running_ = false;
  start_pulse_ = false;
  abort_level_ = false;
  beat_offered_ = false;
  clear_emit();
  for (unsigned bank = 0; bank < kBanks; ++bank) {
    head_pending_[bank].clear();
    node_pending_[bank].clear();
  }
  top_->rst_ni = 0;
  idle_cycles(cycles);
  top_->rst_ni = 1;
  idle_cycles(settle);
}

void ProbeBench::idle_cycles(unsigned cycles) {
  for (unsigned count = 0; count < cycles; ++count) step();
}

void ProbeBench::clear_emit() {
  for (Session& session : sessions_) session = Session();
  for (unsigned port = 0; port < kPorts; ++port) {
    reads_[port].clear();
    frees_[port].clear();
    stall_left_[port] = 0;
    tuple_due_[port] = false;
  }
}

// Build the head table, node rows and links as build leaves them
void ProbeBench::load_tables(const Workload& workload) {
  const Config& config = workload.config;
  uint32_t table = config.table_number;
  unsigned bytes = 8u << config.build_code;
  unsigned per_row = 64 / bytes;
  size_t capacity = kNodeStoreBytes / bytes;
  node_count_ = std::min(capacity, workload.build.size());

  // Start from stale entries and random RAM contents
  heads_.assign(kBuckets, HeadEntry());
  for (HeadEntry& entry : heads_) {
    entry.number = uint32_t(random_.next()) & kTableNumberMask;
    if (entry.number == table) entry.number ^= 1;
    entry.flag = random_.chance(0.5);
    entry.has_node = random_.chance(0.5);
    entry.node = uint32_t(random_.below(1u << kNodeWidth));
  }
  rows_.assign(kNodeRows, Tuple());
  links_.assign(kNodeRows, {});
  for (size_t row = 0; row < kNodeRows; ++row) {
    for (uint64_t& lane : rows_[row]) lane = random_.next();
    for (uint32_t& link : links_[row]) link = uint32_t(random_.below(1u << kNodeWidth));
  }

  // Insert in arrival order, the tail only setting flags
  for (size_t index = 0; index < workload.build.size(); ++index) {
    const Tuple& tuple = workload.build[index];
    uint32_t bucket = bucket_of(key_of(tuple, config.key64), config.bucket_bits);
    HeadEntry old = heads_[bucket];
    bool current = old.number == table;
    bool flag = current && old.flag;
    bool has_node = current && old.has_node;
    if (index < capacity) {
      uint32_t node = uint32_t(index);
      size_t row = node / per_row;
      unsigned slot = node % per_row;
      links_[row][slot] = has_node ? old.node : node;
      for (unsigned lane = 0; lane < bytes / 8; ++lane) rows_[row][slot * (bytes / 8) + lane] = tuple[lane];
      heads_[bucket] = HeadEntry{table, flag, true, node};
    } else {
      heads_[bucket] = HeadEntry{table, true, has_node, old.node};
    }
  }
}

// Join every probe tuple against the build side directly, without the chains
void ProbeBench::build_expected(const Workload& workload) {
  const Config& config = workload.config;
  unsigned bytes = 8u << config.build_code;
  size_t capacity = kNodeStoreBytes / bytes;
  std::unordered_map<uint64_t, std::vector<uint32_t>> nodes_of_key;
  std::vector<bool> flagged(kBuckets, false);
  for (size_t index = 0; index < workload.build.size(); ++index) {
    uint64_t key = key_of(workload.build[index], config.key64);
    if (index < capacity)
      nodes_of_key[key].push_back(uint32_t(index));
    else
      flagged[bucket_of(key, config.bucket_bits)] = true;
  }

  expected_.clear();
  expected_count_.clear();
  observed_count_.clear();
  expected_matches_ = 0;
  expected_defers_ = 0;
  for (const Tuple& probe : workload.probe) {
    uint64_t key = key_of(probe, config.key64);
    Outcome outcome;
    outcome.defer = flagged[bucket_of(key, config.bucket_bits)];
    auto found = nodes_of_key.find(key);
    if (found != nodes_of_key.end()) {
      // The chain runs from the newest node to the oldest
      for (auto node = found->second.rbegin(); node != found->second.rend(); ++node) {
        outcome.matches.push_back(tuple_bytes(workload.build[*node], bytes));
      }
    }
    expected_matches_ += outcome.matches.size();
    expected_defers_ += outcome.defer;
    if (!outcome.defer && outcome.matches.empty()) continue;
    std::string name = tuple_bytes(probe, 8u << config.probe_code);
    expected_[name] = outcome;
    ++expected_count_[name];
  }
}

// Cut the probe side into beats, ending some beats early as a page end would
void ProbeBench::build_beats(const Workload& workload, const Traffic& traffic) {
  const Config& config = workload.config;
  beats_.clear();
  auto noise = [&](Beat& beat, unsigned from) {
    for (unsigned lane = from; lane < kLanes; ++lane) {
      beat.data[lane] = random_.next();
      beat.part[lane] = uint32_t(random_.below(1u << kBucketWidth));
      if (random_.chance(0.5)) beat.tuple_start |= uint8_t(1u << lane);
    }
  };

  if (config.probe_code == 3) {
    for (const Tuple& tuple : workload.probe) {
      uint32_t bucket = bucket_of(key_of(tuple, config.key64), config.bucket_bits);
      for (unsigned half = 0; half < 2; ++half) {
        Beat beat;
        for (unsigned lane = 0; lane < kLanes; ++lane) {
          beat.data[lane] = tuple[half * kLanes + lane];
          beat.part[lane] = bucket;
        }
        beat.lane_valid = 0xf;
        beat.tuple_start = half ? 0 : 1;
        beats_.push_back(beat);
      }
    }
  } else {
    unsigned tuple_lanes = 1u << config.probe_code;
    unsigned per_beat = kLanes / tuple_lanes;
    size_t index = 0;
    while (index < workload.probe.size()) {
      Beat beat;
      unsigned count = per_beat;
      if (count > 1 && random_.chance(traffic.partial_beat)) count = unsigned(random_.range(1, count - 1));
      unsigned lane = 0;
      for (unsigned tuple = 0; tuple < count && index < workload.probe.size(); ++tuple, ++index) {
        const Tuple& probe = workload.probe[index];
        uint32_t bucket = bucket_of(key_of(probe, config.key64), config.bucket_bits);
        beat.tuple_start |= uint8_t(1u << lane);
        for (unsigned part = 0; part < tuple_lanes; ++part, ++lane) {
          beat.data[lane] = probe[part];
          beat.part[lane] = bucket;
          beat.lane_valid |= uint8_t(1u << lane);
        }
      }
      noise(beat, lane);
      beats_.push_back(beat);
    }
  }
  if (!beats_.empty()) beats_.back().last = true;
}

void ProbeBench::start_run(const Workload& workload, const Traffic& traffic) {
  if (workload.probe.empty()) fail("a probe phase needs at least one tuple");
  config_ = workload.config;
  traffic_ = traffic;
  load_tables(workload);
  build_expected(workload);
  build_beats(workload, traffic);
  clear_emit();
  stats_ = RunStats();
  stats_.probes = workload.probe.size();
  beat_index_ = 0;
  beat_offered_ = false;
  last_beat_taken_ = false;
  done_seen_ = false;
  tokens_seen_ = 0;
  std::printf("run: build %u bytes x %zu, probe %u bytes x %zu, %s keys, %u bucket bits, %zu beats\n",
              build_bytes(), workload.build.size(), probe_bytes(), workload.probe.size(),
              config_.key64 ? "64-bit" : "32-bit", config_.bucket_bits, beats_.size());
  std::printf("run: expecting %" PRIu64 " matches and %" PRIu64 " DEFER tokens\n", expected_matches_,
              expected_defers_);
  std::fflush(stdout);

  start_pulse_ = true;
  step();
  start_pulse_ = false;
  running_ = true;
  last_progress_ = cycle_;
}

void ProbeBench::finish_run() {
  for (unsigned context = 0; context < kContexts; ++context) {
    if (sessions_[context].open) fail("context " + std::to_string(context) + " is still open at done");
  }
  for (const auto& [name, count] : observed_count_) {
    auto expected = expected_count_.find(name);
    uint64_t want = expected == expected_count_.end() ? 0 : expected->second;
    if (count != want) {
      fail("probe tuple " + lanes_text(name) + " produced tokens " + std::to_string(count) + " times, expected " +
           std::to_string(want));
    }
  }
  for (const auto& [name, count] : expected_count_) {
    if (!observed_count_.count(name))
      fail("probe tuple " + lanes_text(name) + " produced no tokens, expected " + std::to_string(count) + " times");
  }
  if (stats_.matches != expected_matches_)
    fail("saw " + std::to_string(stats_.matches) + " matches, expected " + std::to_string(expected_matches_));
  if (stats_.defers != expected_defers_)
    fail("saw " + std::to_string(stats_.defers) + " DEFER tokens, expected " + std::to_string(expected_defers_));
  running_ = false;
  idle_cycles(2);
  if (!top_->idle_o) fail("idle_o low after done");
  std::printf("run: %" PRIu64 " probe tuples, %" PRIu64 " matches, %" PRIu64 " DEFER tokens in %" PRIu64
              " cycles from the first beat to done\n",
              stats_.probes, stats_.matches, stats_.defers, stats_.span());
  std::fflush(stdout);
}

RunStats ProbeBench::run(const Workload& workload, const Traffic& traffic) {
  start_run(workload, traffic);
  while (!done_seen_) step();
  finish_run();
  return stats_;
}

void ProbeBench::run_until_tokens(uint64_t tokens) {
  while (tokens_seen_ < tokens) {
    if (done_seen_) fail("the run finished before " + std::to_string(tokens) + " tokens");
    step();
  }
}

void ProbeBench::run_until_abort(const Workload& workload, const Traffic& traffic, uint64_t tokens_before_abort) {
  start_run(workload, traffic);
  run_until_tokens(tokens_before_abort);
  std::printf("abort: after %" PRIu64 " tokens and %zu of %zu beats\n", tokens_seen_, beat_index_, beats_.size());
  std::fflush(stdout);

  // Hold abort for a few cycles and drop everything the emit model holds
  running_ = false;
  beat_offered_ = false;
  abort_level_ = true;
  clear_emit();
  idle_cycles(unsigned(random_.range(1, 6)));
  abort_level_ = false;
  idle_cycles(2);
  if (!top_->idle_o) fail("idle_o low after the abort");
  for (unsigned port = 0; port < kPorts; ++port) {
    if (top_->token_valid_o & (1u << port)) fail("a token is offered after the abort");
  }
}

// Reset in the middle of the walks, and leave the next access to the first cycle after it
void ProbeBench::run_until_reset(const Workload& workload, const Traffic& traffic, uint64_t tokens_before_reset) {
  start_run(workload, traffic);
  run_until_tokens(tokens_before_reset);
  std::printf("reset: after %" PRIu64 " tokens and %zu of %zu beats\n", tokens_seen_, beat_index_, beats_.size());
  std::fflush(stdout);
  reset(unsigned(random_.range(1, 6)), 0);
  if (!top_->idle_o) fail("idle_o low in the first cycle after reset");
}

// Clock and check one cycle
void ProbeBench::step() {
  drive();
  top_->clk_i = 0;
  top_->eval();
  sample();
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError()) fail("an RTL assertion failed (message above)");
  ++cycle_;
  if (running_ && cycle_ - last_progress_ > kHangCycles)
    fail("no beat, token or return for " + std::to_string(kHangCycles) + " cycles");
}

void ProbeBench::drive() {
  top_->start_i = start_pulse_;
  top_->abort_i = abort_level_;
  top_->build_size_i = config_.build_code;
  top_->probe_size_i = config_.probe_code;
  top_->key_width_i = config_.key64;
  top_->table_number_i = config_.table_number;

  // Offer the next beat, or noise while beat_valid_i is low
  if (!beat_offered_ && running_ && beat_index_ < beats_.size() && !random_.chance(traffic_.beat_idle))
    beat_offered_ = true;
  uint32_t* beat_words = top_->beat_i.data();
  top_->beat_valid_i = beat_offered_;
  if (beat_offered_) {
    const Beat& beat = beats_[beat_index_];
    set_bits(beat_words, kBeatLast, 1, beat.last);
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      set_bits(beat_words, kBeatPart + lane * kBucketWidth, kBucketWidth, beat.part[lane]);
      set_bits(beat_words, kBeatData + lane * 64, 64, beat.data[lane]);
    }
    set_bits(beat_words, kBeatStart, kLanes, beat.tuple_start);
    set_bits(beat_words, kBeatValid, kLanes, beat.lane_valid);
  } else {
    for (unsigned word = 0; word < kBeatWords; ++word) beat_words[word] = uint32_t(random_.next());
  }

  // Answer head reads two cycles on, and hold the data until the bank's next read
  uint32_t* head_words = top_->head_rdata_i.data();
  for (unsigned bank = 0; bank < kBanks; ++bank) {
    std::deque<PendingData>& pending = head_pending_[bank];
    if (!pending.empty() && pending.front().cycle == cycle_) {
      const HeadEntry& entry = heads_[pending.front().row * kBanks + bank];
      head_out_[bank] = uint64_t(entry.node) << kEntryNode | uint64_t(entry.has_node) << kEntryHasNode |
                        uint64_t(entry.flag) << kEntryFlag | uint64_t(entry.number) << kEntryNumber;
      pending.pop_front();
    }
    set_bits(head_words, bank * kEntryWidth, kEntryWidth, head_out_[bank]);
  }

  // Answer node reads two cycles on, with other data in every other cycle
  uint32_t* row_words = top_->node_rdata_i.data();
  uint32_t* link_words = top_->link_rdata_i.data();
  uint64_t junk = random_.next();
  for (unsigned bank = 0; bank < kBanks; ++bank) {
    std::deque<PendingData>& pending = node_pending_[bank];
    bool due = !pending.empty() && pending.front().cycle == cycle_;
    size_t row = due ? size_t(pending.front().row) * kBanks + bank : 0;
    for (unsigned lane = 0; lane < kTupleLanesMax; ++lane)
      set_lane(row_words, bank * kRowBits + lane * 64, due ? rows_[row][lane] : junk ^ lane);
    for (unsigned slot = 0; slot < 8; ++slot)
      set_bits(link_words, bank * kLinkRowBits + slot * kNodeWidth, kNodeWidth,
               due ? links_[row][slot] : (junk >> (slot * 4)) & 0x7fff);
    if (due) pending.pop_front();
  }

  // Take tokens with random backpressure
  uint32_t ready = 0;
  for (unsigned port = 0; port < kPorts; ++port) {
    bool on = true;
    if (stall_left_[port]) {
      --stall_left_[port];
      on = false;
    } else if (random_.chance(traffic_.token_stall)) {
      stall_left_[port] = unsigned(random_.range(0, std::max(1u, traffic_.stall_burst_max)));
      on = false;
    }
    token_ready_[port] = on && running_;
    if (on) ready |= 1u << port;
  }
  top_->token_ready_i = ready;

  // Read contexts a cycle after their tokens and return them after the last read,
  // or read in the cycle a token is taken and return in the next, as emit does
  uint32_t reads = 0;
  uint32_t frees = 0;
  uint32_t free_valid = 0;
  const uint32_t* offered = top_->token_o.data();
  for (unsigned port = 0; port < kPorts; ++port) {
    unsigned read_context = unsigned(random_.below(kContexts));
    if (traffic_.eager_emit) {
      read_driven_[port] = token_ready_[port] && (top_->token_valid_o >> port & 1);
      if (read_driven_[port]) {
        read_context = unsigned(get_bits(offered, port * kTokenWidth + kTokenContext, kContextWidth));
        eager_context_[port] = read_context;
      }
    } else {
      read_driven_[port] = !reads_[port].empty() && reads_[port].front().cycle <= cycle_;
      if (read_driven_[port]) read_context = reads_[port].front().context;
    }
    reads |= read_context << (port * kContextWidth);
    free_driven_[port] = !frees_[port].empty() && frees_[port].front().cycle <= cycle_;
    unsigned free_context = free_driven_[port] ? frees_[port].front().context : unsigned(random_.below(kContexts));
    frees |= free_context << (port * kContextWidth);
    if (free_driven_[port]) free_valid |= 1u << port;
  }
  top_->context_read_i = reads;
  top_->context_free_i = frees;
  top_->context_free_valid_i = free_valid;
}

void ProbeBench::sample() {
  if (!top_->rst_ni) return;

  // Beats
  if (beat_offered_ && top_->beat_ready_o) {
    if (beat_index_ == 0) stats_.first_beat_cycle = cycle_;
    if (beats_[beat_index_].last) last_beat_taken_ = true;
    ++beat_index_;
    beat_offered_ = false;
    last_progress_ = cycle_;
  }

  // Table reads
  const uint32_t* head_rows = top_->head_read_row_o.data();
  for (unsigned bank = 0; bank < kBanks; ++bank) {
    if (!(top_->head_read_valid_o >> bank & 1)) continue;
    if (!running_ && !abort_level_) fail("head read of bank " + std::to_string(bank) + " outside a run");
    unsigned row = unsigned(get_bits(head_rows, bank * kHeadRowWidth, kHeadRowWidth));
    if ((row * kBanks + bank) >> config_.bucket_bits)
      fail("head read of bucket " + std::to_string(row * kBanks + bank) + " beyond the bucket bits");
    head_pending_[bank].push_back(PendingData{cycle_ + 2, row});
  }
  const uint32_t* node_rows = top_->node_read_row_o.data();
  for (unsigned bank = 0; bank < kBanks; ++bank) {
    if (!(top_->node_read_valid_o >> bank & 1)) continue;
    if (!running_ && !abort_level_) fail("node read of bank " + std::to_string(bank) + " outside a run");
    unsigned row = unsigned(get_bits(node_rows, bank * kNodeRowWidth, kNodeRowWidth));
    if ((size_t(row) * kBanks + bank) * (64 / build_bytes()) >= node_count_)
      fail("node read beyond the node store, bank " + std::to_string(bank) + " row " + std::to_string(row));
    node_pending_[bank].push_back(PendingData{cycle_ + 2, row});
  }

  // Tuples read for tokens in the previous cycle
  const uint32_t* tuple_words = top_->context_tuple_o.data();
  for (unsigned port = 0; port < kPorts; ++port) {
    if (tuple_due_[port]) {
      unsigned context = tuple_context_[port];
      Session& session = sessions_[context];
      std::string tuple(probe_bytes(), '\0');
      for (unsigned lane = 0; lane < kTupleLanesMax; ++lane) {
        uint64_t value = get_lane(tuple_words, port * kRowBits + lane * 64);
        if (lane * 8 < probe_bytes())
          std::memcpy(&tuple[lane * 8], &value, 8);
        else if (value)
          fail("context " + std::to_string(context) + " tuple has nonzero lane " + std::to_string(lane));
      }
      if (!session.have_tuple) {
        session.tuple = tuple;
        session.have_tuple = true;
      } else if (session.tuple != tuple) {
        fail("context " + std::to_string(context) + " read as " + lanes_text(tuple) + " after " +
             lanes_text(session.tuple));
      }
      if (--session.reads_left == 0 && session.closed && !traffic_.eager_emit) {
        unsigned delay = unsigned(random_.range(0, traffic_.free_delay_max));
        frees_[port].push_back(Read{context, cycle_ + 1 + delay});
      }
    }
    tuple_due_[port] = read_driven_[port];
    if (read_driven_[port] && traffic_.eager_emit) {
      tuple_context_[port] = eager_context_[port];
    } else if (read_driven_[port]) {
      tuple_context_[port] = reads_[port].front().context;
      reads_[port].pop_front();
    }
  }

  // Returned contexts
  for (unsigned port = 0; port < kPorts; ++port) {
    if (!free_driven_[port]) continue;
    unsigned context = frees_[port].front().context;
    frees_[port].pop_front();
    Session& session = sessions_[context];
    auto expected = expected_.find(session.tuple);
    if (expected == expected_.end()) fail("tokens for probe tuple " + lanes_text(session.tuple) + ", expected none");
    if (!(session.outcome == expected->second)) {
      std::ostringstream text;
      text << "probe tuple " << lanes_text(session.tuple) << " gave " << session.outcome.matches.size()
           << " matches and defer " << session.outcome.defer << ", expected "
           << expected->second.matches.size() << " matches and defer " << expected->second.defer;
      for (size_t index = 0; index < std::min(session.outcome.matches.size(), expected->second.matches.size());
           ++index) {
        if (session.outcome.matches[index] != expected->second.matches[index]) {
          text << ", match " << index << " is " << lanes_text(session.outcome.matches[index]) << " not "
               << lanes_text(expected->second.matches[index]);
          break;
        }
      }
      fail(text.str());
    }
    ++observed_count_[session.tuple];
    stats_.matches += session.outcome.matches.size();
    stats_.defers += session.outcome.defer;
    ++stats_.sessions;
    session = Session();
    last_progress_ = cycle_;
  }

  // Tokens
  const uint32_t* token_words = top_->token_o.data();
  for (unsigned port = 0; port < kPorts; ++port) {
    bool valid = top_->token_valid_o >> port & 1;
    if (valid && !running_ && !abort_level_) fail("token on port " + std::to_string(port) + " outside a run");
    if (valid && token_ready_[port]) {
      std::vector<uint32_t> words((kTokenWidth + 31) / 32);
      for (unsigned bit = 0; bit < kTokenWidth; bit += 32) {
        unsigned width = std::min(32u, kTokenWidth - bit);
        words[bit / 32] = uint32_t(get_bits(token_words, port * kTokenWidth + bit, width));
      }
      take_token(port, words.data());
    }
  }

  // Phase end
  if (top_->done_o) {
    if (!running_) fail("done_o outside a run");
    if (done_seen_) fail("done_o pulsed twice");
    if (!last_beat_taken_) fail("done_o before the last beat was taken");
    done_seen_ = true;
    stats_.done_cycle = cycle_;
  }
}

void ProbeBench::take_token(unsigned port, const uint32_t* words) {
  unsigned context = unsigned(get_bits(words, kTokenContext, kContextWidth));
  unsigned kind = unsigned(get_bits(words, kTokenKind, 2));
  bool last = get_bits(words, kTokenLast, 1);
  std::string where = "token for context " + std::to_string(context) + " on port " + std::to_string(port);
  if ((context & 1) != port) fail(where + ": wrong port");
  Session& session = sessions_[context];
  if (session.closed) fail(where + ": token after the context's last token");
  if (!session.open) {
    session = Session();
    session.open = true;
  }
  ++session.tokens;
  ++tokens_seen_;
  last_progress_ = cycle_;

  if (kind == kKindMatch) {
    std::string tuple(build_bytes(), '\0');
    for (unsigned lane = 0; lane < kTupleLanesMax; ++lane) {
      uint64_t value = get_lane(words, kTokenTuple + lane * 64);
      if (lane * 8 < build_bytes())
        std::memcpy(&tuple[lane * 8], &value, 8);
      else if (value)
        fail(where + ": build tuple has nonzero lane " + std::to_string(lane));
    }
    session.outcome.matches.push_back(tuple);
  } else if (kind == kKindDefer) {
    if (session.tokens != 1) fail(where + ": DEFER after another token");
    session.outcome.defer = true;
  } else if (kind == kKindRetire) {
    if (!last) fail(where + ": RETIRE without last");
    if (session.tokens == 1) fail(where + ": RETIRE as the only token, the context should have been freed by probe");
  } else {
    fail(where + ": unknown kind " + std::to_string(kind));
  }
  if (last) session.closed = true;

  // Read the probe tuple for every token
  ++session.reads_left;
  if (!traffic_.eager_emit) {
    reads_[port].push_back(Read{context, cycle_ + 1});
  } else if (last) {
    frees_[port].push_back(Read{context, cycle_ + 1});
  }
}

}  // namespace bp_probe_tb
