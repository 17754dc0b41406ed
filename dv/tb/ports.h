// Port snapshot

#pragma once

#include <array>
#include <cstdint>

namespace tb {

using Beat = std::array<uint32_t, 8>;

// Values seen in one cycle, just before the rising edge
struct PortSample {
  bool rst_n = false;

  bool ar_valid = false, ar_ready = false;
  uint8_t ar_id = 0, ar_len = 0, ar_size = 0, ar_burst = 0;
  uint64_t ar_addr = 0;

  bool r_valid = false, r_ready = false, r_last = false;
  uint8_t r_id = 0, r_resp = 0;

  bool aw_valid = false, aw_ready = false;
  uint8_t aw_id = 0, aw_len = 0, aw_size = 0, aw_burst = 0;
  uint64_t aw_addr = 0;

  bool w_valid = false, w_ready = false, w_last = false;
  uint32_t w_strb = 0;
  Beat w_data{};

  bool b_valid = false, b_ready = false;
  uint8_t b_id = 0, b_resp = 0;

  bool lite_aw_valid = false, lite_aw_ready = false;
  bool lite_w_valid = false, lite_w_ready = false;
  bool lite_b_valid = false, lite_b_ready = false;
  bool lite_ar_valid = false, lite_ar_ready = false;
  bool lite_r_valid = false, lite_r_ready = false;
  uint8_t lite_b_resp = 0, lite_r_resp = 0;
  uint32_t lite_r_data = 0;

  bool irq = false;
};

// Memory-side inputs for one cycle
struct HbmDrive {
  bool ar_ready = false;
  bool r_valid = false, r_last = false;
  uint8_t r_id = 0, r_resp = 0;
  Beat r_data{};
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  uint8_t b_id = 0, b_resp = 0;
};

// Register-side inputs for one cycle
struct LiteDrive {
  bool aw_valid = false;
  uint16_t aw_addr = 0;
  bool w_valid = false;
  uint32_t w_data = 0;
  uint8_t w_strb = 0;
  bool b_ready = false;
  bool ar_valid = false;
  uint16_t ar_addr = 0;
  bool r_ready = false;
};

}  // namespace tb
