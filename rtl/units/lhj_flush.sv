// Flush scheduler and write manager

`include "lhj_assert.svh"

module lhj_flush
  import lhj_pkg::*;
#(
    parameter int unsigned STAGE_DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input  job_cfg_t cfg_i,
    input  phase_e   phase_i,
    input  logic     abort_i,
    output logic     error_o,
    output logic     lines_empty_o,
    output logic     idle_o,

    // Lines from fill
    input  logic  line_valid_i,
    output logic  line_ready_o,
    input  line_t line_i,

    // Line addresses from hist
    output logic                   addr_req_valid_o,
    input  logic                   addr_req_ready_i,
    output addr_req_t              addr_req_o,
    input  logic                   addr_rsp_valid_i,
    output logic                   addr_rsp_ready_o,
    input  logic      [ADDR_W-1:0] addr_rsp_i,
    input  logic      [ SLOTS-1:0] addr_rsp_keep_i,

    // Metadata writes
    input  logic     meta_wr_valid_i,
    output logic     meta_wr_ready_o,
    input  meta_wr_t meta_wr_i,

    // AXI4 write address
    output logic [  WR_ID_W-1:0] m_axi_awid_o,
    output logic [   ADDR_W-1:0] m_axi_awaddr_o,
    output logic [AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,

    // AXI4 write data
    output logic [DATA_W-1:0] m_axi_wdata_o,
    output logic [STRB_W-1:0] m_axi_wstrb_o,
    output logic              m_axi_wlast_o,
    output logic              m_axi_wvalid_o,
    input  logic              m_axi_wready_i,

    // AXI4 write response
    input  logic [WR_ID_W-1:0] m_axi_bid_i,
    input  logic [        1:0] m_axi_bresp_i,
    input  logic               m_axi_bvalid_i,
    output logic               m_axi_bready_o
);

  localparam int unsigned STAGE_W = $clog2(STAGE_DEPTH);
  localparam int unsigned STAGE_PTR_W = STAGE_W + 1;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_ADDR_LSB;
  localparam int unsigned HALF_ADDR_BIT = 5;
  localparam int unsigned ID_COUNT = WR_OUTSTANDING;
  localparam int unsigned ID_COUNT_W = $clog2(ID_COUNT + 1);
  localparam int unsigned ID_GROUP = 8;
  localparam int unsigned ID_GROUPS = ID_COUNT / ID_GROUP;
  localparam int unsigned ID_GROUP_W = $clog2(ID_GROUP);

  typedef logic [STAGE_W-1:0] stage_index_t;
  typedef logic [STAGE_PTR_W-1:0] stage_ptr_t;

  // Bit 0 marks bytes 0 to 31 of a line and bit 1 bytes 32 to 63
  typedef logic [1:0] halves_t;

  // Job and abort state
  logic active_q;
  logic aborting_q;
  logic aborting;

  // Staging ring
  logic [LINE_W-1:0] stage_data_q[STAGE_DEPTH];
  logic [LINE_BYTES-1:0] stage_strb_q[STAGE_DEPTH];
  halves_t stage_halves_q[STAGE_DEPTH];
  logic [LINE_ADDR_W-1:0] stage_addr_q[STAGE_DEPTH];
  logic [STAGE_DEPTH-1:0] stage_has_addr_q;
  logic [STAGE_DEPTH-1:0] stage_line_q;
  logic [STAGE_DEPTH-1:0] stage_complete_q;
  logic [STAGE_DEPTH-1:0] stage_joins_q;
  logic [STAGE_DEPTH-1:0] stage_void_q;
  stage_ptr_t stage_write_q;
  stage_ptr_t aw_read_q;
  stage_ptr_t w_read_q;
  logic stage_full;

  // Intake
  logic line_fire;
  logic meta_fire;
  logic stage_line;
  logic stage_meta;
  logic stage_push;
  logic [SLOTS-1:0] line_slots;
  logic [SLOT_W:0] line_slot_count;
  logic [LINE_W-1:0] stage_in_data;
  logic [LINE_BYTES-1:0] stage_in_strb;
  halves_t stage_in_halves;
  logic stage_in_complete;
  addr_req_t line_req;

  // Address requests and responses
  logic req_ready;
  logic [STAGE_PTR_W-1:0] req_count;
  logic pending_ready;
  logic [STAGE_PTR_W-1:0] pending_count;
  logic rsp_fire;
  logic rsp_take;
  logic pending_valid;
  stage_index_t pending_index;
  stage_index_t previous_index;
  logic rsp_joins;
  logic [SLOTS-1:0] kept_slots;
  logic [LINE_BYTES-1:0] kept_strb;

  // Drain merge
  logic merge_phase;
  stage_index_t next_entry;
  logic next_present;
  logic next_known;
  logic merge;
  logic aw_hold;
  logic aw_skip;
  logic [LINE_BYTES-1:0] merged_strb;

  // Write credits
  logic [ID_COUNT-1:0] id_free_q;
  logic [ID_COUNT_W-1:0] id_free_count_q;
  logic [ID_GROUPS-1:0] id_group_any;
  logic [ID_GROUP_W-1:0] id_group_first[ID_GROUPS];
  logic [$clog2(ID_GROUPS)-1:0] id_group;
  logic [WR_ID_W-1:0] id_pick;
  logic b_fire;

  // Write address channel
  stage_index_t aw_entry;
  halves_t aw_halves;
  logic aw_pending;
  logic aw_load;
  logic aw_valid_q;
  logic [WR_ID_W-1:0] aw_id_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic aw_two_beats_q;

  // Write data channel
  stage_index_t w_entry;
  halves_t w_halves;
  logic w_pending;
  logic w_skip;
  logic w_load;
  logic w_half;
  logic w_last_beat;
  logic w_beat_q;
  logic w_valid_q;
  logic w_last_q;
  logic [STRB_W-1:0] w_strb_q;
  logic [DATA_W-1:0] w_data_q;

  // Inputs left unused
  logic unused_inputs;

  // Lowest set bit of eight, as an index
  function automatic logic [ID_GROUP_W-1:0] first_of_group(logic [ID_GROUP-1:0] bits);
    logic [ID_GROUP_W-1:0] index;
    index = '0;
    for (int bit_index = ID_GROUP - 1; bit_index >= 0; bit_index--) begin
      if (bits[bit_index]) index = ID_GROUP_W'(bit_index);
    end
    return index;
  endfunction

  // Tell whether the set bits form one run, adding the lowest set bit to clear the run
  function automatic logic one_run(logic [SLOTS-1:0] bits);
    return ((bits + (bits & (~bits + 1'b1))) & bits) == '0;
  endfunction

  // Track reset release and aborts
  // Hold the abort state until the next job clears, so that lines, metadata writes and address
  // responses that arrive late in the abort are still dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      aborting_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (abort_i) aborting_q <= 1'b1;
      else if (phase_i == PHASE_CLEAR) aborting_q <= 1'b0;
    end
  end

  assign aborting = abort_i || aborting_q;

  // Accept lines ahead of metadata writes
  assign stage_full = (stage_write_q[STAGE_W] != w_read_q[STAGE_W]) &&
      (stage_write_q[STAGE_W-1:0] == w_read_q[STAGE_W-1:0]);
  assign line_ready_o = active_q && (aborting_q || !stage_full);
  assign meta_wr_ready_o = active_q && (aborting_q || (!stage_full && !line_valid_i));
  assign line_fire = line_valid_i && line_ready_o;
  assign meta_fire = meta_wr_valid_i && meta_wr_ready_o;
  assign stage_line = line_fire && !aborting;
  assign stage_meta = meta_fire && !aborting;
  assign stage_push = stage_line || stage_meta;

  // Expand the slot range
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      line_slots[slot] = (SLOT_W'(slot) >= line_i.first_slot) &&
          (SLOT_W'(slot) <= line_i.last_slot);
    end
  end

  // Build the staged entry
  always_comb begin
    if (line_valid_i) begin
      stage_in_data = line_i.data;
      for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        stage_in_strb[byte_index] = line_slots[byte_index/LANE_BYTES];
      end
      stage_in_halves   = {line_i.last_slot[SLOT_W-1], !line_i.first_slot[SLOT_W-1]};
      stage_in_complete = (line_i.first_slot == '0) && (line_i.last_slot == SLOT_W'(SLOTS - 1));
    end else begin
      stage_in_data = meta_wr_i.data;
      stage_in_strb = meta_wr_i.strb;
      stage_in_halves = {|meta_wr_i.strb[LINE_BYTES-1:STRB_W], |meta_wr_i.strb[STRB_W-1:0]};
      stage_in_complete = &meta_wr_i.strb;
    end
  end

  // Count tuples in the line
  assign line_slot_count = (SLOT_W + 1)'(line_i.last_slot) - (SLOT_W + 1)'(line_i.first_slot) +
      1'b1;
  assign line_req.part = line_i.part;
  assign line_req.tuples = 4'(line_slot_count >> tuple_log2_lanes(cfg_i.tuple_size));
  assign line_req.head = line_i.head;

  // Write staged data, cut lines to their kept slots, and fold a merged piece into the next one
  // The three writes never meet in one entry. The merge target already has its address, and the
  // entry that takes a response is staged and still waits for it.
  always_ff @(posedge clk_i) begin
    if (stage_push) begin
      stage_data_q[stage_write_q[STAGE_W-1:0]]   <= stage_in_data;
      stage_strb_q[stage_write_q[STAGE_W-1:0]]   <= stage_in_strb;
      stage_halves_q[stage_write_q[STAGE_W-1:0]] <= stage_in_halves;
    end
    if (rsp_take) begin
      stage_strb_q[pending_index]   <= kept_strb;
      stage_halves_q[pending_index] <= {|kept_slots[SLOTS-1:SLOTS/2], |kept_slots[SLOTS/2-1:0]};
    end
    if (merge) begin
      for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        if (stage_strb_q[aw_entry][byte_index]) begin
          stage_data_q[next_entry][byte_index*8+:8] <= stage_data_q[aw_entry][byte_index*8+:8];
        end
      end
      stage_strb_q[next_entry]   <= merged_strb;
      stage_halves_q[next_entry] <= stage_halves_q[next_entry] | aw_halves;
    end
  end

  // Queue address requests
  lhj_fifo #(
      .data_t(addr_req_t),
      .DEPTH (STAGE_DEPTH)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (aborting),
      .in_valid_i (stage_line),
      .in_ready_o (req_ready),
      .in_data_i  (line_req),
      .out_valid_o(addr_req_valid_o),
      .out_ready_i(addr_req_ready_i),
      .out_data_o (addr_req_o),
      .count_o    (req_count)
  );

  // Queue the entries that wait for an address
  lhj_fifo #(
      .data_t(stage_index_t),
      .DEPTH (STAGE_DEPTH)
  ) u_pending_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (aborting),
      .in_valid_i (stage_line),
      .in_ready_o (pending_ready),
      .in_data_i  (stage_write_q[STAGE_W-1:0]),
      .out_valid_o(pending_valid),
      .out_ready_i(rsp_take),
      .out_data_o (pending_index),
      .count_o    (pending_count)
  );

  // Take every response, and drop those that arrive during an abort
  assign addr_rsp_ready_o = active_q;
  assign rsp_fire = addr_rsp_valid_i && addr_rsp_ready_o;
  assign rsp_take = rsp_fire && !aborting;

  // Compare each line address with the piece staged before it
  assign previous_index = pending_index - 1'b1;
  assign rsp_joins = stage_line_q[previous_index]
      && (addr_rsp_i[ADDR_W-1:LINE_ADDR_LSB] == stage_addr_q[previous_index]);

  // Limit the line to the slots that hist keeps
  // A data line's strobes are whole slots, so the first strobe of each slot stands for it.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      kept_slots[slot] = stage_strb_q[pending_index][slot*LANE_BYTES] && addr_rsp_keep_i[slot];
    end
    for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      kept_strb[byte_index] = kept_slots[byte_index/LANE_BYTES];
    end
  end

  // Store addresses
  always_ff @(posedge clk_i) begin
    if (stage_meta) begin
      stage_addr_q[stage_write_q[STAGE_W-1:0]] <= meta_wr_i.addr[ADDR_W-1:LINE_ADDR_LSB];
    end
    if (rsp_take) begin
      stage_addr_q[pending_index] <= addr_rsp_i[ADDR_W-1:LINE_ADDR_LSB];
    end
  end

  // Pick the lowest free write ID
  always_comb begin
    for (int unsigned group = 0; group < ID_GROUPS; group++) begin
      id_group_any[group]   = |id_free_q[group*ID_GROUP+:ID_GROUP];
      id_group_first[group] = first_of_group(id_free_q[group*ID_GROUP+:ID_GROUP]);
    end
    id_group = first_of_group(id_group_any);
    id_pick  = {id_group, id_group_first[id_group]};
  end

  // Present an AW once its entry has an address and a credit is free
  assign aw_entry = aw_read_q[STAGE_W-1:0];
  assign aw_halves = stage_halves_q[aw_entry];
  assign aw_pending = (aw_read_q != stage_write_q) && stage_has_addr_q[aw_entry];

  // Merge a drain piece into the next one when both have the same line address
  // A partial piece waits for the next address. It goes alone once that address differs, or in
  // PHASE_SETTLE once no piece follows, because fill has sent its last line by then.
  assign merge_phase = phase_i inside {PHASE_DRAIN, PHASE_SETTLE};
  assign next_entry = aw_entry + 1'b1;
  assign next_present = (stage_ptr_t'(aw_read_q + 1'b1) != stage_write_q);
  assign next_known = next_present && stage_has_addr_q[next_entry];
  assign merge = merge_phase && aw_pending && next_known && stage_line_q[aw_entry]
      && stage_line_q[next_entry] && stage_joins_q[next_entry] && !stage_void_q[aw_entry]
      && !stage_void_q[next_entry] && !aborting;
  assign aw_hold = merge_phase && stage_line_q[aw_entry] && !stage_complete_q[aw_entry]
      && !next_known && (next_present || (phase_i != PHASE_SETTLE));
  assign merged_strb = stage_strb_q[aw_entry] | stage_strb_q[next_entry];
  assign aw_load = aw_pending && !stage_void_q[aw_entry] && !merge && !aw_hold && (|id_group_any)
      && (!aw_valid_q || m_axi_awready_i) && !aborting;

  // Retire a line with no kept slot in order, without an AW or a credit
  assign aw_skip = aw_pending && stage_void_q[aw_entry] && !aborting;

  // Send the beats of presented AWs in order
  // W beats start once their AW is presented rather than accepted, because a subordinate may wait
  // for WVALID before it raises AWREADY.
  assign w_entry = w_read_q[STAGE_W-1:0];
  assign w_halves = stage_halves_q[w_entry];
  assign w_pending = (w_read_q != aw_read_q);
  assign w_skip = w_pending && stage_void_q[w_entry];
  assign w_load = w_pending && !stage_void_q[w_entry] && (!w_valid_q || m_axi_wready_i);
  assign w_half = w_beat_q || (w_halves == 2'b10);
  assign w_last_beat = w_beat_q || (w_halves != 2'b11);

  // Advance the ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_write_q <= '0;
      aw_read_q <= '0;
      w_read_q <= '0;
      w_beat_q <= 1'b0;
      stage_has_addr_q <= '0;
      stage_line_q <= '0;
      stage_complete_q <= '0;
      stage_joins_q <= '0;
      stage_void_q <= '0;
    end else begin
      if (aborting) stage_write_q <= aw_read_q;
      else if (stage_push) stage_write_q <= stage_write_q + 1'b1;

      if (aw_load || merge || aw_skip) aw_read_q <= aw_read_q + 1'b1;

      // Step over merged and empty entries without a beat
      if (w_skip) begin
        w_read_q <= w_read_q + 1'b1;
      end else if (w_load) begin
        w_beat_q <= !w_last_beat;
        if (w_last_beat) w_read_q <= w_read_q + 1'b1;
      end

      // Mark entries that have their address
      if (aborting) begin
        stage_has_addr_q <= '0;
      end else begin
        if (aw_load || merge || aw_skip) stage_has_addr_q[aw_entry] <= 1'b0;
        if (stage_meta) stage_has_addr_q[stage_write_q[STAGE_W-1:0]] <= 1'b1;
        if (rsp_take) stage_has_addr_q[pending_index] <= 1'b1;
      end

      // Describe each entry for the merge
      if (stage_push) begin
        stage_line_q[stage_write_q[STAGE_W-1:0]] <= stage_line;
        stage_complete_q[stage_write_q[STAGE_W-1:0]] <= stage_in_complete;
        stage_joins_q[stage_write_q[STAGE_W-1:0]] <= 1'b0;
        stage_void_q[stage_write_q[STAGE_W-1:0]] <= 1'b0;
      end
      if (rsp_take) begin
        stage_joins_q[pending_index] <= rsp_joins;
        stage_complete_q[pending_index] <= &kept_slots;
        stage_void_q[pending_index] <= (kept_slots == '0);
      end
      if (merge) begin
        stage_void_q[aw_entry] <= 1'b1;
        stage_complete_q[next_entry] <= &merged_strb;
      end
    end
  end

  // Drive the AW register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_addr_q <= '0;
      aw_two_beats_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_id_q <= id_pick;
      aw_addr_q[ADDR_W-1:LINE_ADDR_LSB] <= stage_addr_q[aw_entry];
      aw_addr_q[LINE_ADDR_LSB-1:0] <= '0;
      aw_addr_q[HALF_ADDR_BIT] <= (aw_halves == 2'b10);
      aw_two_beats_q <= (aw_halves == 2'b11);
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = aw_id_q;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = AXI_LEN_W'(aw_two_beats_q);
  assign m_axi_awsize_o = AXI_SIZE_32B;
  assign m_axi_awburst_o = AXI_BURST_INCR;

  // Drive the W register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      w_strb_q  <= '0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
      w_last_q  <= w_last_beat;
      w_strb_q  <= stage_strb_q[w_entry][w_half*STRB_W+:STRB_W];
    end else if (m_axi_wready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  // Load W data
  always_ff @(posedge clk_i) begin
    if (w_load) w_data_q <= stage_data_q[w_entry][w_half*DATA_W+:DATA_W];
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wlast_o = w_last_q;
  assign m_axi_wstrb_o = w_strb_q;
  assign m_axi_wdata_o = w_data_q;

  // Accept every B response and flag errors
  assign m_axi_bready_o = active_q;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign error_o = b_fire && (m_axi_bresp_i != AXI_RESP_OKAY);

  // Return credits on B and take them on AW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_free_q <= '1;
      id_free_count_q <= ID_COUNT_W'(ID_COUNT);
    end else begin
      if (aw_load) id_free_q[id_pick] <= 1'b0;
      if (b_fire) id_free_q[m_axi_bid_i] <= 1'b1;
      id_free_count_q <= id_free_count_q + ID_COUNT_W'(b_fire) - ID_COUNT_W'(aw_load);
    end
  end

  // Report status from registers
  assign lines_empty_o = (aw_read_q == stage_write_q);
  assign idle_o = (w_read_q == stage_write_q) && !w_valid_q &&
      (id_free_count_q == ID_COUNT_W'(ID_COUNT));

  // Sink configuration fields, line offsets and FIFO status that only assertions use
  assign unused_inputs = ^{
          cfg_i,
          req_ready,
          req_count,
          pending_ready,
          pending_count,
          addr_rsp_i[LINE_ADDR_LSB-1:0],
          meta_wr_i.addr[LINE_ADDR_LSB-1:0]
      };

`ifndef SYNTHESIS
  // Count presented AWs whose W burst is not yet complete
  logic [STAGE_PTR_W:0] w_bursts_owed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_bursts_owed_q <= '0;
    end else begin
      w_bursts_owed_q <= w_bursts_owed_q + (STAGE_PTR_W + 1)'(aw_load) -
          (STAGE_PTR_W + 1)'(m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o);
    end
  end
