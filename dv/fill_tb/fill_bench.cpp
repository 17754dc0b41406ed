// Fill unit bench

#include "fill_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <sstream>

#include "Vlhj_fill.h"
#include "verilated.h"

namespace fill_tb {

namespace {

// Field positions of the packed structs, counted from bit 0
constexpr unsigned kCfgIrq = 0;
constexpr unsigned kCfgTag = 1;
constexpr unsigned kCfgPageSize = 17;
constexpr unsigned kCfgHashConst = 20;
constexpr unsigned kCfgShift = 84;
constexpr unsigned kCfgPartBits = 90;
constexpr unsigned kCfgMode = 94;
constexpr unsigned kCfgKeyWidth = 95;
constexpr unsigned kCfgTupleSize = 96;
constexpr unsigned kCfgLength = 99;
constexpr unsigned kCfgMetaAddr = 131;
constexpr unsigned kCfgOutAddr = 179;
constexpr unsigned kCfgInAddr = 227;

constexpr unsigned kBeatLast = 0;
constexpr unsigned kBeatPart = 1;
constexpr unsigned kBeatStart = 49;
constexpr unsigned kBeatValid = 53;
constexpr unsigned kBeatData = 57;
constexpr unsigned kBeatWords = 10;

constexpr unsigned kLineData = 0;
constexpr unsigned kLineHead = 512;
constexpr unsigned kLineLast = 513;
constexpr unsigned kLineFirst = 516;
constexpr unsigned kLinePart = 519;
constexpr unsigned kLineWords = 17;

constexpr unsigned kPartWidth = 12;

// Lane data carries its job, partition and index so that a wrong lane can be named
constexpr unsigned kDataJobShift = 56;
constexpr unsigned kDataPartShift = 40;
constexpr uint64_t kDataIndexMask = (uint64_t(1) << kDataPartShift) - 1;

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
  if (lsb % 32 == 0 && width == 64)
    return uint64_t(words[lsb / 32]) | (uint64_t(words[lsb / 32 + 1]) << 32);
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned position = lsb + bit;
    value |= uint64_t((words[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

unsigned tuple_code(unsigned tuple_bytes) {
  switch (tuple_bytes) {
    case 8: return 0;
    case 16: return 1;
    case 32: return 2;
    case 64: return 3;
  }
  throw TestFailure("tuple size " + std::to_string(tuple_bytes) + " is not 8, 16, 32 or 64 bytes");
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%016" PRIx64, value);
  return text;
}

}  // namespace

const char* phase_name(unsigned phase) {
  static const char* const names[] = {"PHASE_IDLE",    "PHASE_FETCH", "PHASE_VALIDATE", "PHASE_CLEAR",
                                      "PHASE_HIST",    "PHASE_PREFIX", "PHASE_SCATTER", "PHASE_DRAIN",
                                      "PHASE_SETTLE",  "PHASE_META",  "PHASE_ABORT",    "PHASE_POST"};
  return phase < sizeof names / sizeof names[0] ? names[phase] : "unknown phase";
}

FillBench::FillBench(VerilatedContext* context, uint64_t seed)
    : top_(new Vlhj_fill(context, "fill")), context_(context), random_(seed) {
  context_->fatalOnError(false);
  top_->clk_i = 0;
  top_->rst_ni = 0;
  top_->phase_i = kPhaseIdle;
  top_->phase_start_i = 0;
  top_->abort_i = 0;
  top_->part_valid_i = 0;
  top_->slot_init_valid_i = 0;
  top_->line_ready_i = 0;
}

FillBench::~FillBench() { top_->final(); }

void FillBench::fail(const std::string& message) const {
  std::ostringstream text;
  text << message << " [cycle " << cycle_ << ", " << phase_name(phase_);
  if (job_) text << ", " << job_text();
  text << "]";
  throw TestFailure(text.str());
}

std::string FillBench::job_text() const {
  std::ostringstream text;
  text << "job " << job_serial_ << " (" << job_->label << ": " << job_->bits << " bits, " << job_->tuple_bytes
       << "-byte tuples, " << job_->tuples.size() << " tuples)";
  return text.str();
}

std::string FillBench::describe_lane(uint64_t data) const {
  unsigned job = unsigned(data >> kDataJobShift);
  uint64_t part = (data >> kDataPartShift) & 0xffff;
  uint64_t index = data & kDataIndexMask;
  std::ostringstream text;
  text << hex(data);
  if (job == (job_serial_ & 0xff) && part < partitions_.size() && index < partitions_[part].lanes.size())
    text << " (lane " << index << " of partition " << part << ")";
  else if (part < (1u << kPartWidth) && index < (uint64_t(1) << 32))
    text << " (lane " << index << " of partition " << part << " of job " << job << ")";
  else
    text << " (no lane of this job)";
  return text.str();
}

// Clock and check one cycle
void FillBench::step() {
  drive();
  top_->clk_i = 0;
  top_->eval();
  sample();
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError()) fail("an RTL assertion failed (message above)");
  ++cycle_;
}

void FillBench::drive() {
  top_->phase_i = phase_;
  top_->phase_start_i = phase_start_;
  top_->abort_i = abort_pulse_;

  // Present the beat, or noise while part_valid_i is low
  uint32_t* beat_words = top_->part_i.data();
  top_->part_valid_i = beat_offered_;
  if (beat_offered_) {
    const Beat& beat = beats_[beat_index_];
    set_bits(beat_words, kBeatLast, 1, beat.last);
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      set_bits(beat_words, kBeatPart + lane * kPartWidth, kPartWidth, beat.part[lane]);
      set_bits(beat_words, kBeatData + lane * 64, 64, beat.data[lane]);
    }
    set_bits(beat_words, kBeatStart, kLanes, beat.tuple_start);
    set_bits(beat_words, kBeatValid, kLanes, beat.lane_valid);
  } else {
    for (unsigned word = 0; word < kBeatWords; ++word) beat_words[word] = uint32_t(random_.next());
  }

  top_->slot_init_valid_i = slot_offered_;
  if (slot_offered_)
    top_->slot_init_i = uint16_t((slot_index_ << 4) | (first_slots_[slot_index_] << 1) | holds_[slot_index_]);
  else
    top_->slot_init_i = uint16_t(random_.below(1u << 16));

  top_->line_ready_i = line_ready_;
}

void FillBench::sample() {
  if (!top_->rst_ni) return;

  bool part_fire = beat_offered_ && top_->part_ready_o;
  bool slot_fire = slot_offered_ && top_->slot_init_ready_o;
  bool line_valid = top_->line_valid_o;
  bool line_fire = line_valid && line_ready_;
  const uint32_t* line_words = top_->line_o.data();

  // Check the line stream protocol
  if (line_stalled_ && !aborting_) {
    if (!line_valid) fail("line_valid_o dropped before its handshake");
    if (!std::equal(line_words, line_words + kLineWords, stalled_line_.words))
      fail("line_o changed while line_valid_o was held without line_ready_i");
  }
  if (line_valid && !aborting_ && phase_ != kPhaseScatter && phase_ != kPhaseDrain)
    fail(std::string("line_valid_o asserted in ") + phase_name(phase_));
  if (line_fire && !aborting_) check_line(line_words);
  line_stalled_ = line_valid && !line_ready_;
  if (line_stalled_) std::copy(line_words, line_words + kLineWords, stalled_line_.words);

  check_dones();

  // Account accepted lanes
  if (part_fire) {
    const Beat& beat = beats_[beat_index_];
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      if (!((beat.lane_valid >> lane) & 1)) continue;
      ++partitions_[beat.part[lane]].accepted;
      ++stats_.lanes;
    }
    if (beat.last) {
      last_beat_taken_ = true;
      last_beat_taken_cycle_ = cycle_;
      stats_.last_beat_cycle = cycle_;
    }
    ++beat_index_;
    ++beats_taken_;
    beat_offered_ = false;
  }
  if (slot_fire) {
    ++slot_index_;
    slot_offered_ = false;
    if (slot_index_ == first_slots_.size()) slots_sent_ = true;
  }
  if (part_fire || slot_fire || line_fire) last_progress_ = cycle_;

