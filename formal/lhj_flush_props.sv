// Write credit properties

`include "lhj_assert.svh"

module lhj_flush_props
  import lhj_pkg::*;
#(
    localparam int unsigned ID_COUNT = WR_OUTSTANDING,
    localparam int unsigned ID_COUNT_W = $clog2(ID_COUNT + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [WR_ID_W-1:0] m_axi_awid_o,
    input logic               m_axi_awvalid_o,
    input logic               m_axi_awready_i,
    input logic [WR_ID_W-1:0] m_axi_bid_i,
    input logic               m_axi_bvalid_i,
    input logic               m_axi_bready_o,

    input logic [  ID_COUNT-1:0] id_free_q,
    input logic [ID_COUNT_W-1:0] id_free_count_q
);

  logic aw_handshake;
  logic b_fire;
  logic [ID_COUNT-1:0] outstanding_q;
  logic [ID_COUNT-1:0] presented;
  logic [ID_COUNT-1:0] returned_q;
  logic [ID_COUNT-1:0] free_before_q;
  logic [ID_COUNT_W-1:0] free_ids;
  logic settled_q;

  assign aw_handshake = m_axi_awvalid_o && m_axi_awready_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign presented = m_axi_awvalid_o ? (ID_COUNT'(1) << m_axi_awid_o) : '0;
  assign free_ids = ID_COUNT_W'($countones(id_free_q));

  // Track the writes on the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      returned_q <= '0;
      free_before_q <= '1;
      settled_q <= 1'b0;
    end else begin
      if (b_fire) outstanding_q[m_axi_bid_i] <= 1'b0;
      if (aw_handshake) outstanding_q[m_axi_awid_o] <= 1'b1;
      returned_q <= b_fire ? (ID_COUNT'(1) << m_axi_bid_i) : '0;
      free_before_q <= id_free_q;
      settled_q <= 1'b1;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model the subordinate
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FlushEnvBOutstanding_M : assume (!m_axi_bvalid_i || outstanding_q[m_axi_bid_i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FlushAwIdFree_A : assert (!aw_handshake || !outstanding_q[m_axi_awid_o]);
      FlushPresentedFree_A : assert ((outstanding_q & presented) == '0);
      FlushFreeIds_A : assert (id_free_q == ~(outstanding_q | presented));
      FlushFreeCount_A : assert (id_free_count_q == free_ids);
      FlushFreedByOwnB_A : assert (!settled_q || (id_free_q & ~free_before_q & ~returned_q) == '0);
    end
  end
`else
  `LHJ_ASSERT(FlushEnvBOutstanding_M, m_axi_bvalid_i |-> outstanding_q[m_axi_bid_i])
  `LHJ_ASSERT(FlushAwIdFree_A, aw_handshake |-> !outstanding_q[m_axi_awid_o])
  `LHJ_ASSERT(FlushPresentedFree_A, (outstanding_q & presented) == '0)
  `LHJ_ASSERT(FlushFreeIds_A, id_free_q == ~(outstanding_q | presented))
  `LHJ_ASSERT(FlushFreeCount_A, id_free_count_q == free_ids)
  `LHJ_ASSERT(FlushFreedByOwnB_A, settled_q |-> (id_free_q & ~free_before_q & ~returned_q) == '0)
`endif

endmodule

bind lhj_flush lhj_flush_props u_flush_props (.*);

`ifdef FORMAL

module lhj_flush_formal
  import lhj_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input job_cfg_t            cfg_i,
    input phase_e              phase_i,
    input logic                abort_i,
    input logic                line_valid_i,
    input line_t               line_i,
    input logic                addr_req_ready_i,
    input logic                addr_rsp_valid_i,
    input logic   [ADDR_W-1:0] addr_rsp_i,
    input logic                meta_wr_valid_i,
    input meta_wr_t            meta_wr_i,
    input logic                m_axi_awready_i,
    input logic                m_axi_wready_i,
    input logic  [WR_ID_W-1:0] m_axi_bid_i,
    input logic  [        1:0] m_axi_bresp_i,
    input logic                m_axi_bvalid_i
);

  lhj_flush u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .phase_i         (phase_i),
      .abort_i         (abort_i),
      .error_o         (),
      .lines_empty_o   (),
      .idle_o          (),
      .line_valid_i    (line_valid_i),
      .line_ready_o    (),
      .line_i          (line_i),
      .addr_req_valid_o(),
      .addr_req_ready_i(addr_req_ready_i),
      .addr_req_o      (),
      .addr_rsp_valid_i(addr_rsp_valid_i),
      .addr_rsp_ready_o(),
      .addr_rsp_i      (addr_rsp_i),
      .meta_wr_valid_i (meta_wr_valid_i),
      .meta_wr_ready_o (),
      .meta_wr_i       (meta_wr_i),
      .m_axi_awid_o    (),
      .m_axi_awaddr_o  (),
      .m_axi_awlen_o   (),
      .m_axi_awsize_o  (),
      .m_axi_awburst_o (),
      .m_axi_awvalid_o (),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (),
      .m_axi_wstrb_o   (),
      .m_axi_wlast_o   (),
      .m_axi_wvalid_o  (),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  ()
  );

endmodule

`endif
