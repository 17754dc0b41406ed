// HBM fabric model

#include "hbm_model.h"

#include <algorithm>

namespace tb {

HbmModel::HbmModel(lhj::SparseMemory& memory, uint64_t seed) : memory_(memory), rng_(seed ^ 0x4842'4D00ull) {}

void HbmModel::reset() {
  for (auto& queue : read_queues_) queue.clear();
  for (auto& queue : b_queues_) queue.clear();
  aw_queue_.clear();
  w_buffer_.clear();
  read_active_ = -1;
  read_selected_ = -1;
  b_selected_ = -1;
  aw_waiting_ = false;
}

void HbmModel::clear_logs() {
  reads_.clear();
  writes_.clear();
  byte_writes_.clear();
  read_beats_.clear();
  read_base_ = read_sequence_;
  write_base_ = write_sequence_;
}

unsigned HbmModel::latency() {
  if (config.fixed_latency) return config.fixed_cycles;
  return config.min_latency + unsigned(rng_.below(config.max_latency - config.min_latency + 1));
}

bool HbmModel::roll(double probability) { return rng_.unit() < probability; }

bool HbmModel::mapped(uint64_t addr) const {
  if (config.mapped.empty()) return true;
  for (const auto& range : config.mapped)
    if (range.contains(addr)) return true;
  return false;
}

uint8_t HbmModel::read_resp(const ReadBurst& burst, uint64_t beat_addr) const {
  for (uint64_t i = 0; i < kBeatBytes; ++i)
    if (!mapped(beat_addr + i)) return kRespDecerr;
  for (const auto& rule : config.errors) {
    if (rule.write) continue;
    if (rule.nth >= 0 && burst.sequence - read_base_ == uint64_t(rule.nth)) return rule.resp;
    if (rule.nth < 0 && rule.range.overlaps(beat_addr, beat_addr + kBeatBytes)) return rule.resp;
  }
  return kRespOkay;
}

uint8_t HbmModel::write_resp(const WriteBurst& burst, const std::vector<WriteBeat>& beats) const {
  for (size_t k = 0; k < beats.size(); ++k)
    for (unsigned i = 0; i < kBeatBytes; ++i)
      if (((beats[k].strb >> i) & 1) && !mapped(burst.addr + k * kBeatBytes + i)) return kRespDecerr;
  const uint64_t end = burst.addr + uint64_t(burst.len + 1) * kBeatBytes;
  for (const auto& rule : config.errors) {
    if (!rule.write) continue;
    if (rule.nth >= 0 && burst.sequence - write_base_ == uint64_t(rule.nth)) return rule.resp;
    if (rule.nth < 0 && rule.range.overlaps(burst.addr, end)) return rule.resp;
  }
  return kRespOkay;
}

HbmDrive HbmModel::drive(uint64_t cycle) {
  HbmDrive out;
  const bool pressure = config.backpressure;
  const bool w_room = w_buffer_.size() < config.write_buffer_beats;
  auto throttled = [&](unsigned channel) { return pressure && (config.channels & channel); };
  auto gap = [&](unsigned channel) { return config.gaps && (config.channels & channel); };
  out.ar_ready = !throttled(kChannelAr) || roll(config.ready_probability);
  out.aw_ready = !throttled(kChannelAw) || roll(config.ready_probability);
  out.w_ready = w_room && (!throttled(kChannelW) || roll(config.ready_probability));

  // Pick a read burst, keeping the oldest back while the mode or the hold asks
  int withheld = -1;
  if (hold_oldest_read || (config.oldest_read_last && reads_outstanding() > 1)) withheld = oldest_read();
  read_selected_ = read_active_;
  if (read_selected_ < 0 || config.interleave_reads) {
    read_selected_ = read_active_ == withheld ? -1 : read_active_;
    uint64_t best_cycle = UINT64_MAX, best_sequence = UINT64_MAX;
    for (unsigned id = 0; id < kReadIds; ++id) {
      if (read_queues_[id].empty() || int(id) == withheld) continue;
      const ReadBurst& head = read_queues_[id].front();
      if (head.ready_cycle > cycle) continue;
      if (head.ready_cycle < best_cycle || (head.ready_cycle == best_cycle && head.sequence < best_sequence)) {
        best_cycle = head.ready_cycle;
        best_sequence = head.sequence;
        read_selected_ = int(id);
      }
    }
  }
  if (read_selected_ >= 0 && !(gap(kChannelR) && roll(config.gap_probability))) {
    const ReadBurst& burst = read_queues_[read_selected_].front();
    const uint64_t beat_addr = burst.addr + uint64_t(burst.beat) * kBeatBytes;
    out.r_valid = true;
    out.r_id = uint8_t(read_selected_);
    out.r_last = burst.beat == burst.len;
    out.r_resp = read_resp(burst, beat_addr);
    for (unsigned word = 0; word < 8; ++word) {
      uint32_t value = 0;
      for (unsigned byte = 0; byte < 4; ++byte)
        value |= uint32_t(memory_.read(beat_addr + word * 4 + byte)) << (8 * byte);
      out.r_data[word] = value;
    }
    driven_addr_ = beat_addr;
    driven_data_ = out.r_data;
  } else {
    read_selected_ = -1;
  }

  // Pick a write response
  b_selected_ = -1;
  uint64_t best_cycle = UINT64_MAX, best_sequence = UINT64_MAX;
  for (unsigned id = 0; id < kWriteIds; ++id) {
    if (b_queues_[id].empty()) continue;
    const Response& head = b_queues_[id].front();
    if (head.ready_cycle > cycle) continue;
    if (head.ready_cycle < best_cycle || (head.ready_cycle == best_cycle && head.sequence < best_sequence)) {
      best_cycle = head.ready_cycle;
      best_sequence = head.sequence;
      b_selected_ = int(id);
    }
  }
  if (b_selected_ >= 0 && gap(kChannelB) && roll(config.gap_probability)) b_selected_ = -1;
  if (hold_b) b_selected_ = -1;
  if (b_selected_ >= 0) {
    out.b_valid = true;
    out.b_id = uint8_t(b_selected_);
    out.b_resp = b_queues_[b_selected_].front().resp;
  }

  // Place the timed error
  if (timed.armed && cycle >= timed.from_cycle) {
    if (timed.hold_aw && (!timed.fired || cycle < timed.fired_cycle + timed.hold_after)) out.aw_ready = false;
    const bool present = (!timed.on_read || out.r_valid) && (!timed.on_write || out.b_valid) &&
                         (!timed.hold_aw || aw_waiting_);
    if (!timed.fired && present) {
      if (timed.on_read) out.r_resp = timed.resp;
      if (timed.on_write) out.b_resp = timed.resp;
      timed.fired = true;
      timed.fired_cycle = cycle;
    }
  }
  return out;
}

void HbmModel::observe(const PortSample& s, uint64_t cycle) {
  aw_waiting_ = s.aw_valid && !s.aw_ready;

  // Accept a read request
  if (s.ar_valid && s.ar_ready) {
    ReadBurst burst{s.ar_addr, s.ar_len, 0, cycle + latency(), read_sequence_++};
    auto& queue = read_queues_[s.ar_id & (kReadIds - 1)];
    if (!queue.empty()) burst.ready_cycle = std::max(burst.ready_cycle, queue.back().ready_cycle);
    queue.push_back(burst);
    reads_.push_back({cycle, s.ar_addr, s.ar_len, s.ar_id, 0});
  }

  // Advance read data
  if (read_selected_ >= 0 && s.r_valid && s.r_ready) {
    if (log_read_data) read_beats_.push_back({driven_addr_, driven_data_, cycle});
    auto& queue = read_queues_[read_selected_];
    ReadBurst& burst = queue.front();
    if (burst.beat == burst.len) {
      if (burst.sequence >= read_base_ && burst.sequence - read_base_ < reads_.size())
        reads_[burst.sequence - read_base_].done_cycle = cycle;
      queue.pop_front();
      read_active_ = -1;
    } else {
      ++burst.beat;
      read_active_ = read_selected_;
    }
  }

  // Accept write address and data
  if (s.aw_valid && s.aw_ready) aw_queue_.push_back({s.aw_addr, s.aw_id, s.aw_len, cycle, write_sequence_++});
  if (s.w_valid && s.w_ready) w_buffer_.push_back({s.w_data, s.w_strb, cycle});
  while (!aw_queue_.empty() && w_buffer_.size() > aw_queue_.front().len) commit_write(cycle);

  // Retire a write response
  if (b_selected_ >= 0 && s.b_valid && s.b_ready) b_queues_[b_selected_].pop_front();
}

void HbmModel::commit_write(uint64_t cycle) {
  const WriteBurst burst = aw_queue_.front();
  aw_queue_.pop_front();
  std::vector<WriteBeat> beats(w_buffer_.begin(), w_buffer_.begin() + burst.len + 1);
  w_buffer_.erase(w_buffer_.begin(), w_buffer_.begin() + burst.len + 1);

  const uint8_t resp = write_resp(burst, beats);
  const uint32_t index = uint32_t(writes_.size());
  writes_.push_back({burst.addr, burst.id, burst.len, burst.aw_cycle, beats.back().cycle, resp});

  // Store and log strobed bytes
  for (size_t k = 0; k < beats.size(); ++k) {
    for (unsigned i = 0; i < kBeatBytes; ++i) {
      if (!((beats[k].strb >> i) & 1)) continue;
      const uint64_t addr = burst.addr + k * kBeatBytes + i;
      const uint8_t value = uint8_t(beats[k].data[i / 4] >> (8 * (i % 4)));
      byte_writes_.push_back({addr, value, index});
      if (resp == kRespOkay) memory_.write(addr, value);
    }
  }

  auto& queue = b_queues_[burst.id & (kWriteIds - 1)];
  uint64_t ready = cycle + latency();
  if (!queue.empty()) ready = std::max(ready, queue.back().ready_cycle);
  queue.push_back({resp, ready, burst.sequence});
}

// Each ID holds at most one outstanding burst, so the oldest heads its queue
int HbmModel::oldest_read() const {
  int oldest = -1;
  for (unsigned id = 0; id < kReadIds; ++id) {
    if (read_queues_[id].empty()) continue;
    if (oldest < 0 || read_queues_[id].front().sequence < read_queues_[oldest].front().sequence) oldest = int(id);
  }
  return oldest;
}

size_t HbmModel::reads_outstanding() const {
  size_t count = 0;
  for (const auto& queue : read_queues_) count += queue.size();
  return count;
}

size_t HbmModel::writes_outstanding() const {
  size_t count = aw_queue_.size();
  for (const auto& queue : b_queues_) count += queue.size();
  return count;
}

size_t HbmModel::unmatched_w_beats() const { return w_buffer_.size(); }

}  // namespace tb
