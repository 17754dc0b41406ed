// Registers, rings and job sequencer

`include "lhj_assert.svh"

module lhj_ctrl
  import lhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONTIGUOUS,
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,

    // AXI4-Lite write address
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [2:0]             s_axil_awprot_i,
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,

    // AXI4-Lite write data
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [3:0]             s_axil_wstrb_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,

    // AXI4-Lite write response
    output logic [1:0]             s_axil_bresp_o,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,

    // AXI4-Lite read address
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [2:0]             s_axil_arprot_i,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,

    // AXI4-Lite read data
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [1:0]             s_axil_rresp_o,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,

    // Job control
    output job_cfg_t               cfg_o,
    output phase_e                 phase_o,
    output logic                   phase_start_o,
    output logic                   abort_o,

    // Phase ends
    input  logic                   hist_clear_done_i,
    input  logic                   fill_clear_done_i,
    input  logic                   hist_count_done_i,
    input  logic                   hist_prefix_done_i,
    input  logic                   fill_scatter_done_i,
    input  logic                   fill_drain_done_i,
    input  logic                   flush_lines_empty_i,
    input  logic                   meta_done_i,
    input  logic                   units_idle_i,

    // Errors
    input  logic                   rd_error_i,
    input  logic                   wr_error_i,

    output logic                   irq_o
);

endmodule
