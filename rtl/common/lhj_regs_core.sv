// Shared register core

`include "lhj_assert.svh"

module lhj_regs_core
  import lhj_pkg::*;
#(
    parameter int unsigned EVENTS_W = 3,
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

    // Events
    input  logic [EVENTS_W-1:0] events_set_i,
    output logic [EVENTS_W-1:0] events_clear_o,

    // Registers of the block
    output logic                   write_go_o,
    output logic [AXIL_ADDR_W-1:0] write_addr_o,
    output logic [AXIL_DATA_W-1:0] write_data_o,
    output logic [AXIL_STRB_W-1:0] write_strb_o,
    output logic [AXIL_ADDR_W-1:0] read_addr_o,
    input  logic [AXIL_DATA_W-1:0] read_data_i,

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
  localparam logic [AXIL_ADDR_W-1:0] REG_CONTROL = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_EVENTS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_SUBMIT = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_POP = 12'h098;

  // Control fields
  localparam int unsigned CONTROL_ENABLE = 0;
  localparam int unsigned CONTROL_ABORT = 1;

  // Word addressing
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned DESC_INDEX_W = $clog2(DESC_WORDS);
  localparam int unsigned DESC_BLOCK_LSB = WORD_LSB + DESC_INDEX_W;

  // Register port
  logic                                     write_arrive;
  logic [ AXIL_ADDR_W-1:0]                  arrive_addr;
  logic [ AXIL_DATA_W-1:0]                  arrive_data;
  logic [ AXIL_STRB_W-1:0]                  arrive_strb;
  logic                                     write_go;
  logic [ AXIL_ADDR_W-1:0]                  write_addr;
  logic [ AXIL_DATA_W-1:0]                  write_data;
  logic [ AXIL_STRB_W-1:0]                  write_strb;
  logic [ AXIL_ADDR_W-1:0]                  read_addr;
  logic [ AXIL_DATA_W-1:0]                  read_data;

  // Register state
  logic [  DESC_WORDS-1:0][AXIL_DATA_W-1:0] desc_q;
  logic [    EVENTS_W-1:0]                  events_q;
  logic [    EVENTS_W-1:0]                  events_d;
  logic [    EVENTS_W-1:0]                  events_clear;
  logic [    EVENTS_W-1:0]                  irq_enable_q;
  logic                                     enable_q;
  logic                                     abort_request_q;
  logic                                     irq_q;
  logic                                     submit_q;
  logic                                     pop_q;
  logic                                     desc_write;
  logic [DESC_INDEX_W-1:0]                  desc_index;
  logic                                     desc_read;
  logic [DESC_INDEX_W-1:0]                  desc_read_index;

  // ABORT looks only at the low byte of an arriving write.
  logic                                     unused_strb;
  assign unused_strb = ^arrive_strb[AXIL_STRB_W-1:1];

  lhj_axil_port u_port (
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
      .write_arrive_o  (write_arrive),
      .arrive_addr_o   (arrive_addr),
      .arrive_data_o   (arrive_data),
      .arrive_strb_o   (arrive_strb),
      .write_go_o      (write_go),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .write_strb_o    (write_strb),
      .read_go_o       (),
      .read_addr_o     (read_addr),
      .read_data_i     (read_data)
  );

  assign write_go_o   = write_go;
  assign write_addr_o = write_addr;
  assign write_data_o = write_data;
  assign write_strb_o = write_strb;
  assign read_addr_o  = read_addr;

  // Register ABORT from the handshake rather than from write_go
  // The abort then reaches the units in the cycle after the handshake, a cycle
  // ahead of the other register writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_request_q <= 1'b0;
    end else begin
      abort_request_q <= write_arrive && (arrive_addr == REG_CONTROL) && arrive_strb[0] &&
          arrive_data[CONTROL_ABORT];
    end
  end

  assign abort_request_o = abort_request_q;

  // Decode the write
  assign desc_write = write_go &&
      (write_addr[AXIL_ADDR_W-1:DESC_BLOCK_LSB] == REG_DESC_BASE[AXIL_ADDR_W-1:DESC_BLOCK_LSB]);
  assign desc_index = write_addr[WORD_LSB+:DESC_INDEX_W];

  // Write staging words by byte
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (desc_write) begin
      for (int unsigned lane = 0; lane < AXIL_STRB_W; lane++) begin
        if (write_strb[lane]) desc_q[desc_index][8*lane+:8] <= write_data[8*lane+:8];
      end
    end
  end

  // Write enables and commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      enable_q <= 1'b0;
      submit_q <= 1'b0;
      pop_q <= 1'b0;
    end else begin
      if (write_go && write_addr == REG_IRQ_ENABLE && write_strb[0]) begin
        irq_enable_q <= write_data[EVENTS_W-1:0];
      end
      if (write_go && write_addr == REG_CONTROL && write_strb[0]) begin
        enable_q <= write_data[CONTROL_ENABLE];
      end
      submit_q <= write_go && (write_addr == REG_SUBMIT);
      pop_q <= write_go && (write_addr == REG_CPL_POP);
    end
  end

  // Clear events by writing one, and let a set in the same cycle win
  assign events_clear = (write_go && write_addr == REG_EVENTS && write_strb[0]) ?
      write_data[EVENTS_W-1:0] : '0;
  assign events_d = (events_q & ~events_clear) | events_set_i;
  assign events_clear_o = events_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      irq_q <= 1'b0;
    end else begin
      events_q <= events_d;
      irq_q <= |(events_q & irq_enable_q);
    end
  end

  assign desc_o = desc_q;
  assign submit_o = submit_q;
  assign cpl_pop_o = pop_q;
  assign irq_o = irq_q;
  assign enable_o = enable_q;

  // Select the read data
  // Every register that the core does not hold is read from the block, which
  // gives zero for an offset that it does not decode.
  assign desc_read = (read_addr[AXIL_ADDR_W-1:DESC_BLOCK_LSB] ==
                      REG_DESC_BASE[AXIL_ADDR_W-1:DESC_BLOCK_LSB]);
  assign desc_read_index = read_addr[WORD_LSB+:DESC_INDEX_W];

  always_comb begin
    case (read_addr)
      REG_CONTROL: read_data = AXIL_DATA_W'(enable_q);
      REG_EVENTS: read_data = AXIL_DATA_W'(events_q);
      REG_IRQ_ENABLE: read_data = AXIL_DATA_W'(irq_enable_q);
      default: read_data = desc_read ? desc_q[desc_read_index] : read_data_i;
    endcase
  end

  // Commands
  `LHJ_ASSERT(AbortFromControl_A, abort_request_q |-> write_go && write_addr == REG_CONTROL)
  `LHJ_ASSERT(OneCoreCommand_A, $onehot0({submit_q, pop_q}))

  // Events
  `LHJ_ASSERT(IrqFollowsEvents_A, irq_q == |($past(events_q) & $past(irq_enable_q)))
  `LHJ_COVER(SetMeetsClear_C, |(events_set_i & events_clear))

endmodule
