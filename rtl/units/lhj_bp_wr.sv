// Engine write manager

`include "lhj_assert.svh"

module lhj_bp_wr
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input  logic abort_i,
    output logic error_o,
    output logic idle_o,

    // Lines from emit
    input  logic     line_valid_i,
    output logic     line_ready_o,
    input  wr_line_t line_i,

    // AXI4 write address
    output logic [BP_WR_ID_W-1:0] m_axi_awid_o,
    output logic [    ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,

    // AXI4 write data
    output logic [DATA_W-1:0] m_axi_wdata_o,
    output logic [STRB_W-1:0] m_axi_wstrb_o,
    output logic              m_axi_wlast_o,
    output logic              m_axi_wvalid_o,
    input  logic              m_axi_wready_i,

    // AXI4 write response
    input  logic [BP_WR_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o
);

endmodule
