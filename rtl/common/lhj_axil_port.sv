// AXI4-Lite subordinate port

`include "lhj_assert.svh"

module lhj_axil_port
  import lhj_pkg::*;
#(
    localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8,
    localparam int unsigned WORD_LSB = 2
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

    // Write in the cycle of its last handshake
    output logic                   write_arrive_o,
    output logic [AXIL_ADDR_W-1:0] arrive_addr_o,
    output logic [AXIL_DATA_W-1:0] arrive_data_o,
    output logic [AXIL_STRB_W-1:0] arrive_strb_o,

    // Write to the registers, a cycle later
    output logic                   write_go_o,
    output logic [AXIL_ADDR_W-1:0] write_addr_o,
    output logic [AXIL_DATA_W-1:0] write_data_o,
    output logic [AXIL_STRB_W-1:0] write_strb_o,

    // Read of the registers, data taken in the same cycle
    output logic                   read_go_o,
    output logic [AXIL_ADDR_W-1:0] read_addr_o,
    input  logic [AXIL_DATA_W-1:0] read_data_i
);

  // Write channel
  logic                          aw_held_q;
  logic [AXIL_ADDR_W-1:WORD_LSB] aw_word_q;
  logic                          w_held_q;
  logic [       AXIL_DATA_W-1:0] w_data_q;
  logic [       AXIL_STRB_W-1:0] w_strb_q;
  logic                          awready_q;
  logic                          wready_q;
  logic                          bvalid_q;
  logic                          aw_handshake;
  logic                          w_handshake;
  logic                          write_go;
  logic                          aw_held_d;
  logic                          w_held_d;
  logic                          bvalid_d;

  // Read channel
  logic                          arready_q;
  logic                          read_go_q;
  logic [AXIL_ADDR_W-1:WORD_LSB] ar_word_q;
  logic                          rvalid_q;
  logic [       AXIL_DATA_W-1:0] rdata_q;
  logic                          ar_handshake;
  logic                          rvalid_d;

  // Registers sit on word addresses.
  logic                          unused_bits;
  assign unused_bits = ^{s_axil_awaddr_i[WORD_LSB-1:0], s_axil_araddr_i[WORD_LSB-1:0]};

  // Accept AW and W in any order and write once both are held
  assign aw_handshake = awready_q && s_axil_awvalid_i;
  assign w_handshake = wready_q && s_axil_wvalid_i;
  assign write_go = aw_held_q && w_held_q;
  assign aw_held_d = !write_go && (aw_held_q || aw_handshake);
  assign w_held_d = !write_go && (w_held_q || w_handshake);
  assign bvalid_d = write_go || (bvalid_q && !s_axil_bready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
    end else begin
      aw_held_q <= aw_held_d;
      w_held_q  <= w_held_d;
      awready_q <= !aw_held_d && !write_go && !bvalid_d;
      wready_q  <= !w_held_d && !write_go && !bvalid_d;
      bvalid_q  <= bvalid_d;
    end
  end

  // Hold the address and data of the write in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_word_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
    end else begin
      if (aw_handshake) aw_word_q <= s_axil_awaddr_i[AXIL_ADDR_W-1:WORD_LSB];
      if (w_handshake) begin
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
    end
  end

  assign s_axil_awready_o = awready_q;
  assign s_axil_wready_o = wready_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = AXI_RESP_OKAY;

  // Show the write as its last handshake completes
  assign write_arrive_o = aw_held_d && w_held_d;
  assign arrive_addr_o = {
    aw_held_q ? aw_word_q : s_axil_awaddr_i[AXIL_ADDR_W-1:WORD_LSB], WORD_LSB'(0)
  };
  assign arrive_data_o = w_held_q ? w_data_q : s_axil_wdata_i;
  assign arrive_strb_o = w_held_q ? w_strb_q : s_axil_wstrb_i;

  assign write_go_o = write_go;
  assign write_addr_o = {aw_word_q, WORD_LSB'(0)};
  assign write_data_o = w_data_q;
  assign write_strb_o = w_strb_q;

  // Accept a read and return its data two cycles later
  assign ar_handshake = arready_q && s_axil_arvalid_i;
  assign rvalid_d = read_go_q || (rvalid_q && !s_axil_rready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_q <= 1'b0;
      read_go_q <= 1'b0;
      ar_word_q <= '0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
    end else begin
      arready_q <= !ar_handshake && !read_go_q && !rvalid_d;
      read_go_q <= ar_handshake;
      if (ar_handshake) ar_word_q <= s_axil_araddr_i[AXIL_ADDR_W-1:WORD_LSB];
      rvalid_q <= rvalid_d;
      if (read_go_q) rdata_q <= read_data_i;
    end
  end

  assign read_go_o = read_go_q;
  assign read_addr_o = {ar_word_q, WORD_LSB'(0)};

  assign s_axil_arready_o = arready_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = AXI_RESP_OKAY;

  // Handshakes
  `LHJ_ASSERT_HANDSHAKE(BHold_A, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `LHJ_ASSERT_HANDSHAKE(RHold_A, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `LHJ_ASSERT(OneAddress_A, aw_handshake |-> !aw_held_q && !bvalid_q)
  `LHJ_ASSERT(OneData_A, w_handshake |-> !w_held_q && !bvalid_q)
  `LHJ_ASSERT(OneRead_A, ar_handshake |-> !read_go_q && !rvalid_q)
  `LHJ_ASSERT(ArriveBeforeGo_A, write_arrive_o |=> write_go && write_addr_o == $past(arrive_addr_o)
                                && w_data_q == $past(arrive_data_o) && w_strb_q == $past
                                (arrive_strb_o))
  `LHJ_ASSERT_KNOWN(AwKnown_A, s_axil_awvalid_i, s_axil_awaddr_i)
  `LHJ_ASSERT_KNOWN(WKnown_A, s_axil_wvalid_i, {s_axil_wdata_i, s_axil_wstrb_i})
  `LHJ_ASSERT_KNOWN(ArKnown_A, s_axil_arvalid_i, s_axil_araddr_i)

endmodule
