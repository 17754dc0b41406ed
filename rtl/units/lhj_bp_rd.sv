// Engine read manager

`include "lhj_assert.svh"

module lhj_bp_rd
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read command
    input  logic     start_i,
    input  bp_read_t read_i,
    input  logic     abort_i,
    output logic     error_o,
    output logic     chain_error_o,
    output logic     idle_o,

    // AXI4 read address
    output logic [  RD_ID_W-1:0] m_axi_arid_o,
    output logic [   ADDR_W-1:0] m_axi_araddr_o,
    output logic [AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,

    // AXI4 read data
    input  logic [RD_ID_W-1:0] m_axi_rid_i,
    input  logic [ DATA_W-1:0] m_axi_rdata_i,
    input  logic [        1:0] m_axi_rresp_i,
    input  logic               m_axi_rlast_i,
    input  logic               m_axi_rvalid_i,
    output logic               m_axi_rready_o,

    // Tuple beats
    output logic  beat_valid_o,
    input  logic  beat_ready_i,
    output beat_t beat_o
);

endmodule
