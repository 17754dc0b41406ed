// AXI4-Lite register file

`include "lhj_assert.svh"

module lhj_ctrl_regs
  import lhj_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONTIGUOUS,
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT,
    localparam int unsigned RING_COUNT_W = $clog2(RING_DEPTH + 1),
    localparam int unsigned CPL_COUNT_W = $clog2(CPL_DEPTH + 1),
    localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8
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
    input logic                    busy_i,
    input logic [RING_COUNT_W-1:0] ring_count_i,
    input logic [ CPL_COUNT_W-1:0] cpl_count_i,
    input logic                    cpl_head_valid_i,
    input cpl_t                    cpl_head_i,

    // Event sources
    input logic completion_event_i,
    input logic error_event_i,
    input logic overflow_event_i,

    // Free-page ring
    input  logic                     page_dropped_i,
    input  logic                     page_mismatch_i,
    input  logic  [PAGE_COUNT_W-1:0] page_count_i,
    input  logic                     page_head_valid_i,
    input  page_t                    page_head_i,
    output logic                     page_push_o,
    output page_t                    page_push_page_o,
    output logic                     page_discard_o,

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
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_HEAD_HI = 12'h094;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAGE_PUSH_LO = 12'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAGE_PUSH_HI = 12'h0A4;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAGE_COUNT = 12'h0A8;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAGE_THRESHOLD = 12'h0AC;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAGE_HEAD_LO = 12'h0B0;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAGE_HEAD_HI = 12'h0B4;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAGE_DISCARD = 12'h0B8;

  // Paged registers read zero and ignore writes in the contiguous build
  localparam bit PAGED = (BUILD == BUILD_PAGED);
  localparam int unsigned PAGE_HI_W = ADDR_W - AXIL_DATA_W;
  localparam int unsigned PAGE_LO_W = AXIL_DATA_W - PAGE_LSB;

  // Constant contents
  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h4C48_4A50;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [15:0] VERSION_PATCH = 16'd5;
  localparam logic [AXIL_DATA_W-1:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR, VERSION_PATCH};
  localparam logic [AXIL_DATA_W-1:0] BUILD_INFO_VALUE = {
    1'b0, 7'(CPL_DEPTH), 1'b0, 7'(RING_DEPTH), 4'b0, 4'(PARTITION_BITS_MAX), 7'b0, BUILD
  };

  // Events
  localparam int unsigned EVENTS_W = 6;
  localparam int unsigned EVENT_COMPLETION = 0;
  localparam int unsigned EVENT_JOB_ERROR = 1;
  localparam int unsigned EVENT_SUBMIT_OVERFLOW = 2;
  localparam int unsigned EVENT_PAGES_LOW = 3;
  localparam int unsigned EVENT_PAGE_DROPPED = 4;
  localparam int unsigned EVENT_PAGE_MISMATCH = 5;

  // Register core
  logic                     write_go;
  logic  [ AXIL_ADDR_W-1:0] write_addr;
  logic  [ AXIL_DATA_W-1:0] write_data;
  logic  [ AXIL_STRB_W-1:0] write_strb;
  logic  [ AXIL_ADDR_W-1:0] read_addr;
  logic  [ AXIL_DATA_W-1:0] read_data;
  logic  [    EVENTS_W-1:0] events_set;
  logic  [    EVENTS_W-1:0] events_clear;

  // Paged registers
  logic                     page_push_q;
  page_t                    page_push_page_q;
  logic                     page_discard_q;
  logic  [   PAGE_HI_W-1:0] page_push_hi_q;
  logic  [PAGE_COUNT_W-1:0] page_threshold_q;
  logic  [ AXIL_DATA_W-1:0] page_head_lo;
  logic  [ AXIL_DATA_W-1:0] page_head_hi;

  // The head record has no reserved field to read.
  logic                     unused_bits;
  assign unused_bits = ^cpl_head_i.reserved;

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
      .events_clear_o  (events_clear),
      .write_go_o      (write_go),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .write_strb_o    (write_strb),
      .read_addr_o     (read_addr),
      .read_data_i     (read_data),
      .desc_o          (desc_o),
      .submit_o        (submit_o),
      .cpl_pop_o       (cpl_pop_o),
      .irq_o           (irq_o),
      .enable_o        (enable_o),
      .abort_request_o (abort_request_o)
  );

  // Push and discard pages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_push_q <= 1'b0;
      page_push_page_q <= '0;
      page_discard_q <= 1'b0;
      page_push_hi_q <= '0;
      page_threshold_q <= '0;
    end else begin
      page_push_q <= PAGED && write_go && (write_addr == REG_PAGE_PUSH_LO);
      page_discard_q <= PAGED && write_go && (write_addr == REG_PAGE_DISCARD);
      if (PAGED && write_go && write_addr == REG_PAGE_PUSH_LO) begin
        page_push_page_q.addr <= {page_push_hi_q, write_data[AXIL_DATA_W-1:PAGE_LSB]};
        page_push_page_q.size <= write_data[PAGE_CODE_W-1:0];
      end
      if (PAGED && write_go && write_addr == REG_PAGE_PUSH_HI) begin
        for (int unsigned lane = 0; lane < PAGE_HI_W / 8; lane++) begin
          if (write_strb[lane]) page_push_hi_q[8*lane+:8] <= write_data[8*lane+:8];
        end
      end
      if (PAGED && write_go && write_addr == REG_PAGE_THRESHOLD) begin
        if (write_strb[0]) page_threshold_q[7:0] <= write_data[7:0];
        if (write_strb[1]) page_threshold_q[PAGE_COUNT_W-1:8] <= write_data[PAGE_COUNT_W-1:8];
      end
    end
  end

  assign page_push_o = page_push_q;
  assign page_push_page_o = page_push_page_q;
  assign page_discard_o = page_discard_q;

  // Collect events
  always_comb begin
    events_set = '0;
    events_set[EVENT_COMPLETION] = completion_event_i;
    events_set[EVENT_JOB_ERROR] = error_event_i;
    events_set[EVENT_SUBMIT_OVERFLOW] = overflow_event_i;
    events_set[EVENT_PAGES_LOW] = PAGED && (page_count_i < page_threshold_q);
    events_set[EVENT_PAGE_DROPPED] = PAGED && page_dropped_i;
    events_set[EVENT_PAGE_MISMATCH] = PAGED && page_mismatch_i;
  end

  // Show the head page, or zero when the ring is empty
  assign page_head_lo = (PAGED && page_head_valid_i) ?
      {page_head_i.addr[PAGE_LO_W-1:0], (PAGE_LSB - PAGE_CODE_W)'(0), page_head_i.size} : '0;
  assign page_head_hi = (PAGED && page_head_valid_i) ?
      AXIL_DATA_W'(page_head_i.addr[PAGE_ADDR_W-1:PAGE_LO_W]) : '0;

  // Read the block's own registers
  always_comb begin
    read_data = '0;
    case (read_addr)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_BUILD_INFO: read_data = BUILD_INFO_VALUE;
      REG_STATUS: read_data = AXIL_DATA_W'({PAGED && page_mismatch_i, busy_i});
      REG_RING_COUNT: read_data = AXIL_DATA_W'(ring_count_i);
      REG_CPL_COUNT: read_data = AXIL_DATA_W'(cpl_count_i);
      REG_CPL_HEAD_LO: begin
        if (cpl_head_valid_i) read_data = {8'b0, cpl_head_i.status, cpl_head_i.tag};
      end
      REG_CPL_HEAD_HI: begin
        if (cpl_head_valid_i) read_data = cpl_head_i.count;
      end
      REG_PAGE_PUSH_HI: read_data = AXIL_DATA_W'(page_push_hi_q);
      REG_PAGE_COUNT: read_data = PAGED ? AXIL_DATA_W'(page_count_i) : '0;
      REG_PAGE_THRESHOLD: read_data = AXIL_DATA_W'(page_threshold_q);
      REG_PAGE_HEAD_LO: read_data = page_head_lo;
      REG_PAGE_HEAD_HI: read_data = page_head_hi;
      default: ;
    endcase
  end

  // Commands
  `LHJ_ASSERT(OneCommand_A, $onehot0({submit_o, cpl_pop_o, page_push_q, page_discard_q}))
  `LHJ_ASSERT(
      PagedRegistersQuiet_A,
      PAGED || (!page_push_q && !page_discard_q && page_push_hi_q == '0 && page_threshold_q == '0))

  // Events
  `LHJ_ASSERT(PagedEventsQuiet_A, PAGED || events_set[EVENTS_W-1:EVENT_PAGES_LOW] == '0)
  `LHJ_COVER(LowMeetsClear_C, events_set[EVENT_PAGES_LOW] && events_clear[EVENT_PAGES_LOW])

endmodule
