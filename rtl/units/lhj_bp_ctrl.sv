// Engine control

`include "lhj_assert.svh"

module lhj_bp_ctrl
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter int unsigned TABLE_NUMBERS = (2 ** TABLE_NUMBER_W) - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite write address
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,

    // AXI4-Lite write data
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [            3:0] s_axil_wstrb_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,

    // AXI4-Lite write response
    output logic [1:0] s_axil_bresp_o,
    output logic       s_axil_bvalid_o,
    input  logic       s_axil_bready_i,

    // AXI4-Lite read address
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,

    // AXI4-Lite read data
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,

    // Job control
    output bp_job_t   job_o,
    output bp_round_t round_o,
    output bp_phase_e phase_o,
    output logic      phase_start_o,
    output logic      abort_o,
    output bp_read_t  read_o,

    // Table sweep
    output logic sweep_start_o,
    input  logic sweep_done_i,

    // Phase ends
    input logic build_done_i,
    input logic probe_done_i,

    // Stream ends and counts
    output logic                      close_o,
    output stream_e                   close_stream_o,
    input  logic                      close_done_i,
    input  logic [RESULT_COUNT_W-1:0] result_count_i,
    input  logic [         LEN_W-1:0] deferred_count_i,
    input  logic                      wr_idle_i,
    input  logic                      units_idle_i,

    // Errors
    input logic rd_error_i,
    input logic chain_error_i,
    input logic wr_error_i,

    output logic irq_o
);

endmodule
