// Flush scheduler and write manager

`include "lhj_assert.svh"

module lhj_flush
  import lhj_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,

    // Job control
    input  job_cfg_t             cfg_i,
    input  phase_e               phase_i,
    input  logic                 abort_i,
    output logic                 error_o,
    output logic                 lines_empty_o,
    output logic                 idle_o,

    // Lines from fill
    input  logic                 line_valid_i,
    output logic                 line_ready_o,
    input  line_t                line_i,

    // Line addresses from hist
    output logic                 addr_req_valid_o,
    input  logic                 addr_req_ready_i,
    output addr_req_t            addr_req_o,
    input  logic                 addr_rsp_valid_i,
    output logic                 addr_rsp_ready_o,
    input  logic [ADDR_W-1:0]    addr_rsp_i,

    // Metadata writes
    input  logic                 meta_wr_valid_i,
    output logic                 meta_wr_ready_o,
    input  meta_wr_t             meta_wr_i,

    // AXI4 write address
    output logic [WR_ID_W-1:0]   m_axi_awid_o,
    output logic [ADDR_W-1:0]    m_axi_awaddr_o,
    output logic [AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [2:0]           m_axi_awsize_o,
    output logic [1:0]           m_axi_awburst_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,

    // AXI4 write data
    output logic [DATA_W-1:0]    m_axi_wdata_o,
    output logic [STRB_W-1:0]    m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,

    // AXI4 write response
    input  logic [WR_ID_W-1:0]   m_axi_bid_i,
    input  logic [1:0]           m_axi_bresp_i,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o
);

endmodule
