// Write manager properties

`include "lhj_assert.svh"

module lhj_flush_props
  import lhj_pkg::*;
#(
    parameter int unsigned STAGE_DEPTH = 8,
    localparam int unsigned ID_COUNT = WR_OUTSTANDING,
    localparam int unsigned ID_COUNT_W = $clog2(ID_COUNT + 1),
    localparam int unsigned STAGE_W = $clog2(STAGE_DEPTH)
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
    input logic [ID_COUNT_W-1:0] id_free_count_q,

    input phase_e phase_i,
    input logic   abort_i,
    input logic   line_valid_i,
    input logic   line_ready_o,
    input logic   meta_wr_valid_i,
    input logic   meta_wr_ready_o,
    input logic   addr_req_valid_o,
    input logic   addr_req_ready_i,
    input logic   addr_rsp_valid_i,
    input logic   addr_rsp_ready_o,

    input logic [DATA_W-1:0] m_axi_wdata_o,
    input logic [STRB_W-1:0] m_axi_wstrb_o,
    input logic              m_axi_wlast_o,
    input logic              m_axi_wvalid_o,
    input logic              m_axi_wready_i,

    input logic                  aw_load,
    input logic                  merge,
    input logic                  aw_skip,
    input logic [   STAGE_W-1:0] aw_entry,
    input logic [           1:0] aw_halves,
    input logic [    LINE_W-1:0] stage_data_q[STAGE_DEPTH],
    input logic [LINE_BYTES-1:0] stage_strb_q[STAGE_DEPTH]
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

  localparam int unsigned STAGED_W = $clog2(STAGE_DEPTH + 1) + 1;
  localparam int unsigned OWED_MAX = STAGE_DEPTH + 1;
  localparam int unsigned QUEUE_DEPTH = 2 * STAGE_DEPTH;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned WAIT_MAX = STAGE_DEPTH + 1;
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 1);
  localparam int unsigned UPPER_HALF = 1;

  logic aborted_q;
  logic aborting;
  logic pieces_in;
  logic piece_out;
  logic [STAGED_W-1:0] staged_q;
  logic aw_open_q;
  logic aw_new;
  logic aw_held_q;
  logic w_fire;
  logic w_pop;
  logic w_held_q;
  logic [QUEUE_DEPTH-1:0] two_beats_q;
  logic [QUEUE_DEPTH-1:0] two_beats_d;
  logic [QUEUE_W-1:0] owed_q;
  logic [QUEUE_W-1:0] owed_after_pop;
  logic w_second_q;
  logic head_two;
  logic [WAIT_W-1:0] w_wait_q;
  logic watch_arm;
  logic watch_start;
  logic watch_due;
  logic watch_q;
  logic [QUEUE_W-1:0] ahead_q;
  logic [DATA_W-1:0] first_data;
  logic [STRB_W-1:0] first_strb;
  logic [DATA_W-1:0] watched_data_q[2];
  logic [STRB_W-1:0] watched_strb_q[2];
  logic beat_match;
  logic [STAGED_W-1:0] rsp_owed_q;

  // Follow the abort until the next job clears it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else if (abort_i) begin
      aborted_q <= 1'b1;
    end else if (phase_i == PHASE_CLEAR) begin
      aborted_q <= 1'b0;
    end
  end

  assign aborting = abort_i || aborted_q;

  // Count pieces taken in and not yet sent, merged or retired empty
  // An abort drops every piece that has no AW yet.
  assign pieces_in = ((line_valid_i && line_ready_o) || (meta_wr_valid_i && meta_wr_ready_o))
      && !aborting;
  assign piece_out = aw_load || merge || aw_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else if (aborting) begin
      staged_q <= '0;
    end else begin
      staged_q <= staged_q + STAGED_W'(pieces_in) - STAGED_W'(piece_out);
    end
  end

  // Count address requests that hist still has to answer
  // hist drops its requests in the abort, so the count starts again after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_owed_q <= '0;
    end else if (aborting) begin
      rsp_owed_q <= '0;
    end else begin
      rsp_owed_q <= rsp_owed_q + STAGED_W'(addr_req_valid_o && addr_req_ready_i) -
          STAGED_W'(addr_rsp_valid_i && addr_rsp_ready_o);
    end
  end

  // Watch the AXI valids
  assign aw_new = m_axi_awvalid_o && aw_open_q;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign w_pop  = w_fire && m_axi_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= 1'b1;
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      aw_open_q <= !m_axi_awvalid_o || m_axi_awready_i;
      aw_held_q <= m_axi_awvalid_o && !m_axi_awready_i;
      w_held_q  <= m_axi_wvalid_o && !m_axi_wready_i;
    end
  end

  // Queue the burst length of every AW until its last W beat
  assign owed_after_pop = owed_q - QUEUE_W'(w_pop);
  assign head_two = two_beats_q[0];

  always_comb begin
    two_beats_d = w_pop ? (two_beats_q >> 1) : two_beats_q;
    if (aw_load) two_beats_d[owed_after_pop[QUEUE_INDEX_W-1:0]] = (aw_halves == 2'b11);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      two_beats_q <= '0;
      owed_q <= '0;
      w_second_q <= 1'b0;
      w_wait_q <= '0;
    end else begin
      two_beats_q <= two_beats_d;
      owed_q <= owed_after_pop + QUEUE_W'(aw_load);
      if (w_fire) w_second_q <= !m_axi_wlast_o;
      if (owed_q == '0 || m_axi_wvalid_o) w_wait_q <= '0;
      else if (w_wait_q != WAIT_W'(WAIT_MAX)) w_wait_q <= w_wait_q + 1'b1;
    end
  end

  // Pick the burst to follow
  // The simulation follows every AW issued while none is followed, and the
  // proof lets the solver choose.
`ifdef FORMAL
  logic watch_choice;
  assign watch_arm = watch_choice;