  // Choose the offers of the next cycle
  if (!beat_offered_ && beats_enabled_ && beat_index_ < beats_.size() && cycle_ + 1 >= beat_hold_ &&
      !random_.chance(traffic_.input_idle)) {
    if (beat_index_ == 0) stats_.first_offer_cycle = cycle_ + 1;
    beat_offered_ = true;
  }
  if (!slot_offered_ && slots_enabled_ && slot_index_ < first_slots_.size() && cycle_ + 1 >= slot_hold_ &&
      !random_.chance(traffic_.slot_idle))
    slot_offered_ = true;

  // Choose line_ready_i of the next cycle
  if (ready_forced_) {
    line_ready_ = true;
  } else if (stall_left_ > 0) {
    --stall_left_;
    line_ready_ = false;
  } else if (traffic_.stall_max > 0 && random_.chance(traffic_.stall_chance)) {
    stall_left_ = unsigned(random_.range(1, traffic_.stall_max)) - 1;
    line_ready_ = false;
  } else {
    line_ready_ = !random_.chance(traffic_.ready_drop);
  }

  phase_start_ = false;
  abort_pulse_ = false;
}

void FillBench::check_dones() {
  bool clear = top_->clear_done_o;
  bool scatter = top_->scatter_done_o;
  bool drain = top_->drain_done_o;
  if (aborting_ || !(clear || scatter || drain)) return;
  last_progress_ = cycle_;

  if (clear) {
    if (phase_ != kPhaseClear) fail(std::string("clear_done_o in ") + phase_name(phase_));
    if (clear_done_) fail("clear_done_o pulsed twice in one PHASE_CLEAR");
    clear_done_ = true;
  }
  if (scatter) {
    if (phase_ != kPhaseScatter) fail(std::string("scatter_done_o in ") + phase_name(phase_));
    if (scatter_done_) fail("scatter_done_o pulsed twice in one PHASE_SCATTER");
    if (!last_beat_taken_) fail("scatter_done_o before the beat with last was accepted");
    scatter_done_ = true;
  }
  if (drain) {
    if (phase_ != kPhaseDrain) fail(std::string("drain_done_o in ") + phase_name(phase_));
    if (drain_done_) fail("drain_done_o pulsed twice in one PHASE_DRAIN");
    for (size_t part = 0; part < partitions_.size(); ++part) {
      const Partition& partition = partitions_[part];
      if (partition.next_line == partition.lines.size()) continue;
      const ExpectedLine& line = partition.lines[partition.next_line];
      std::ostringstream text;
      text << "drain_done_o with lines missing, first: partition " << part << " line " << line.number << " of "
           << partition.lines.size() << " (slots " << line.first_slot << ".." << line.last_slot << " head "
           << line.head << ")";
      fail(text.str());
    }
    drain_done_ = true;
  }
}

void FillBench::check_line(const uint32_t* words) {
  unsigned part = unsigned(get_bits(words, kLinePart, kPartWidth));
  unsigned first = unsigned(get_bits(words, kLineFirst, 3));
  unsigned last = unsigned(get_bits(words, kLineLast, 3));
  bool head = get_bits(words, kLineHead, 1);

  std::ostringstream got;
  got << "partition " << part << " slots " << first << ".." << last << " head " << head;
  if (part >= partitions_.size()) fail("line of " + got.str() + " is beyond the job's partitions");
  Partition& partition = partitions_[part];
  if (partition.next_line >= partition.lines.size()) {
    std::ostringstream text;
    text << "extra line (" << got.str() << "), partition " << part << " has " << partition.lines.size()
         << " lines and all were emitted";
    fail(text.str());
  }

  // Compare the line with the next one of its partition
  size_t index = partition.next_line;
  const ExpectedLine& expected = partition.lines[index];
  if (first != expected.first_slot || last != expected.last_slot || head != expected.head) {
    std::ostringstream text;
    text << "partition " << part << " line " << expected.number << ": expected slots " << expected.first_slot << ".."
         << expected.last_slot << " head " << expected.head << ", got " << got.str();
    fail(text.str());
  }
  if (partition.accepted < expected.lane_end) {
    std::ostringstream text;
    text << "partition " << part << " line " << expected.number << " emitted before its lanes were accepted ("
         << partition.accepted << " of " << expected.lane_end << ")";
    fail(text.str());
  }
  for (unsigned slot = first; slot <= last; ++slot) {
    uint64_t data = get_bits(words, kLineData + slot * 64, 64);
    uint64_t want = partition.lanes[expected.lane_begin + (slot - first)];
    if (data == want) continue;
    std::ostringstream text;
    text << "partition " << part << " line " << expected.number << " (slots " << first << ".." << last
         << "): slot " << slot << " holds " << describe_lane(data) << ", expected " << describe_lane(want);
    fail(text.str());
  }

  if (expected.drained) {
    check_drain_order(part, index, expected);
  } else {
    ++full_lines_seen_;
  }
  if (expected.partial) ++stats_.partial_lines;
  ++partition.next_line;
  ++stats_.lines;
}

// Held heads and partial lines follow every full line, in partition order
void FillBench::check_drain_order(unsigned part, size_t line, const ExpectedLine& expected) {
  std::ostringstream what;
  what << (expected.head ? "held head line" : "partial line") << " of partition " << part << " (slots "
       << expected.first_slot << ".." << expected.last_slot << ")";
  if (phase_ != kPhaseDrain) fail(what.str() + " in " + phase_name(phase_));
  if (full_lines_seen_ < full_lines_) {
    std::ostringstream text;
    text << what.str() << " before every full line of the job (" << full_lines_seen_ << " of " << full_lines_
         << " seen)";
    fail(text.str());
  }
  const DrainEntry& next = drain_order_[drain_next_];
  if (next.part != part || next.line != line) {
    const ExpectedLine& want = partitions_[next.part].lines[next.line];
    std::ostringstream text;
    text << what.str() << " where the " << (want.head ? "held head line" : "partial line") << " of partition "
         << next.part << " (slots " << want.first_slot << ".." << want.last_slot << ") was due";
    fail(text.str());
  }
  ++drain_next_;
}

uint64_t FillBench::held_heads_left() const {
  uint64_t count = 0;
  for (size_t entry = drain_next_; entry < drain_order_.size(); ++entry)
    if (partitions_[drain_order_[entry].part].lines[drain_order_[entry].line].head) ++count;
  return count;
}

// Build the beats, first slots and expected lines of a job
void FillBench::prepare(const Job& job) {
  unsigned partition_count = 1u << job.bits;
  unsigned lanes_per_tuple = job.tuple_bytes / 8;
  uint64_t serial = job_serial_ & 0xff;

  partitions_.assign(partition_count, Partition());
  beats_.clear();
  first_slots_.assign(partition_count, 0);
  holds_.assign(partition_count, false);
  if (!job.counted.empty() && job.counted.size() != partition_count)
    throw TestFailure("job counts not one per partition");

  // Spread the tuples over lanes and beats
  size_t total_lanes = job.tuples.size() * lanes_per_tuple;
  beats_.resize((total_lanes + kLanes - 1) / kLanes);
  size_t lane_number = 0;
  for (uint32_t part : job.tuples) {
    if (part >= partition_count) throw TestFailure("job tuple partition beyond 2^bits");
    Partition& partition = partitions_[part];
    for (unsigned piece = 0; piece < lanes_per_tuple; ++piece, ++lane_number) {
      uint64_t data = (serial << kDataJobShift) | (uint64_t(part) << kDataPartShift) | partition.lanes.size();
      partition.lanes.push_back(data);
      Beat& beat = beats_[lane_number / kLanes];
      unsigned lane = lane_number % kLanes;
      beat.data[lane] = data;
      beat.part[lane] = part;
      beat.lane_valid |= uint8_t(1u << lane);
      if (piece == 0) beat.tuple_start |= uint8_t(1u << lane);
    }
  }

  // Fill the unused lanes of the last beat with noise
  if (!beats_.empty()) {
    Beat& beat = beats_.back();
    beat.last = true;
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      if ((beat.lane_valid >> lane) & 1) continue;
      beat.part[lane] = uint32_t(random_.below(partition_count));
      beat.data[lane] = random_.next();
    }
  }