`endif

  // Check AXI handshakes
  `LHJ_ASSERT_HANDSHAKE(AwStable_A, m_axi_awvalid_o, m_axi_awready_i,
                        {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                         m_axi_awburst_o})
  `LHJ_ASSERT_HANDSHAKE(WStable_A, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                    m_axi_wlast_o})
  `LHJ_ASSERT(BReadyOutOfReset_A, $past(rst_ni) |-> m_axi_bready_o)
  `LHJ_ASSERT_KNOWN(AwValidKnown_A, 1'b1, m_axi_awvalid_o)
  `LHJ_ASSERT_KNOWN(AwKnown_A, m_axi_awvalid_o, {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o})
  `LHJ_ASSERT_KNOWN(WValidKnown_A, 1'b1, m_axi_wvalid_o)
  `LHJ_ASSERT_KNOWN(WKnown_A, m_axi_wvalid_o, {m_axi_wstrb_o, m_axi_wlast_o})
  `LHJ_ASSERT_KNOWN(BKnown_A, m_axi_bvalid_i, {m_axi_bid_i, m_axi_bresp_i})

  // Check the abort
  `LHJ_ASSERT(NoNewAwInAbort_A,
              aborting && !(m_axi_awvalid_o && !m_axi_awready_i) |=> !m_axi_awvalid_o)

  // Check credits
  `LHJ_ASSERT(BForOccupiedId_A, b_fire |-> !id_free_q[m_axi_bid_i])
  `LHJ_ASSERT(FreeCountInRange_A, id_free_count_q <= ID_COUNT_W'(ID_COUNT))
  `LHJ_ASSERT(FreeCountMatches_A, 32'(id_free_count_q) == $countones(id_free_q))
  `LHJ_ASSERT(AwHoldsId_A, m_axi_awvalid_o |-> !id_free_q[m_axi_awid_o])

  // Check W order
  `LHJ_ASSERT(WAfterAw_A, m_axi_wvalid_o |-> w_bursts_owed_q != '0)
  `LHJ_ASSERT(WOwedInRange_A, w_bursts_owed_q <= (STAGE_PTR_W + 1)'(STAGE_DEPTH + 1))

  // Check strobes and alignment
  `LHJ_ASSERT(WStrobeNonZero_A, m_axi_wvalid_o |-> m_axi_wstrb_o != '0)
  `LHJ_ASSERT(MetaStrobeNonZero_A, meta_wr_valid_i |-> meta_wr_i.strb != '0)
  `LHJ_ASSERT(AwLenInRange_A, m_axi_awvalid_o |-> m_axi_awlen_o <= AXI_LEN_W'(1))
  `LHJ_ASSERT(
      AwTwoBeatAligned_A,
      m_axi_awvalid_o && m_axi_awlen_o == AXI_LEN_W'(1) |-> m_axi_awaddr_o[LINE_ADDR_LSB-1:0] == '0)
  `LHJ_ASSERT(AwOneBeatAligned_A,
              m_axi_awvalid_o && m_axi_awlen_o == '0 |-> m_axi_awaddr_o[HALF_ADDR_BIT-1:0] == '0)

  // Check inputs
  `LHJ_ASSERT(LineSlotsOrdered_A, line_valid_i |-> line_i.first_slot <= line_i.last_slot)
  `LHJ_ASSERT(RspAligned_A, addr_rsp_valid_i |-> addr_rsp_i[LINE_ADDR_LSB-1:0] == '0)
  `LHJ_ASSERT(RspExpected_A, rsp_take |-> pending_valid)
  `LHJ_ASSERT(RspKeepRun_A, addr_rsp_valid_i |-> one_run(addr_rsp_keep_i))
  `LHJ_ASSERT(ReqRoom_A, stage_line |-> req_ready && pending_ready)
  `LHJ_ASSERT(ReqBehindPending_A, req_count <= pending_count)
  `LHJ_ASSERT(LineStable_A, line_valid_i && !line_ready_o |=> aborting || $past(aborting)
                            || (line_valid_i && $stable(line_i)))
  `LHJ_ASSERT(MetaStable_A, meta_wr_valid_i && !meta_wr_ready_o |=> aborting || $past(aborting)
                            || (meta_wr_valid_i && $stable(meta_wr_i)))
  `LHJ_ASSERT(ReqStable_A, addr_req_valid_o && !addr_req_ready_i |=> $past(aborting)
                           || (addr_req_valid_o && $stable(addr_req_o)))

  // Check ring order
  `LHJ_ASSERT(AwBehindWrite_A, stage_ptr_t'(stage_write_q - aw_read_q) <= STAGE_PTR_W'(STAGE_DEPTH))
  `LHJ_ASSERT(WBehindAw_A, stage_ptr_t'(stage_write_q - w_read_q) <= STAGE_PTR_W'(STAGE_DEPTH))
  `LHJ_ASSERT(WNotPastAw_A,
              stage_ptr_t'(aw_read_q - w_read_q) <= stage_ptr_t'(stage_write_q - w_read_q))

  // Check the drain merge
  `LHJ_ASSERT(MergeDisjoint_A, merge |-> (stage_strb_q[aw_entry] & stage_strb_q[next_entry]) == '0)
  `LHJ_ASSERT(MergeSameLine_A, merge |-> stage_addr_q[aw_entry] == stage_addr_q[next_entry])
  `LHJ_ASSERT(MergeInDrain_A, merge |-> merge_phase)
  `LHJ_ASSERT(NoLineLeftForMeta_A,
              !lines_empty_o && stage_line_q[aw_entry] |-> phase_i != PHASE_META)
  `LHJ_ASSERT(SkipOnlyMerged_A, w_skip |-> !w_beat_q)
  `LHJ_ASSERT(NoAwForMerged_A, aw_load |-> !stage_void_q[aw_entry])
  `LHJ_ASSERT(SkipOnlyLines_A, aw_skip |-> stage_line_q[aw_entry])

  // Cover corner cases
  `LHJ_COVER(UpperHalfBurst_C, aw_load && aw_halves == 2'b10)
  `LHJ_COVER(AllIdsBusy_C, id_free_count_q == '0)
  `LHJ_COVER(ErrorResponse_C, error_o)
  `LHJ_COVER(AbortWithAwHeld_C, abort_i && m_axi_awvalid_o && !m_axi_awready_i)
  `LHJ_COVER(MergeToFullLine_C, merge && &merged_strb)
  `LHJ_COVER(MergeChain_C, merge ##1 merge)
  `LHJ_COVER(EmptyLineRetired_C, aw_skip)
  `LHJ_COVER(LineCut_C, rsp_take && kept_slots != '0 && kept_strb != stage_strb_q[pending_index])
  `LHJ_COVER(EmptyBesideMerge_C,
             aw_pending && next_known && stage_joins_q[next_entry] && stage_void_q[next_entry])

endmodule