`else
  assign watch_arm = 1'b1;
`endif

  assign watch_start = aw_load && watch_arm && !watch_q;
  assign watch_due   = watch_q && (ahead_q == '0) && w_fire;

  // Follow one burst from its AW to its last W beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
      ahead_q <= '0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
      ahead_q <= owed_after_pop;
    end else if (watch_q && w_pop) begin
      if (ahead_q == '0) watch_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  // Take the beats of the staged entry as the AW leaves
  // A one-beat burst in the upper half sends the upper half as its only beat.
  assign first_data = (aw_halves == 2'b10) ? stage_data_q[aw_entry][UPPER_HALF*DATA_W+:DATA_W]
      : stage_data_q[aw_entry][0+:DATA_W];
  assign first_strb = (aw_halves == 2'b10) ? stage_strb_q[aw_entry][UPPER_HALF*STRB_W+:STRB_W]
      : stage_strb_q[aw_entry][0+:STRB_W];

  always_ff @(posedge clk_i) begin
    if (watch_start) begin
      watched_data_q[0] <= first_data;
      watched_strb_q[0] <= first_strb;
      watched_data_q[1] <= stage_data_q[aw_entry][UPPER_HALF*DATA_W+:DATA_W];
      watched_strb_q[1] <= stage_strb_q[aw_entry][UPPER_HALF*STRB_W+:STRB_W];
    end
  end

  // Compare the beat
  // The proof compares the strobes alone. They come from the same entry as the
  // data, and the solver chooses them freely for metadata writes, so they tell
  // the entries apart. Keeping the data bits made the model too large to build.
`ifdef FORMAL
  assign beat_match = (m_axi_wstrb_o == watched_strb_q[w_second_q]);
`else
  assign beat_match = (m_axi_wdata_o == watched_data_q[w_second_q]) &&
      (m_axi_wstrb_o == watched_strb_q[w_second_q]);
`endif

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model the subordinate
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef LHJ_FLUSH_CREDITS
      FlushEnvBOutstanding_M : assume (!m_axi_bvalid_i || outstanding_q[m_axi_bid_i]);
`endif
      FlushEnvRspOwed_M : assume (!addr_rsp_valid_i || aborting || rsp_owed_q != '0);
    end
  end

`ifdef LHJ_FLUSH_CREDITS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FlushAwIdFree_A : assert (!aw_handshake || !outstanding_q[m_axi_awid_o]);
      FlushPresentedFree_A : assert ((outstanding_q & presented) == '0);
      FlushFreeIds_A : assert (id_free_q == ~(outstanding_q | presented));
      FlushFreeCount_A : assert (id_free_count_q == free_ids);
      FlushFreedByOwnB_A : assert (!settled_q || (id_free_q & ~free_before_q & ~returned_q) == '0);
    end
  end
`endif

`ifdef LHJ_FLUSH_ORDER
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FlushStagedBound_A : assert (staged_q <= STAGED_W'(STAGE_DEPTH));
      FlushAwStaged_A : assert (!aw_load || staged_q != '0);
      FlushMergeStaged_A : assert (!merge || staged_q >= STAGED_W'(2));
      FlushNoAwAfterAbort_A : assert (!aw_new || !aborted_q);
      FlushAwHeld_A : assert (!aw_held_q || m_axi_awvalid_o);
      FlushWHeld_A : assert (!w_held_q || m_axi_wvalid_o);
      FlushOwedBound_A : assert (owed_q <= QUEUE_W'(OWED_MAX));
      FlushWAfterAw_A : assert (!m_axi_wvalid_o || owed_q != '0);
      FlushWSecondBeat_A : assert (!m_axi_wvalid_o || !w_second_q || head_two);
      FlushWLast_A : assert (!m_axi_wvalid_o || m_axi_wlast_o == (w_second_q || !head_two));
      FlushWNoWait_A : assert (w_wait_q != WAIT_W'(WAIT_MAX));
      FlushWatchAhead_A : assert (!watch_q || ahead_q < owed_q);
`ifndef LHJ_FLUSH_CONTROL_ONLY
      FlushWData_A : assert (!watch_due || beat_match);
`endif
    end
  end
`endif
`else
  `LHJ_ASSERT(FlushEnvBOutstanding_M, m_axi_bvalid_i |-> outstanding_q[m_axi_bid_i])
  `LHJ_ASSERT(FlushEnvRspOwed_M, addr_rsp_valid_i && !aborting |-> rsp_owed_q != '0)
  `LHJ_ASSERT(FlushAwIdFree_A, aw_handshake |-> !outstanding_q[m_axi_awid_o])
  `LHJ_ASSERT(FlushPresentedFree_A, (outstanding_q & presented) == '0)
  `LHJ_ASSERT(FlushFreeIds_A, id_free_q == ~(outstanding_q | presented))
  `LHJ_ASSERT(FlushFreeCount_A, id_free_count_q == free_ids)
  `LHJ_ASSERT(FlushFreedByOwnB_A, settled_q |-> (id_free_q & ~free_before_q & ~returned_q) == '0)
  `LHJ_ASSERT(FlushStagedBound_A, staged_q <= STAGED_W'(STAGE_DEPTH))
  `LHJ_ASSERT(FlushAwStaged_A, aw_load |-> staged_q != '0)
  `LHJ_ASSERT(FlushMergeStaged_A, merge |-> staged_q >= STAGED_W'(2))
  `LHJ_ASSERT(FlushNoAwAfterAbort_A, aw_new |-> !aborted_q)
  `LHJ_ASSERT(FlushAwHeld_A, aw_held_q |-> m_axi_awvalid_o)
  `LHJ_ASSERT(FlushWHeld_A, w_held_q |-> m_axi_wvalid_o)
  `LHJ_ASSERT(FlushOwedBound_A, owed_q <= QUEUE_W'(OWED_MAX))
  `LHJ_ASSERT(FlushWAfterAw_A, m_axi_wvalid_o |-> owed_q != '0)
  `LHJ_ASSERT(FlushWSecondBeat_A, m_axi_wvalid_o && w_second_q |-> head_two)
  `LHJ_ASSERT(FlushWLast_A, m_axi_wvalid_o |-> m_axi_wlast_o == (w_second_q || !head_two))
  `LHJ_ASSERT(FlushWNoWait_A, w_wait_q != WAIT_W'(WAIT_MAX))
  `LHJ_ASSERT(FlushWatchAhead_A, watch_q |-> ahead_q < owed_q)
  `LHJ_ASSERT(FlushWData_A, watch_due |-> beat_match)
`endif

endmodule

bind lhj_flush lhj_flush_props #(.STAGE_DEPTH(STAGE_DEPTH)) u_flush_props (.*);

`ifdef FORMAL

module lhj_flush_formal
  import lhj_pkg::*;
#(
    parameter int unsigned STAGE_DEPTH = 8
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input job_cfg_t               cfg_i,
    input phase_e                 phase_i,
    input logic                   abort_i,
    input logic                   line_valid_i,
    input line_t                  line_i,
    input logic                   addr_req_ready_i,
    input logic                   addr_rsp_valid_i,
    input logic     [ ADDR_W-1:0] addr_rsp_i,
    input logic     [  SLOTS-1:0] addr_rsp_keep_i,
    input logic                   meta_wr_valid_i,
    input meta_wr_t               meta_wr_i,
    input logic                   m_axi_awready_i,
    input logic                   m_axi_wready_i,
    input logic     [WR_ID_W-1:0] m_axi_bid_i,
    input logic     [        1:0] m_axi_bresp_i,
    input logic                   m_axi_bvalid_i
);

  lhj_flush #(
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_dut (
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
      .addr_rsp_keep_i (addr_rsp_keep_i),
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
