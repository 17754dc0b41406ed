// Engine write manager properties

`include "lhj_assert.svh"

module lhj_bp_wr_props
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter int unsigned SLOT_COUNT = BP_WR_OUTSTANDING
) (
    input logic clk_i,
    input logic rst_ni,

    input logic idle_o,

    input logic [BP_WR_ID_W-1:0] m_axi_awid_o,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    input logic                  m_axi_awvalid_o,
    input logic                  m_axi_awready_i,

    input logic m_axi_wlast_o,
    input logic m_axi_wvalid_o,
    input logic m_axi_wready_i,

    input logic [BP_WR_ID_W-1:0] m_axi_bid_i,
    input logic                  m_axi_bvalid_i,
    input logic                  m_axi_bready_o,

    // Design state that the properties name
    input logic [SLOT_COUNT-1:0] slot_free_q
);

  localparam int unsigned OWED_W = $clog2(SLOT_COUNT + 2);

  logic aw_fire;
  logic aw_new;
  logic aw_waiting_q;
  logic w_fire;
  logic b_fire;
  logic [SLOT_COUNT-1:0] outstanding_q;
  logic [SLOT_COUNT-1:0] held;
  logic [OWED_W-1:0] owed_q;
  logic [OWED_W-1:0] owed_next;
  logic [OWED_W-1:0] unanswered_q;

  logic watch_arm;
  logic watch_start;
  logic watch_q;
  logic [OWED_W-1:0] ahead_q;
  logic [AXI_LEN_W-1:0] watched_len_q;
  logic [AXI_LEN_W:0] beats_q;
  logic watch_beat;

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;

  // Note the first cycle of every AW
  // Its W beats may leave before the AW is accepted, but never before it is
  // presented.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
    end else begin
      aw_waiting_q <= m_axi_awvalid_o && !m_axi_awready_i;
    end
  end

  assign aw_new = m_axi_awvalid_o && !aw_waiting_q;

  // Mark the IDs between their AW and their B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
        if (aw_fire && m_axi_awid_o == BP_WR_ID_W'(slot)) begin
          outstanding_q[slot] <= 1'b1;
        end else if (b_fire && m_axi_bid_i == BP_WR_ID_W'(slot)) begin
          outstanding_q[slot] <= 1'b0;
        end
      end
    end
  end

  // A slot is held from the load of its AW to its B
  always_comb begin
    for (int unsigned slot = 0; slot < SLOT_COUNT; slot++) begin
      held[slot] = outstanding_q[slot] || (m_axi_awvalid_o && m_axi_awid_o == BP_WR_ID_W'(slot));
    end
  end

  // Count the AW bursts whose W beats are not all sent
  assign owed_next = owed_q + OWED_W'(aw_new) - OWED_W'(w_fire && m_axi_wlast_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_next;
    end
  end

  // Count the bursts whose W beats are all sent and whose B has not come
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unanswered_q <= '0;
    end else begin
      unanswered_q <= unanswered_q + OWED_W'(w_fire && m_axi_wlast_o) - OWED_W'(b_fire);
    end
  end

  // Follow one burst from its AW to its last W beat
  // The proof lets the solver choose the burst, and the simulation follows
  // every burst that starts while none is followed.
`ifdef FORMAL
  logic watch_choice;
  assign watch_arm = watch_choice;
`else
  assign watch_arm = 1'b1;
`endif

  assign watch_start = watch_arm && !watch_q && aw_new;
  assign watch_beat = watch_q && w_fire && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
      ahead_q <= '0;
      beats_q <= '0;
      watched_len_q <= '0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
      // Bursts whose last beat has not gone, less one going now
      ahead_q <= owed_q - OWED_W'(w_fire && m_axi_wlast_o);
      beats_q <= '0;
      watched_len_q <= m_axi_awlen_o;
    end else if (watch_beat) begin
      beats_q <= beats_q + 1'b1;
      if (m_axi_wlast_o) watch_q <= 1'b0;
    end else if (watch_q && w_fire && m_axi_wlast_o) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model the fabric
  // A B response carries the ID of a write whose AW was accepted, and comes
  // after the last W beat of a burst.
  always_comb begin
    if (rst_ni && m_axi_bvalid_i) begin
      WrEnvBOutstanding_M : assume (32'(m_axi_bid_i) < SLOT_COUNT && outstanding_q[m_axi_bid_i]);
      WrEnvBAfterW_M : assume (unanswered_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      WrAwIdFree_A :
      assert (!m_axi_awvalid_o || (32'(m_axi_awid_o) < SLOT_COUNT && !outstanding_q[m_axi_awid_o]));
      WrSlotsHeld_A : assert (slot_free_q == ~held);
      WrIdleNoneOwed_A : assert (!idle_o || (owed_q == '0 && outstanding_q == '0));
      WrOwedBound_A : assert (owed_q <= OWED_W'(SLOT_COUNT));
      WrWatchAhead_A : assert (!watch_q || ahead_q < owed_q);
      WrBeatCount_A :
      assert (!watch_beat || (m_axi_wlast_o == (beats_q == (AXI_LEN_W + 1)'(watched_len_q))));
      WrWatchedBurst_C : cover (watch_beat && m_axi_wlast_o && beats_q != '0);
    end
  end
`else
  `LHJ_ASSERT(WrEnvBOutstanding_M,
              m_axi_bvalid_i |-> 32'(m_axi_bid_i) < SLOT_COUNT && outstanding_q[m_axi_bid_i])
  `LHJ_ASSERT(WrEnvBAfterW_M, m_axi_bvalid_i |-> unanswered_q != '0)
  `LHJ_ASSERT(WrAwIdFree_A,
              m_axi_awvalid_o |-> 32'(m_axi_awid_o) < SLOT_COUNT && !outstanding_q[m_axi_awid_o])
  `LHJ_ASSERT(WrSlotsHeld_A, slot_free_q == ~held)
  `LHJ_ASSERT(WrIdleNoneOwed_A, idle_o |-> owed_q == '0 && outstanding_q == '0)
  `LHJ_ASSERT(WrOwedBound_A, owed_q <= OWED_W'(SLOT_COUNT))
  `LHJ_ASSERT(WrWatchAhead_A, watch_q |-> ahead_q < owed_q)
  `LHJ_ASSERT(WrBeatCount_A, watch_beat |-> m_axi_wlast_o == (beats_q == (AXI_LEN_W + 1)'(watched_len_q)))
`endif

endmodule

bind lhj_bp_wr lhj_bp_wr_props #(.SLOT_COUNT(SLOT_COUNT)) u_wr_props (.*);

`ifdef FORMAL

module lhj_bp_wr_formal
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter int unsigned SLOT_COUNT = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  abort_i,
    input logic                  line_valid_i,
    input wr_line_t              line_i,
    input logic                  m_axi_awready_i,
    input logic                  m_axi_wready_i,
    input logic [BP_WR_ID_W-1:0] m_axi_bid_i,
    input logic [           1:0] m_axi_bresp_i,
    input logic                  m_axi_bvalid_i
);

  lhj_bp_wr #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .error_o        (),
      .idle_o         (),
      .line_valid_i   (line_valid_i),
      .line_ready_o   (),
      .line_i         (line_i),
      .m_axi_awid_o   (),
      .m_axi_awaddr_o (),
      .m_axi_awlen_o  (),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awvalid_o(),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (),
      .m_axi_wvalid_o (),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o ()
  );

endmodule

`endif
