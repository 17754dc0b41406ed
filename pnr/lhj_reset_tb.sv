// Netlist reset check

`timescale 1ns / 1ps

// Select the top of the layout build
`ifdef LHJ_RESET_ENGINE
`define LHJ_RESET_DUT lhj_bp_top
`else
`define LHJ_RESET_DUT lhj_top
`endif

module lhj_reset_tb;
  import lhj_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 32;
  localparam int unsigned CONTROLS = 11;
`ifdef LHJ_RESET_ENGINE
  localparam int unsigned WRITE_ID_W = lhj_bp_pkg::BP_WR_ID_W;
`else
  localparam int unsigned WRITE_ID_W = WR_ID_W;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic skip_reset;
  int unsigned errors = 0;

  // Idle inputs
  logic [AXIL_ADDR_W-1:0] axil_addr = '0;
  logic [AXIL_DATA_W-1:0] axil_data = '0;
  logic [DATA_W-1:0] read_data = '0;

  // Control outputs
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic axil_arready;
  logic axil_rvalid;
  logic axi_arvalid;
  logic axi_rready;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;
  logic irq;
  logic [CONTROLS-1:0] controls;

  // Other outputs
  logic [1:0] axil_bresp;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic [RD_ID_W-1:0] axi_arid;
  logic [ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [WRITE_ID_W-1:0] axi_awid;
  logic [ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [DATA_W-1:0] axi_wdata;
  logic [STRB_W-1:0] axi_wstrb;
  logic axi_wlast;

  always #(HALF_PERIOD) clk = !clk;

  `LHJ_RESET_DUT u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (axil_addr),
      .s_axil_awprot_i (3'b000),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(axil_awready),
      .s_axil_wdata_i  (axil_data),
      .s_axil_wstrb_i  (4'b0000),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (axil_wready),
      .s_axil_bresp_o  (axil_bresp),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_araddr_i (axil_addr),
      .s_axil_arprot_i (3'b000),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(axil_arready),
      .s_axil_rdata_o  (axil_rdata),
      .s_axil_rresp_o  (axil_rresp),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (1'b1),
      .m_axi_arid_o    (axi_arid),
      .m_axi_araddr_o  (axi_araddr),
      .m_axi_arlen_o   (axi_arlen),
      .m_axi_arsize_o  (axi_arsize),
      .m_axi_arburst_o (axi_arburst),
      .m_axi_arvalid_o (axi_arvalid),
      .m_axi_arready_i (1'b0),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   (read_data),
      .m_axi_rresp_i   (2'b00),
      .m_axi_rlast_i   (1'b0),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (axi_rready),
      .m_axi_awid_o    (axi_awid),
      .m_axi_awaddr_o  (axi_awaddr),
      .m_axi_awlen_o   (axi_awlen),
      .m_axi_awsize_o  (axi_awsize),
      .m_axi_awburst_o (axi_awburst),
      .m_axi_awvalid_o (axi_awvalid),
      .m_axi_awready_i (1'b0),
      .m_axi_wdata_o   (axi_wdata),
      .m_axi_wstrb_o   (axi_wstrb),
      .m_axi_wlast_o   (axi_wlast),
      .m_axi_wvalid_o  (axi_wvalid),
      .m_axi_wready_i  (1'b0),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   (2'b00),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (axi_bready),
      .irq_o           (irq)
  );

  assign controls = {
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    axi_arvalid,
    axi_rready,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    irq
  };

  // Name an output by its bit in controls
  function automatic string control_name(int unsigned index);
    string names[CONTROLS] = '{
        "irq_o",
        "m_axi_bready_o",
        "m_axi_wvalid_o",
        "m_axi_awvalid_o",
        "m_axi_rready_o",
        "m_axi_arvalid_o",
        "s_axil_rvalid_o",
        "s_axil_arready_o",
        "s_axil_bvalid_o",
        "s_axil_wready_o",
        "s_axil_awready_o"
    };
    return names[index];
  endfunction

  // Check every control output against its expected level
  task automatic check_controls(string when, bit require_low);
    for (int unsigned index = 0; index < CONTROLS; index++) begin
      if ($isunknown(controls[index])) begin
        $error("reset check: %s is unknown %s", control_name(index), when);
        errors++;
      end else if (require_low && controls[index]) begin
        $error("reset check: %s is high %s", control_name(index), when);
        errors++;
      end
    end
  endtask

  initial begin
    // Leave the reset unknown to show that the check catches unknown outputs
    skip_reset = $test$plusargs("skip_reset");
    if (skip_reset) begin
      $display("reset check: reset left unknown, so the control outputs must fail");
      rst_n = 1'bx;
    end

    // Hold reset
    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD / 2);
    $display("reset check: %0d cycles in reset", RESET_CYCLES);
    check_controls("in reset", 1'b1);

    // Release reset away from the clock edge
    @(negedge clk);
    if (!skip_reset) rst_n = 1'b1;
    $display("reset check: reset released");

    // Watch the outputs while idle
    for (int unsigned cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(posedge clk);
      #(HALF_PERIOD / 2);
      check_controls($sformatf("%0d cycles after the release", cycle + 1), 1'b0);
    end

    if (errors == 0) begin
      $display("reset check: every control output known for %0d cycles after reset", IDLE_CYCLES);
    end else begin
      $display("reset check: %0d faults", errors);
    end
    $finish;
  end

endmodule

`undef LHJ_RESET_DUT
