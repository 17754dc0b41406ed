// AXI protocol checker

#include "protocol_checker.h"

#include <algorithm>
#include <utility>

namespace tb {

void ProtocolChecker::reset() {
  since_release_ = 0;
  have_previous_ = false;
  read_ids_.clear();
  write_ids_.clear();
  aw_lengths_.clear();
  w_lasts_.clear();
  w_beat_ = 0;
  error_seen = false;
  read_error_first = false;
  cut_name = "the error response";
}

void ProtocolChecker::fail(uint64_t cycle, const std::string& what) const {
  throw TestFailure(format("protocol: %s at cycle %llu", what.c_str(), (unsigned long long)cycle));
}

static bool erase_id(std::vector<unsigned>& ids, unsigned id) {
  auto it = std::find(ids.begin(), ids.end(), id);
  if (it == ids.end()) return false;
  ids.erase(it);
  return true;
}

void ProtocolChecker::check_read_request(const PortSample& s, uint64_t cycle) const {
  const uint64_t first = s.ar_addr;
  const uint64_t last = s.ar_addr + uint64_t(s.ar_len) * kBeatBytes;
  for (const auto& window : read_windows) {
    if (window.begin == window.end) continue;
    const uint64_t low = window.begin & ~uint64_t(kBeatBytes - 1);
    if (first >= low && last < window.end) return;
  }
  fail(cycle, format("read %s len %u has a beat outside every pending input range", hex(s.ar_addr).c_str(), s.ar_len));
}

void ProtocolChecker::match_write_data(uint64_t cycle) {
  while (!aw_lengths_.empty() && !w_lasts_.empty()) {
    const unsigned length = aw_lengths_.front();
    const bool last = w_lasts_.front();
    w_lasts_.pop_front();
    if (last != (w_beat_ == length))
      fail(cycle, format("WLAST %u on beat %u of a burst with AWLEN %u", unsigned(last), w_beat_, length));
    if (w_beat_ == length) {
      aw_lengths_.pop_front();
      w_beat_ = 0;
    } else {
      ++w_beat_;
    }
  }
}

// Names of the ready, valid and interrupt outputs that are high
static std::string active_outputs(const PortSample& s) {
  const std::pair<bool, const char*> outputs[] = {
      {s.lite_aw_ready, "s_axil_awready_o"}, {s.lite_w_ready, "s_axil_wready_o"}, {s.lite_b_valid, "s_axil_bvalid_o"},
      {s.lite_ar_ready, "s_axil_arready_o"}, {s.lite_r_valid, "s_axil_rvalid_o"}, {s.ar_valid, "m_axi_arvalid_o"},
      {s.r_ready, "m_axi_rready_o"},         {s.aw_valid, "m_axi_awvalid_o"},     {s.w_valid, "m_axi_wvalid_o"},
      {s.b_ready, "m_axi_bready_o"},         {s.irq, "irq_o"}};
  std::string names;
  for (const auto& [high, name] : outputs)
    if (high) names += (names.empty() ? "" : ", ") + std::string(name);
  return names;
}

void ProtocolChecker::observe(const PortSample& s, uint64_t cycle) {
  const bool any_active = s.lite_aw_ready || s.lite_w_ready || s.lite_ar_ready || s.lite_b_valid ||
                          s.lite_r_valid || s.ar_valid || s.aw_valid || s.w_valid || s.r_ready || s.b_ready || s.irq;

  // Check quiet ports in every reset cycle, the first included, because the reset is asynchronous.
  // The first cycle of the run is left out. From a random initial state the
  // synchronized reset may start low, and the simulator then resets the flops
  // behind it only at the first clock edge, where silicon would hold them at once.
  const bool first = !started_;
  started_ = true;
  if (!s.rst_n) {
    if (any_active && !first) fail(cycle, format("%s high in reset", active_outputs(s).c_str()));
    reset();
    return;
  }
  if (since_release_ < kResetTail) {
    if (any_active)
      fail(cycle, format("%s high %u cycles after the rise of rst_ni, before the outputs leave reset",
                         active_outputs(s).c_str(), since_release_));
    ++since_release_;
    return;
  }

  // Check the ready outputs that stay high outside reset
  if (!s.r_ready) fail(cycle, "RREADY low outside reset");
  if (!s.b_ready) fail(cycle, "BREADY low outside reset");

  // Check held requests
  const PortSample& p = previous_;
  if (have_previous_ && p.ar_valid && !p.ar_ready) {
    if (!s.ar_valid) fail(cycle, "ARVALID dropped before ARREADY");
    if (s.ar_addr != p.ar_addr || s.ar_id != p.ar_id || s.ar_len != p.ar_len || s.ar_size != p.ar_size ||
        s.ar_burst != p.ar_burst)
      fail(cycle, "AR payload changed before ARREADY");
  }
  if (have_previous_ && p.aw_valid && !p.aw_ready) {
    if (!s.aw_valid) fail(cycle, "AWVALID dropped before AWREADY");
    if (s.aw_addr != p.aw_addr || s.aw_id != p.aw_id || s.aw_len != p.aw_len || s.aw_size != p.aw_size ||
        s.aw_burst != p.aw_burst)
      fail(cycle, "AW payload changed before AWREADY");
  }
  if (have_previous_ && p.w_valid && !p.w_ready) {
    if (!s.w_valid) fail(cycle, "WVALID dropped before WREADY");
    if (s.w_data != p.w_data || s.w_strb != p.w_strb || s.w_last != p.w_last)
      fail(cycle, "W payload changed before WREADY");
  }

  // Watch for new requests after an error response
  if (watch_abort && error_seen && cycle > first_error_cycle) {
    const bool new_ar = s.ar_valid && !(have_previous_ && p.ar_valid && !p.ar_ready);
    const bool new_aw = s.aw_valid && !(have_previous_ && p.aw_valid && !p.aw_ready);
    if (new_ar) fail(cycle, format("ARVALID newly asserted (%s) after %s of cycle %llu", hex(s.ar_addr).c_str(),
                                   cut_name.c_str(), (unsigned long long)first_error_cycle));
    if (new_aw) fail(cycle, format("AWVALID newly asserted (%s) after %s of cycle %llu", hex(s.aw_addr).c_str(),
                                   cut_name.c_str(), (unsigned long long)first_error_cycle));
  }
  if (s.ar_valid || s.aw_valid || s.w_valid) ++request_valid_cycles;

  // Check a read request
  if (s.ar_valid && s.ar_ready) {
    if (s.ar_size != kSizeBeat) fail(cycle, format("ARSIZE %u", s.ar_size));
    if (s.ar_burst != kBurstIncr) fail(cycle, format("ARBURST %u", s.ar_burst));
    if (s.ar_len > 15) fail(cycle, format("ARLEN %u", s.ar_len));
    if (s.ar_addr % kBeatBytes) fail(cycle, format("ARADDR %s not 32-byte aligned", hex(s.ar_addr).c_str()));
    if (s.ar_addr % 512 + (uint64_t(s.ar_len) + 1) * kBeatBytes > 512)
      fail(cycle, format("read %s len %u crosses a 512-byte boundary", hex(s.ar_addr).c_str(), s.ar_len));
    if (std::count(read_ids_.begin(), read_ids_.end(), s.ar_id))
      fail(cycle, format("ARID %u reused while outstanding", s.ar_id));
    if (read_ids_.size() >= 16) fail(cycle, "more than 16 reads outstanding");
    if (check_read_windows) check_read_request(s, cycle);
    read_ids_.push_back(s.ar_id);
  }

  // Retire read data
  if (s.r_valid && s.r_ready) {
    if (s.r_resp != kRespOkay && !error_seen) {
      error_seen = true;
      read_error_first = true;
      first_error_cycle = cycle;
      progress(format("[%llu] read response %u accepted for RID %u", (unsigned long long)cycle, s.r_resp, s.r_id));
    }
    if (s.r_last) erase_id(read_ids_, s.r_id);
  }

  // Check a write request
  if (s.aw_valid && s.aw_ready) {
    if (s.aw_size != kSizeBeat) fail(cycle, format("AWSIZE %u", s.aw_size));
    if (s.aw_burst != kBurstIncr) fail(cycle, format("AWBURST %u", s.aw_burst));
    const WriteRules& rules = write_rules;
    if (s.aw_len > rules.max_len) fail(cycle, format("AWLEN %u", s.aw_len));
    if (s.aw_addr % (rules.align_to_length && s.aw_len ? 64 : 32))
      fail(cycle, format("write %s len %u misaligned", hex(s.aw_addr).c_str(), s.aw_len));
    if (rules.boundary && s.aw_addr % rules.boundary + (uint64_t(s.aw_len) + 1) * kBeatBytes > rules.boundary)
      fail(cycle, format("write %s len %u crosses a %u-byte boundary", hex(s.aw_addr).c_str(), s.aw_len,
                         rules.boundary));
    if (s.aw_id >= rules.ids) fail(cycle, format("AWID %u out of range", s.aw_id));
    if (std::count(write_ids_.begin(), write_ids_.end(), s.aw_id))
      fail(cycle, format("AWID %u reused while outstanding", s.aw_id));
    if (write_ids_.size() >= rules.max_outstanding)
      fail(cycle, format("more than %u writes outstanding", rules.max_outstanding));
    write_ids_.push_back(s.aw_id);
    aw_lengths_.push_back(s.aw_len);
  }

  // Check write data
  if (s.w_valid && s.w_ready) {
    if (s.w_strb == 0) fail(cycle, "W beat with WSTRB zero");
    w_lasts_.push_back(s.w_last);
  }
  match_write_data(cycle);

  // Retire a write response
  if (s.b_valid && s.b_ready) {
    if (s.b_resp != kRespOkay && !error_seen) {
      error_seen = true;
      read_error_first = false;
      first_error_cycle = cycle;
      progress(format("[%llu] write response %u accepted for BID %u", (unsigned long long)cycle, s.b_resp, s.b_id));
    }
    if (!erase_id(write_ids_, s.b_id)) fail(cycle, format("B for AWID %u with no write outstanding", s.b_id));
  }

  previous_ = s;
  have_previous_ = true;
}

}  // namespace tb