  // Compute first slots and hold bits from the counts, as the prefix does, and cut each
  // partition's lanes into lines
  drain_order_.clear();
  drain_next_ = 0;
  full_lines_ = full_lines_seen_ = 0;
  uint64_t start = 0;
  for (unsigned part = 0; part < partition_count; ++part) {
    Partition& partition = partitions_[part];
    uint64_t count = job.counted.empty() ? partition.lanes.size() / lanes_per_tuple : job.counted[part];
    unsigned first_slot = unsigned((start * job.tuple_bytes / 8) % 8);
    bool hold = job.bits < kPartitionBitsMax && first_slot != 0 && count * lanes_per_tuple >= kSlots - first_slot;
    first_slots_[part] = first_slot;
    holds_[part] = hold;
    start += count;

    std::vector<ExpectedLine> lines;
    size_t lanes = partition.lanes.size();
    for (size_t begin = 0; begin < lanes;) {
      ExpectedLine line;
      line.number = lines.size();
      line.first_slot = unsigned((first_slot + begin) % kSlots);
      size_t take = std::min<size_t>(kSlots - line.first_slot, lanes - begin);
      line.last_slot = line.first_slot + unsigned(take) - 1;
      line.lane_begin = begin;
      line.lane_end = begin + take;
      line.partial = line.lane_end == lanes && line.last_slot != kSlots - 1;
      lines.push_back(line);
      begin += take;
    }

    // Classify the head line of a start that is not on a line
    // Only a head that completes with its hold bit set is held. One without the bit is sent as
    // it completes, like every head at 12 bits.
    bool head_line = first_slot != 0 && lanes > 0;
    bool head_complete = head_line && lanes >= kSlots - first_slot;
    bool held = head_complete && hold;
    if (held) {
      lines.front().head = true;
      ++stats_.held_heads;
    } else if (head_complete) {
      ++stats_.sent_heads;
      if (job.bits < kPartitionBitsMax) ++stats_.unheld_heads;
    } else if (head_line) {
      ++stats_.open_heads;
      if (hold) ++stats_.hold_left_open;
    }

    // Order full lines first, then the held head, then the partial line
    for (const ExpectedLine& line : lines) {
      if (line.head || line.partial) continue;
      partition.lines.push_back(line);
      ++full_lines_;
    }
    for (const ExpectedLine& line : lines) {
      if (!line.head && !line.partial) continue;
      partition.lines.push_back(line);
      partition.lines.back().drained = true;
      drain_order_.push_back({part, partition.lines.size() - 1});
    }
  }
}

