// Port binding of a Verilated top

#pragma once

#include <memory>

#include "ports.h"

class VerilatedContext;

namespace tb {

// Ports that every top of the project shares, so that one harness drives either
class Dut {
 public:
  virtual ~Dut() = default;
  virtual void set_clock(bool high) = 0;
  virtual void set_reset_n(bool high) = 0;
  virtual void apply(const HbmDrive& memory, const LiteDrive& lite) = 0;
  virtual void sample(PortSample& s) const = 0;
  virtual void eval() = 0;
  virtual void final() = 0;
};

// Each testbench binary defines this for its own top
std::unique_ptr<Dut> make_dut(VerilatedContext* context);

template <class Top>
class DutBinding : public Dut {
 public:
  explicit DutBinding(VerilatedContext* context) : top_(new Top(context)) {}

  void set_clock(bool high) override { top_->clk_i = high; }
  void set_reset_n(bool high) override { top_->rst_ni = high; }
  void eval() override { top_->eval(); }
  void final() override { top_->final(); }

  void apply(const HbmDrive& d, const LiteDrive& lite) override {
    Top& t = *top_;
    t.m_axi_arready_i = d.ar_ready;
    t.m_axi_rvalid_i = d.r_valid;
    t.m_axi_rid_i = d.r_id;
    t.m_axi_rresp_i = d.r_resp;
    t.m_axi_rlast_i = d.r_last;
    for (unsigned word = 0; word < 8; ++word) t.m_axi_rdata_i[word] = d.r_data[word];
    t.m_axi_awready_i = d.aw_ready;
    t.m_axi_wready_i = d.w_ready;
    t.m_axi_bvalid_i = d.b_valid;
    t.m_axi_bid_i = d.b_id;
    t.m_axi_bresp_i = d.b_resp;

    t.s_axil_awvalid_i = lite.aw_valid;
    t.s_axil_awaddr_i = lite.aw_addr;
    t.s_axil_awprot_i = 0;
    t.s_axil_wvalid_i = lite.w_valid;
    t.s_axil_wdata_i = lite.w_data;
    t.s_axil_wstrb_i = lite.w_strb;
    t.s_axil_bready_i = lite.b_ready;
    t.s_axil_arvalid_i = lite.ar_valid;
    t.s_axil_araddr_i = lite.ar_addr;
    t.s_axil_arprot_i = 0;
    t.s_axil_rready_i = lite.r_ready;
  }

  void sample(PortSample& s) const override {
    const Top& t = *top_;
    s.ar_valid = t.m_axi_arvalid_o;
    s.ar_ready = t.m_axi_arready_i;
    s.ar_id = t.m_axi_arid_o;
    s.ar_addr = t.m_axi_araddr_o;
    s.ar_len = t.m_axi_arlen_o;
    s.ar_size = t.m_axi_arsize_o;
    s.ar_burst = t.m_axi_arburst_o;

    s.r_valid = t.m_axi_rvalid_i;
    s.r_ready = t.m_axi_rready_o;
    s.r_last = t.m_axi_rlast_i;
    s.r_id = t.m_axi_rid_i;
    s.r_resp = t.m_axi_rresp_i;

    s.aw_valid = t.m_axi_awvalid_o;
    s.aw_ready = t.m_axi_awready_i;
    s.aw_id = t.m_axi_awid_o;
    s.aw_addr = t.m_axi_awaddr_o;
    s.aw_len = t.m_axi_awlen_o;
    s.aw_size = t.m_axi_awsize_o;
    s.aw_burst = t.m_axi_awburst_o;

    s.w_valid = t.m_axi_wvalid_o;
    s.w_ready = t.m_axi_wready_i;
    s.w_last = t.m_axi_wlast_o;
    s.w_strb = t.m_axi_wstrb_o;
    for (unsigned word = 0; word < 8; ++word) s.w_data[word] = t.m_axi_wdata_o[word];

    s.b_valid = t.m_axi_bvalid_i;
    s.b_ready = t.m_axi_bready_o;
    s.b_id = t.m_axi_bid_i;
    s.b_resp = t.m_axi_bresp_i;

    s.lite_aw_valid = t.s_axil_awvalid_i;
    s.lite_aw_ready = t.s_axil_awready_o;
    s.lite_w_valid = t.s_axil_wvalid_i;
    s.lite_w_ready = t.s_axil_wready_o;
    s.lite_b_valid = t.s_axil_bvalid_o;
    s.lite_b_ready = t.s_axil_bready_i;
    s.lite_b_resp = t.s_axil_bresp_o;
    s.lite_ar_valid = t.s_axil_arvalid_i;
    s.lite_ar_ready = t.s_axil_arready_o;
    s.lite_r_valid = t.s_axil_rvalid_o;
    s.lite_r_ready = t.s_axil_rready_i;
    s.lite_r_resp = t.s_axil_rresp_o;
    s.lite_r_data = t.s_axil_rdata_o;

    s.irq = t.irq_o;
  }

 private:
  std::unique_ptr<Top> top_;
};

}  // namespace tb
