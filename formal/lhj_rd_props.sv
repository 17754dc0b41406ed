// Read manager properties

`include "lhj_assert.svh"

module lhj_rd_props
  import lhj_pkg::*;
#(
    localparam int unsigned OFFSET_W = $clog2(STRB_W),
    localparam int unsigned BEAT_ADDR_W = ADDR_W - OFFSET_W,
    localparam int unsigned ROB_SLOT_W = $clog2(RD_OUTSTANDING),
    localparam int unsigned BEAT_INDEX_W = $clog2(RD_BURST_BEATS),
    localparam int unsigned ROB_ROWS = RD_OUTSTANDING * RD_BURST_BEATS,
    localparam int unsigned ROW_W = ROB_SLOT_W + BEAT_INDEX_W,
    localparam int unsigned AR_LEFT_W = LEN_W + 3 + $clog2(LANE_BYTES) + 1 - OFFSET_W
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    input job_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     pass_start,
    input logic     stopping,
    input logic     abort_q,
    input logic [AR_LEFT_W-1:0] ar_left,
    input logic [AR_LEFT_W-1:0] items_left_q,
    input logic                 setup,
    input logic     idle_o,

    input logic [  RD_ID_W-1:0] m_axi_arid_o,
    input logic [   ADDR_W-1:0] m_axi_araddr_o,
    input logic [AXI_LEN_W-1:0] m_axi_arlen_o,
    input logic                 m_axi_arvalid_o,
    input logic                 m_axi_arready_i,
    input logic [  RD_ID_W-1:0] m_axi_rid_i,
    input logic                 m_axi_rlast_i,
    input logic                 m_axi_rvalid_i,
    input logic                 m_axi_rready_o,

    input logic [RD_OUTSTANDING-1:0] slot_busy_q,
    input logic [RD_OUTSTANDING-1:0] slot_pending_q,
    input logic [RD_OUTSTANDING-1:0][BEAT_INDEX_W-1:0] slot_len_q,
    input logic [RD_OUTSTANDING-1:0][BEAT_INDEX_W-1:0] slot_arrived_q,
    input logic [    ROB_SLOT_W-1:0] ar_slot,
    input logic                      r_last_q,
    input logic [      ROB_ROWS-1:0] row_valid_q,
    input logic                      r_valid_q,
    input logic [    ROB_SLOT_W-1:0] r_slot_q,
    input logic [         ROW_W-1:0] write_row,
    input logic                      rob_write,
    input logic                      read_issue,
    input logic [    ROB_SLOT_W-1:0] drain_slot_q,
    input logic [  BEAT_INDEX_W-1:0] drain_index_q,
    input logic                      head_ready_q,

    input logic  beat_valid_o,
    input logic  beat_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    input beat_t beat_o
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned COUNT_W = 40;
  localparam int unsigned BURST_W = ROB_SLOT_W + 1;

  logic ar_handshake;
  logic r_accept;
  logic out_pop;

  // Subordinate view of the bursts
  logic [RD_OUTSTANDING-1:0] outstanding_q;
  logic [RD_OUTSTANDING-1:0][BEAT_INDEX_W-1:0] seen_q;
  logic [RD_OUTSTANDING-1:0][BEAT_INDEX_W-1:0] burst_len_q;
  logic [BEAT_INDEX_W-1:0] r_index_q;

  // Pass progress
  logic pass_q;
  logic [COUNT_W-1:0] lanes;
  logic [COUNT_W-1:0] expected_reads_q;
  logic [COUNT_W-1:0] expected_beats_q;
  logic [BEAT_ADDR_W-1:0] ar_next_q;
  logic [COUNT_W-1:0] ar_beats_q;
  logic [BURST_W-1:0] ar_bursts_q;
  logic [BURST_W-1:0] read_bursts_q;
  logic [BEAT_INDEX_W-1:0] read_index_q;
  logic [COUNT_W-1:0] reads_q;
  logic [COUNT_W-1:0] beats_q;
  logic [BURST_W-1:0] bursts_in_flight;
  logic [RD_BURST_BEATS-1:0] issued_slot_rows;

  // Expected slot state
  logic [RD_OUTSTANDING-1:0] presented;
  logic [RD_OUTSTANDING-1:0] closing;
  logic [BURST_W-1:0] slots_taken;
  logic [RD_OUTSTANDING-1:0] busy_expected;
  logic [RD_OUTSTANDING-1:0] pending_expected;
  logic [RD_OUTSTANDING-1:0][BEAT_INDEX_W-1:0] seen_expected;
  logic [RD_OUTSTANDING-1:0] slot_state_ok;
  logic [ROB_ROWS-1:0] row_written;

  assign ar_handshake = m_axi_arvalid_o && m_axi_arready_i;
  assign r_accept = m_axi_rvalid_i && m_axi_rready_o;
  assign out_pop = beat_valid_o && beat_ready_i;
  assign lanes = COUNT_W'(cfg_i.length) << cfg_i.tuple_size[1:0];
  assign bursts_in_flight = ar_bursts_q - read_bursts_q;
  assign issued_slot_rows = row_valid_q[32'(m_axi_arid_o)*RD_BURST_BEATS+:RD_BURST_BEATS];

  // Derive the slot state that the bursts on the bus imply
  // A slot is busy from its AR load until its last row is read, so the busy
  // slots are the window from the drain slot up to the slot of the next AR.
  assign presented = m_axi_arvalid_o ? (RD_OUTSTANDING'(1) << m_axi_arid_o) : '0;
  assign closing = (r_valid_q && r_last_q) ? (RD_OUTSTANDING'(1) << r_slot_q) : '0;
  assign slots_taken = bursts_in_flight + BURST_W'(m_axi_arvalid_o);
  assign pending_expected = outstanding_q | presented | closing;

  always_comb begin
    for (int unsigned slot = 0; slot < RD_OUTSTANDING; slot++) begin
      logic [ROB_SLOT_W-1:0] offset;
      logic [BEAT_INDEX_W:0] written;
      logic own_beat;
      offset = ROB_SLOT_W'(slot) - read_bursts_q[ROB_SLOT_W-1:0];
      busy_expected[slot] = BURST_W'(offset) < slots_taken;
      own_beat = r_valid_q && (r_slot_q == ROB_SLOT_W'(slot));
      seen_expected[slot] = !own_beat ? slot_arrived_q[slot] :
          r_last_q ? '0 : slot_arrived_q[slot] + 1'b1;
      if (outstanding_q[slot] || closing[slot]) begin
        written = (BEAT_INDEX_W + 1)'(slot_arrived_q[slot]);
      end else if (slot_busy_q[slot] && !presented[slot]) begin
        written = (BEAT_INDEX_W + 1)'(slot_len_q[slot]) + 1'b1;
      end else begin
        written = '0;
      end
      for (int unsigned index = 0; index < RD_BURST_BEATS; index++) begin
        row_written[slot*RD_BURST_BEATS+index] = (BEAT_INDEX_W + 1)'(index) < written &&
            (drain_slot_q != ROB_SLOT_W'(slot) || BEAT_INDEX_W'(index) >= drain_index_q);
      end
      slot_state_ok[slot] = (seen_q[slot] == seen_expected[slot]) &&
          (outstanding_q[slot] ? slot_arrived_q[slot] <= slot_len_q[slot] :
                                 closing[slot] || slot_arrived_q[slot] == '0) &&
          (!slot_busy_q[slot] || presented[slot] || slot_len_q[slot] == burst_len_q[slot]) &&
          (!presented[slot] || slot_len_q[slot] == BEAT_INDEX_W'(m_axi_arlen_o)) &&
          (drain_slot_q != ROB_SLOT_W'(slot) || (BEAT_INDEX_W + 1)'(drain_index_q) <= written);
    end
  end

  // Track bursts by ID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      seen_q <= '0;
      burst_len_q <= '0;
      r_index_q <= '0;
    end else begin
      if (r_accept) begin
        r_index_q <= seen_q[m_axi_rid_i];
        seen_q[m_axi_rid_i] <= m_axi_rlast_i ? '0 : seen_q[m_axi_rid_i] + 1'b1;
        if (m_axi_rlast_i) outstanding_q[m_axi_rid_i] <= 1'b0;
      end
      if (ar_handshake) begin
        outstanding_q[m_axi_arid_o] <= 1'b1;
        burst_len_q[m_axi_arid_o] <= BEAT_INDEX_W'(m_axi_arlen_o);
      end
    end
  end

  // Follow the pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
      expected_reads_q <= '0;
      expected_beats_q <= '0;
      ar_next_q <= '0;
      ar_beats_q <= '0;
      ar_bursts_q <= '0;
      read_bursts_q <= '0;
      read_index_q <= '0;
      reads_q <= '0;
      beats_q <= '0;
    end else if (pass_start) begin
      pass_q <= 1'b1;
      expected_reads_q <= ((lanes << 3) + COUNT_W'(cfg_i.in_addr[OFFSET_W-1:0]) +
                           COUNT_W'(STRB_W - 1)) >> OFFSET_W;
      expected_beats_q <= (lanes + COUNT_W'(LANES - 1)) >> $clog2(LANES);
      ar_next_q <= cfg_i.in_addr[ADDR_W-1:OFFSET_W];
      ar_beats_q <= '0;
      ar_bursts_q <= '0;
      read_bursts_q <= '0;
      read_index_q <= '0;
      reads_q <= '0;
      beats_q <= '0;
    end else begin
      if (stopping || (out_pop && beat_o.last)) pass_q <= 1'b0;
      if (ar_handshake) begin
        ar_next_q <= ar_next_q + BEAT_ADDR_W'(m_axi_arlen_o) + 1'b1;
        ar_beats_q <= ar_beats_q + COUNT_W'(m_axi_arlen_o) + 1'b1;
        ar_bursts_q <= ar_bursts_q + 1'b1;
      end
      if (read_issue) begin
        reads_q <= reads_q + 1'b1;
        if (read_index_q == burst_len_q[drain_slot_q]) begin
          read_bursts_q <= read_bursts_q + 1'b1;
          read_index_q <= '0;
        end else begin
          read_index_q <= read_index_q + 1'b1;
        end
      end
      if (out_pop) beats_q <= beats_q + 1'b1;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Model the subordinate and the sequencer
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RdEnvROutstanding_M : assume (!m_axi_rvalid_i || outstanding_q[m_axi_rid_i]);
      RdEnvRLast_M : assume (!m_axi_rvalid_i ||
                             m_axi_rlast_i == (seen_q[m_axi_rid_i] == burst_len_q[m_axi_rid_i]));
      RdEnvStartIdle_M : assume (!pass_start || idle_o);
    end
  end

  // Prove ownership and order without bound
  // The proof frees the drain counters, so it takes the clean start of a pass
  // from RdStartClean_A and RdSetupClean_A, which the bounded proof and the
  // simulation check.
`ifdef LHJ_RD_OWNERSHIP
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RdStartClean_M : assume (!pass_start || ar_left == '0);
      RdSetupClean_M : assume (!setup || items_left_q == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RdArIdFree_A : assert (!ar_handshake || !outstanding_q[m_axi_arid_o]);
      RdArSlotEmpty_A : assert (!ar_handshake || issued_slot_rows == '0);
      RdArSlotOrder_A : assert (!m_axi_arvalid_o || m_axi_arid_o == ar_bursts_q[ROB_SLOT_W-1:0]);
      RdRowOwner_A : assert (!r_valid_q || (slot_busy_q[r_slot_q] &&
                                            write_row == {r_slot_q, r_index_q}));
      RdRowFree_A : assert (!rob_write || !row_valid_q[write_row]);
      RdBurstWindow_A : assert (bursts_in_flight <= slots_taken &&
                                slots_taken <= BURST_W'(RD_OUTSTANDING));
      RdArSlotNext_A : assert (abort_q || ar_slot == ar_bursts_q[ROB_SLOT_W-1:0] + ROB_SLOT_W'(m_axi_arvalid_o));
      RdDrainFollows_A : assert (drain_slot_q == read_bursts_q[ROB_SLOT_W-1:0] &&
                                 drain_index_q == read_index_q);
      RdSlotsBusy_A : assert (slot_busy_q == busy_expected);
      RdSlotsPending_A : assert (slot_pending_q == pending_expected);
      RdPresentedFree_A : assert ((presented & (outstanding_q | closing)) == '0);
      RdOutstandingBusy_A : assert ((outstanding_q & ~slot_busy_q) == '0);
      RdSlotState_A : assert (slot_state_ok == '1);
      RdRowsWritten_A : assert ((row_valid_q & ~row_written) == '0);
      RdHeadReady_A : assert (head_ready_q == row_valid_q[{drain_slot_q, drain_index_q}]);
      RdRBeatOwner_A : assert (!r_valid_q || (r_last_q ? !outstanding_q[r_slot_q] : outstanding_q[r_slot_q]) &&
                                r_last_q == (r_index_q == burst_len_q[r_slot_q]));
      RdReadOrder_A : assert (!read_issue || (bursts_in_flight != '0 &&
                                              drain_slot_q == read_bursts_q[ROB_SLOT_W-1:0] &&
                                              drain_index_q == read_index_q));
    end
  end
`endif

  // Check the counts of a short pass
`ifdef LHJ_RD_COUNTS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RdEnvShortJob_M : assume (cfg_i.length <= LEN_W'(`LHJ_RD_COUNTS));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RdStartClean_A : assert (!pass_start || ar_left == '0);
      RdSetupClean_A : assert (!setup || items_left_q == '0);
      RdArContiguous_A : assert (!ar_handshake || (m_axi_araddr_o[ADDR_W-1:OFFSET_W] == ar_next_q &&
                                                   m_axi_araddr_o[OFFSET_W-1:0] == '0));
      RdArInsidePass_A : assert (!ar_handshake ||
                                 ar_beats_q + COUNT_W'(m_axi_arlen_o) < expected_reads_q);
      RdReadsComplete_A : assert (!(out_pop && beat_o.last && !stopping) ||
                                  (reads_q == expected_reads_q && ar_beats_q == expected_reads_q &&
                                   bursts_in_flight == '0));
      RdBeatInPass_A : assert (!beat_valid_o || pass_q);
      RdBeatCount_A : assert (!out_pop || (beats_q < expected_beats_q &&
                                           beat_o.last == (beats_q + 1'b1 == expected_beats_q)));
    end
  end
`endif
`else
  `LHJ_ASSERT(RdEnvROutstanding_M, m_axi_rvalid_i |-> outstanding_q[m_axi_rid_i])
  `LHJ_ASSERT(RdEnvRLast_M,
              m_axi_rvalid_i |-> m_axi_rlast_i == (seen_q[m_axi_rid_i] == burst_len_q[m_axi_rid_i]))
  `LHJ_ASSERT(RdEnvStartIdle_M, pass_start |-> idle_o)

  `LHJ_ASSERT(RdArIdFree_A, ar_handshake |-> !outstanding_q[m_axi_arid_o])
  `LHJ_ASSERT(RdArSlotEmpty_A, ar_handshake |-> issued_slot_rows == '0)
  `LHJ_ASSERT(RdArSlotOrder_A, m_axi_arvalid_o |-> m_axi_arid_o == ar_bursts_q[ROB_SLOT_W-1:0])
  `LHJ_ASSERT(RdStartClean_A, pass_start |-> ar_left == '0)
  `LHJ_ASSERT(RdSetupClean_A, setup |-> items_left_q == '0)
  `LHJ_ASSERT(RdArContiguous_A, ar_handshake |-> m_axi_araddr_o[ADDR_W-1:OFFSET_W] == ar_next_q &&
                                                  m_axi_araddr_o[OFFSET_W-1:0] == '0)
  `LHJ_ASSERT(RdArInsidePass_A, ar_handshake |-> ar_beats_q + COUNT_W'(m_axi_arlen_o) < expected_reads_q)
  `LHJ_ASSERT(RdRowOwner_A, r_valid_q |-> slot_busy_q[r_slot_q] && write_row == {r_slot_q, r_index_q})
  `LHJ_ASSERT(RdRowFree_A, rob_write |-> !row_valid_q[write_row])
  `LHJ_ASSERT(RdBurstWindow_A, bursts_in_flight <= slots_taken && slots_taken <= BURST_W'(RD_OUTSTANDING))
  `LHJ_ASSERT(RdArSlotNext_A, !abort_q |-> ar_slot == ar_bursts_q[ROB_SLOT_W-1:0] + ROB_SLOT_W'(m_axi_arvalid_o))
  `LHJ_ASSERT(RdDrainFollows_A, drain_slot_q == read_bursts_q[ROB_SLOT_W-1:0] && drain_index_q == read_index_q)
  `LHJ_ASSERT(RdSlotsBusy_A, slot_busy_q == busy_expected)
  `LHJ_ASSERT(RdSlotsPending_A, slot_pending_q == pending_expected)
  `LHJ_ASSERT(RdPresentedFree_A, (presented & (outstanding_q | closing)) == '0)
  `LHJ_ASSERT(RdOutstandingBusy_A, (outstanding_q & ~slot_busy_q) == '0)
  `LHJ_ASSERT(RdSlotState_A, slot_state_ok == '1)
  `LHJ_ASSERT(RdRowsWritten_A, (row_valid_q & ~row_written) == '0)
  `LHJ_ASSERT(RdHeadReady_A, head_ready_q == row_valid_q[{drain_slot_q, drain_index_q}])
  `LHJ_ASSERT(RdRBeatOwner_A, r_valid_q |-> (r_last_q ? !outstanding_q[r_slot_q] : outstanding_q[r_slot_q]) &&
                                            r_last_q == (r_index_q == burst_len_q[r_slot_q]))
  `LHJ_ASSERT(RdReadOrder_A, read_issue |-> bursts_in_flight != '0 &&
                                            drain_slot_q == read_bursts_q[ROB_SLOT_W-1:0] &&
                                            drain_index_q == read_index_q)
  `LHJ_ASSERT(RdReadsComplete_A, out_pop && beat_o.last && !stopping |->
                                 reads_q == expected_reads_q && ar_beats_q == expected_reads_q &&
                                 bursts_in_flight == '0)
  `LHJ_ASSERT(RdBeatInPass_A, beat_valid_o |-> pass_q)
  `LHJ_ASSERT(RdBeatCount_A, out_pop |-> beats_q < expected_beats_q &&
                                         beat_o.last == (beats_q + 1'b1 == expected_beats_q))
`endif

endmodule

bind lhj_rd lhj_rd_props u_rd_props (.*);

`ifdef FORMAL

module lhj_rd_formal
  import lhj_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input job_cfg_t             cfg_i,
    input phase_e               phase_i,
    input logic                 phase_start_i,
    input logic                 abort_i,
    input logic                 m_axi_arready_i,
    input logic [  RD_ID_W-1:0] m_axi_rid_i,
    input logic [   DATA_W-1:0] m_axi_rdata_i,
    input logic [          1:0] m_axi_rresp_i,
    input logic                 m_axi_rlast_i,
    input logic                 m_axi_rvalid_i,
    input logic                 beat_ready_i
);

  lhj_rd u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .phase_i         (phase_i),
      .phase_start_i   (phase_start_i),
      .abort_i         (abort_i),
      .error_o         (),
      .idle_o          (),
      .segment_valid_i (1'b0),
      .segment_ready_o (),
      .segment_addr_i  ('0),
      .segment_tuples_i('0),
      .segment_last_i  (1'b0),
      .side_valid_i    (1'b0),
      .side_ready_o    (),
      .side_id_i       ('0),
      .side_addr_i     ('0),
      .side_len_i      ('0),
      .m_axi_arid_o    (),
      .m_axi_araddr_o  (),
      .m_axi_arlen_o   (),
      .m_axi_arsize_o  (),
      .m_axi_arburst_o (),
      .m_axi_arvalid_o (),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (),
      .beat_valid_o    (),
      .beat_ready_i    (beat_ready_i),
      .beat_o          ()
  );

endmodule

`endif