void FillBench::enter_phase(Phase phase) {
  phase_ = phase;
  phase_start_ = true;
}

void FillBench::wait_for(const char* what, const bool& flag, uint64_t limit) {
  last_progress_ = cycle_;
  while (!flag) {
    step();
    if (cycle_ - last_progress_ > limit) {
      std::ostringstream text;
      text << "no handshake for " << limit << " cycles while waiting for " << what;
      fail(text.str());
    }
  }
}

void FillBench::idle_cycles(unsigned cycles) {
  for (unsigned count = 0; count < cycles; ++count) step();
}

void FillBench::reset(unsigned cycles) {
  job_ = nullptr;
  phase_ = kPhaseIdle;
  phase_start_ = false;
  abort_pulse_ = false;
  aborting_ = false;
  beat_offered_ = slot_offered_ = false;
  beats_enabled_ = slots_enabled_ = false;
  line_stalled_ = false;
  line_ready_ = false;
  top_->rst_ni = 0;
  idle_cycles(cycles);
  top_->rst_ni = 1;
  line_ready_ = true;
  idle_cycles(2);
}

void FillBench::start_job(const Job& job) {
  ++job_serial_;
  job_ = &job;
  traffic_ = Traffic();
  stats_ = JobStats();
  prepare(job);

  clear_done_ = scatter_done_ = drain_done_ = false;
  slots_sent_ = first_slots_.empty();
  last_beat_taken_ = false;
  beat_index_ = slot_index_ = 0;
  beats_taken_ = 0;

  // Load a configuration as ctrl holds it for the job
  uint32_t* cfg = top_->cfg_i.data();
  set_bits(cfg, kCfgIrq, 1, random_.below(2));
  set_bits(cfg, kCfgTag, 16, random_.next());
  set_bits(cfg, kCfgPageSize, 3, random_.below(5));
  set_bits(cfg, kCfgHashConst, 64, random_.next() | 1);
  set_bits(cfg, kCfgShift, 6, random_.next());
  set_bits(cfg, kCfgPartBits, 4, job.bits);
  set_bits(cfg, kCfgMode, 1, random_.below(2));
  set_bits(cfg, kCfgKeyWidth, 1, random_.below(2));
  set_bits(cfg, kCfgTupleSize, 3, tuple_code(job.tuple_bytes));
  set_bits(cfg, kCfgLength, 32, job.tuples.size());
  set_bits(cfg, kCfgMetaAddr, 48, random_.next() & 0xffffffffffc0ull);
  set_bits(cfg, kCfgOutAddr, 48, random_.next() & 0xffffffffffc0ull);
  set_bits(cfg, kCfgInAddr, 48, random_.next());

  enter_phase(kPhaseFetch);
  idle_cycles(unsigned(random_.range(1, 4)));
  enter_phase(kPhaseValidate);
  step();
}

