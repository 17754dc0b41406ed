// Engine register file

`include "lhj_assert.svh"

module lhj_bp_ctrl_regs
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    localparam int unsigned RING_COUNT_W = $clog2(RING_DEPTH + 1),
    localparam int unsigned CPL_COUNT_W  = $clog2(CPL_DEPTH + 1),
    localparam int unsigned AXIL_STRB_W  = AXIL_DATA_W / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite write address
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,

    // AXI4-Lite write data
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,

    // AXI4-Lite write response
    output logic [1:0] s_axil_bresp_o,
    output logic       s_axil_bvalid_o,
    input  logic       s_axil_bready_i,

    // AXI4-Lite read address
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,

    // AXI4-Lite read data
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,

    // Engine state
    input logic                       busy_i,
    input logic                       sweeping_i,
    input logic    [RING_COUNT_W-1:0] ring_count_i,
    input logic    [ CPL_COUNT_W-1:0] cpl_count_i,
    input logic                       cpl_head_valid_i,
    input bp_cpl_t                    cpl_head_i,

    // Event sources
    input logic completion_event_i,
    input logic error_event_i,
    input logic overflow_event_i,

    // Staging words and commands
    output logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] desc_o,
    output logic                                   submit_o,
    output logic                                   cpl_pop_o,
    output logic                                   irq_o,

    // Engine control
    output logic enable_o,
    output logic abort_request_o
);

  // Register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD_INFO = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_COUNT = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_COUNT = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_HEAD_LO = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_HEAD_ROUNDS = 12'h094;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_HEAD_COUNT_LO = 12'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_HEAD_COUNT_HI = 12'h0A4;

  // Constant contents
  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h4C48_4A42;
  localparam logic [7:0] VERSION_MAJOR = 8'd0;
  localparam logic [7:0] VERSION_MINOR = 8'd1;
  localparam logic [15:0] VERSION_PATCH = 16'd0;
  localparam logic [AXIL_DATA_W-1:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR, VERSION_PATCH};
  localparam logic [AXIL_DATA_W-1:0] BUILD_INFO_VALUE = {
    1'b0, 7'(CPL_DEPTH), 1'b0, 7'(RING_DEPTH), 12'b0, 4'(BUCKET_BITS_LIMIT)
  };

  // Events
  localparam int unsigned EVENTS_W = 3;
  localparam int unsigned EVENT_COMPLETION = 0;
  localparam int unsigned EVENT_JOB_ERROR = 1;
  localparam int unsigned EVENT_SUBMIT_OVERFLOW = 2;

  // Register core
  logic    [AXIL_ADDR_W-1:0] read_addr;
  logic    [AXIL_DATA_W-1:0] read_data;
  logic    [   EVENTS_W-1:0] events_set;
  bp_cpl_t                   head;

  // The head record has no reserved field to read.
  logic                      unused_bits;
  assign unused_bits = ^head.reserved;

  lhj_regs_core #(
      .EVENTS_W(EVENTS_W)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .events_set_i    (events_set),
      .events_clear_o  (),
      .write_go_o      (),
      .write_addr_o    (),
      .write_data_o    (),
      .write_strb_o    (),
      .read_addr_o     (read_addr),
      .read_data_i     (read_data),
      .desc_o          (desc_o),
      .submit_o        (submit_o),
      .cpl_pop_o       (cpl_pop_o),
      .irq_o           (irq_o),
      .enable_o        (enable_o),
      .abort_request_o (abort_request_o)
  );

  // Collect events
  always_comb begin
    events_set = '0;
    events_set[EVENT_COMPLETION] = completion_event_i;
    events_set[EVENT_JOB_ERROR] = error_event_i;
    events_set[EVENT_SUBMIT_OVERFLOW] = overflow_event_i;
  end

  // Show the head record, or zero when the queue is empty
  assign head = cpl_head_valid_i ? cpl_head_i : '0;

  // Read the block's own registers
  always_comb begin
    read_data = '0;
    case (read_addr)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_BUILD_INFO: read_data = BUILD_INFO_VALUE;
      REG_STATUS: read_data = AXIL_DATA_W'({sweeping_i, busy_i});
      REG_RING_COUNT: read_data = AXIL_DATA_W'(ring_count_i);
      REG_CPL_COUNT: read_data = AXIL_DATA_W'(cpl_count_i);
      REG_CPL_HEAD_LO: read_data = {8'b0, head.status, head.tag};
      REG_CPL_HEAD_ROUNDS: read_data = head.rounds;
      REG_CPL_HEAD_COUNT_LO: read_data = head.count[AXIL_DATA_W-1:0];
      REG_CPL_HEAD_COUNT_HI: read_data = head.count[RESULT_COUNT_W-1:AXIL_DATA_W];
      default: ;
    endcase
  end

  // Commands
  `LHJ_ASSERT(CommandsApart_A, submit_o || cpl_pop_o |=> !submit_o && !cpl_pop_o)

endmodule