void FillBench::run_clear() {
  enter_phase(kPhaseClear);
  wait_for("clear_done_o", clear_done_, 20000);

  // Stay a little longer, as ctrl does while hist is still clearing
  idle_cycles(unsigned(random_.range(0, 6)));
}

void FillBench::run_prefix(const Traffic& traffic) {
  traffic_ = traffic;
  if (!job_->tuples.empty()) {
    enter_phase(kPhaseHist);
    idle_cycles(unsigned(random_.range(2, 24)));
  }

  enter_phase(kPhasePrefix);
  slot_hold_ = cycle_ + 1 + random_.below(4);
  slots_enabled_ = true;
  wait_for("the last slot_init handshake", slots_sent_, 20000 + 4ull * traffic_.stall_max);
  slots_enabled_ = false;
  idle_cycles(unsigned(random_.range(1, 3)));
}

void FillBench::run_scatter_until(uint64_t beats, bool wait_done, bool stop_when_stalled) {
  enter_phase(kPhaseScatter);
  beat_hold_ = cycle_ + 1 + random_.below(6);
  beats_enabled_ = true;
  uint64_t begin = cycle_;
  uint64_t limit = stop_when_stalled ? 1000 : 20000 + 4ull * traffic_.stall_max;
  if (wait_done) {
    wait_for("scatter_done_o", scatter_done_, limit);
  } else {
    uint64_t last_beat = cycle_;
    while (beats_taken_ < beats) {
      uint64_t taken = beats_taken_;
      step();
      if (beats_taken_ != taken) last_beat = cycle_;
      if (cycle_ - last_beat > limit) {
        if (!stop_when_stalled) fail("no beat accepted for " + std::to_string(limit) + " cycles");
        break;
      }
    }
  }
  beats_enabled_ = false;
  stats_.scatter_cycles = cycle_ - begin;
}

void FillBench::run_drain() {
  enter_phase(kPhaseDrain);
  uint64_t begin = cycle_;
  wait_for("drain_done_o", drain_done_, 20000 + 4ull * traffic_.stall_max);
  stats_.drain_cycles = cycle_ - begin;
}

void FillBench::run_tail_phases() {
  enter_phase(kPhaseSettle);
  idle_cycles(unsigned(random_.range(2, 12)));

  // Expect the unit idle once its lines are out
  for (unsigned wait = 0; !top_->idle_o; ++wait) {
    if (wait == 32) fail("idle_o still low 32 cycles after drain_done_o");
    step();
  }

  enter_phase(kPhaseMeta);
  idle_cycles(unsigned(random_.range(2, 10)));
  enter_phase(kPhasePost);
  step();
  enter_phase(kPhaseIdle);
  idle_cycles(unsigned(random_.range(1, 4)));
}

JobStats FillBench::run_job(const Job& job, const Traffic& traffic) {
  start_job(job);
  traffic_ = traffic;
  run_clear();
  run_prefix(traffic);
  if (!job.tuples.empty()) run_scatter_until(beats_.size(), true);
  run_drain();
  run_tail_phases();
  JobStats stats = stats_;
  job_ = nullptr;
  return stats;
}

JobStats FillBench::abort_job(const Job& job, const Traffic& traffic, double fraction, bool in_drain) {
  start_job(job);
  traffic_ = traffic;
  run_clear();
  run_prefix(traffic);

  // Stop after a fraction of the beats, or of the held heads and partial lines
  if (!in_drain) {
    uint64_t target = std::max<uint64_t>(1, uint64_t(double(beats_.size()) * fraction));
    run_scatter_until(std::min<uint64_t>(target, beats_.size()), false, traffic.ready_drop >= 1.0);
  } else {
    if (!job.tuples.empty()) run_scatter_until(beats_.size(), true);
    enter_phase(kPhaseDrain);
    size_t target = size_t(double(drain_order_.size()) * fraction);
    last_progress_ = cycle_;
    while (drain_next_ < target && !drain_done_) {
      step();
      if (cycle_ - last_progress_ > 20000 + 4ull * traffic_.stall_max) fail("no line handshake in the drain");
    }
  }

  // Let an offered beat finish its handshake before the abort, unless the unit has stalled
  bool stalled = beat_offered_ && traffic.ready_drop >= 1.0;
  while (beat_offered_ && !stalled) step();

  // Pulse the abort, then empty the unit in PHASE_ABORT
  stats_.held_heads_left = held_heads_left();
  std::printf("  abort_i at cycle %llu in %s, %llu of %zu beats and %llu lines taken, %llu of %llu held heads "
              "not emitted%s\n",
              (unsigned long long)cycle_, phase_name(phase_), (unsigned long long)beats_taken_, beats_.size(),
              (unsigned long long)stats_.lines, (unsigned long long)stats_.held_heads_left,
              (unsigned long long)stats_.held_heads, line_stalled_ ? ", a line waiting for line_ready_i" : "");
  std::fflush(stdout);
  aborting_ = true;
  abort_pulse_ = true;
  ready_forced_ = true;
  line_ready_ = true;
  step();

  // Withdraw a waiting beat after the abort cycle, as hash clears its valid bits
  beat_offered_ = false;
  enter_phase(kPhaseAbort);
  step();
  for (unsigned wait = 0; !top_->idle_o; ++wait) {
    if (wait == 50000) fail("idle_o still low 50000 cycles into PHASE_ABORT");
    step();
  }
  idle_cycles(unsigned(random_.range(1, 6)));
  enter_phase(kPhasePost);
  step();
  enter_phase(kPhaseIdle);
  idle_cycles(unsigned(random_.range(1, 4)));
  aborting_ = false;
  ready_forced_ = false;
  job_ = nullptr;
  return stats_;
}

void FillBench::reset_in_scatter(const Job& job, const Traffic& traffic, double fraction) {
  start_job(job);
  traffic_ = traffic;
  run_clear();
  run_prefix(traffic);
  uint64_t target = std::max<uint64_t>(1, uint64_t(double(beats_.size()) * fraction));
  run_scatter_until(std::min<uint64_t>(target, beats_.size()), false);

  std::printf("  rst_ni low at cycle %llu, %llu of %zu beats and %llu lines taken\n", (unsigned long long)cycle_,
              (unsigned long long)beats_taken_, beats_.size(), (unsigned long long)stats_.lines);
  std::fflush(stdout);
  reset(unsigned(random_.range(1, 12)));
}

}  // namespace fill_tb
