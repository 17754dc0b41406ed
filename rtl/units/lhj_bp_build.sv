// Bucket chain build

`include "lhj_assert.svh"

module lhj_bp_build
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
  import lhj_bp_build_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Phase control
    input  logic                             start_i,
    input  tuple_size_e                      size_i,
    input  logic        [TABLE_NUMBER_W-1:0] table_number_i,
    input  logic                             abort_i,
    output logic                             done_o,
    output logic                             idle_o,

    // Build beats
    input  logic         beat_valid_i,
    output logic         beat_ready_o,
    input  bucket_beat_t beat_i,

    // Head table
    output logic        [TABLE_BANKS-1:0] head_valid_o,
    output head_req_t   [TABLE_BANKS-1:0] head_req_o,
    input  head_entry_t [TABLE_BANKS-1:0] head_rdata_i,

    // Node store and links
    output logic        [NODE_BANKS-1:0] node_write_valid_o,
    output node_write_t [NODE_BANKS-1:0] node_write_o,
    output logic        [NODE_BANKS-1:0] link_write_valid_o,
    output link_write_t [NODE_BANKS-1:0] link_write_o
);

  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned HALF_LANES = LANES;
  localparam int unsigned HALF_W = ROW_W / ROW_HALVES;
  localparam int unsigned HALF_INDEX_W = 1 + NODE_BANK_W + NODE_ROW_W;
  localparam int unsigned LINK_SOURCES = TABLE_BANKS + LANES;

  // Phase state
  logic clear;
  tuple_size_e size_q;
  logic running_q;
  logic last_taken_q;
  logic inputs_done_q;
  logic done_q;
  logic [NODE_COUNT_W-1:0] node_count_q;
  logic [NODE_COUNT_W-1:0] room_q;
  logic carry_node_q;

  // Beat waiting to be split into head updates
  logic held_valid_q;
  bucket_beat_t held_q;
  logic take;
  logic advance;
  logic queues_ready;
  logic window_ready_q;

  // Lanes of the held beat
  logic [LANES-1:0] start;
  logic [LANES-1:0][NODE_W-1:0] lane_node_number;
  logic [LANES-1:0] node_start;
  logic [LANES-1:0] tail_start;
  logic [LANES-1:0] node_lane;
  logic [LANES-1:0][LANES-1:0] same_bucket_q;
  logic [LANE_COUNT_W-1:0] node_lanes;
  logic [LANE_COUNT_W-1:0] new_nodes;

  // Head updates and links within the beat
  logic [LANES-1:0] update_valid;
  head_update_t [LANES-1:0] update;
  logic [LANES-1:0][TABLE_BANK_W-1:0] update_bank;
  logic [LANES-1:0] inner_valid;
  node_link_t [LANES-1:0] inner_link;
  logic [LANES-1:0] inner_valid_q;
  node_link_t [LANES-1:0] inner_link_q;

  // Head banks
  logic [TABLE_BANKS-1:0][LANES-1:0] bank_update_valid;
  logic [TABLE_BANKS-1:0] bank_ready;
  logic [TABLE_BANKS-1:0] bank_idle;
  logic [TABLE_BANKS-1:0] bank_link_valid;
  node_link_t [TABLE_BANKS-1:0] bank_link;

  // Links
  logic [LINK_SOURCES-1:0] link_valid;
  node_link_t [LINK_SOURCES-1:0] link;
  logic [NODE_COUNT_W-1:0] link_next_row;
  logic [NODE_COUNT_W-1:0] alloc_row;
  logic links_done;

  // Node data
  logic [NODE_COUNT_W-1:0] fill_lanes_q;
  logic [1:0] fill_offset;
  logic [HALF_LANES-1:0][LANE_W-1:0] pending_q;
  logic [2*HALF_LANES-1:0][LANE_W-1:0] window;
  logic half_full;
  logic flush;
  logic flushed_q;
  logic node_valid_q;
  logic [HALF_INDEX_W-1:0] node_half_q;
  logic [HALF_W-1:0] node_data_q;

  assign clear = start_i || abort_i;

  // Keep the tuple size near its loads for the phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q <= TUPLE_8;
    end else if (start_i) begin
      size_q <= size_i;
    end
  end

  // Take beats until the one with last
  assign beat_ready_o = running_q && !last_taken_q && (!held_valid_q || advance);
  assign take = beat_valid_i && beat_ready_o && !abort_i;
  assign advance = held_valid_q && queues_ready && window_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      last_taken_q <= 1'b0;
      inputs_done_q <= 1'b0;
      held_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else if (clear) begin
      running_q <= start_i && !abort_i;
      last_taken_q <= 1'b0;
      inputs_done_q <= 1'b0;
      held_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (take) begin
        held_valid_q <= 1'b1;
        last_taken_q <= beat_i.last;
      end else if (advance) begin
        held_valid_q <= 1'b0;
      end
      if (advance && held_q.last) inputs_done_q <= 1'b1;
      if (running_q && inputs_done_q && (bank_idle == '1) && links_done && !node_valid_q &&
          !flush && (inner_valid_q == '0)) begin
        running_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  // Compare the buckets of the lanes as the beat is taken, which keeps the
  // compare off the path into the head queues
  always_ff @(posedge clk_i) begin
    if (take) begin
      held_q <= beat_i;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned other = 0; other < LANES; other++) begin
          same_bucket_q[lane][other] <= (beat_i.part[lane] == beat_i.part[other]);
        end
      end
    end
  end

  // Number the tuples of the beat
  // Tuples past the node capacity are tails, which only flag their bucket.
  // Node tuples come first in a beat, so their lanes are a prefix.
  assign start = held_q.lane_valid & held_q.tuple_start;

  always_comb begin
    logic [LANE_COUNT_W-1:0] starts;
    logic owner_node;
    starts = '0;
    owner_node = carry_node_q;
    node_lanes = '0;
    new_nodes = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_node_number[lane] = node_count_q[NODE_W-1:0] + NODE_W'(starts);
      node_start[lane] = start[lane] && (NODE_COUNT_W'(starts) < room_q);
      tail_start[lane] = start[lane] && !node_start[lane];
      if (start[lane]) owner_node = node_start[lane];
      node_lane[lane] = owner_node;
      node_lanes = node_lanes + LANE_COUNT_W'(held_q.lane_valid[lane] && owner_node);
      new_nodes = new_nodes + LANE_COUNT_W'(node_start[lane]);
      starts = starts + LANE_COUNT_W'(start[lane]);
    end
  end

  // Merge the tuples of one bucket into one head update
  // The last tuple of a bucket in the beat carries the update, its oldest
  // node takes the old head as link, and each later node links to the node
  // before it in the same bucket.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic later;
      later = 1'b0;
      for (int unsigned other = lane + 1; other < LANES; other++) begin
        if (start[other] && same_bucket_q[lane][other]) later = 1'b1;
      end
      update_valid[lane] = start[lane] && !later;
      update_bank[lane] = head_bank(held_q.part[lane]);
      update[lane].row = head_row(held_q.part[lane]);
      update[lane].has_node = 1'b0;
      update[lane].tail = 1'b0;
      update[lane].first = lane_node_number[lane];
      update[lane].newest = lane_node_number[lane];
      for (int member = int'(lane); member >= 0; member--) begin
        if (start[member] && same_bucket_q[lane][member]) begin
          if (node_start[member]) begin
            if (!update[lane].has_node) update[lane].newest = lane_node_number[member];
            update[lane].has_node = 1'b1;
            update[lane].first = lane_node_number[member];
          end
          if (tail_start[member]) update[lane].tail = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      inner_valid[lane] = 1'b0;
      inner_link[lane].node = lane_node_number[lane];
      inner_link[lane].link = lane_node_number[lane];
      for (int unsigned other = 0; other < lane; other++) begin
        if (node_start[lane] && node_start[other] && same_bucket_q[lane][other]) begin
          inner_valid[lane] = 1'b1;
          inner_link[lane].link = lane_node_number[other];
        end
      end
    end
  end

  // Count the nodes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_count_q <= '0;
      room_q <= '0;
      carry_node_q <= 1'b0;
      inner_valid_q <= '0;
    end else if (clear) begin
      node_count_q <= '0;
      room_q <= node_capacity(size_i);
      carry_node_q <= 1'b0;
      inner_valid_q <= '0;
    end else begin
      inner_valid_q <= advance ? inner_valid : '0;
      if (advance) begin
        node_count_q <= node_count_q + NODE_COUNT_W'(new_nodes);
        room_q <= room_q - NODE_COUNT_W'(new_nodes);
        carry_node_q <= node_lane[LANES-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) inner_link_q <= inner_link;
  end

  // Hold a beat while any head queue lacks room for four updates, or while
  // its nodes would fall outside the link window
  // The window check is registered to keep it off the queue write enables. It
  // is one beat late, so it keeps a row of margin: a beat's nodes span at most
  // two rows and each beat moves the allocation by at most one. With
  // eight-entry head queues a link returns within about 20 beats (ten rows),
  // so the check guards the window but does not stall at this queue depth.
  assign queues_ready = (bank_ready == '1);
  assign alloc_row = node_count_q >> (3 - size_q[1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_ready_q <= 1'b0;
    end else begin
      window_ready_q <= (room_q == '0) ||
          ((alloc_row - link_next_row) <= NODE_COUNT_W'(LINK_WINDOW - 3));
    end
  end

  // Head banks
  for (genvar bank = 0; bank < TABLE_BANKS; bank++) begin : gen_bank
    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        bank_update_valid[bank][lane] = advance && update_valid[lane] &&
            (update_bank[lane] == TABLE_BANK_W'(bank));
      end
    end

    lhj_bp_build_bank u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (clear),
        .table_number_i(table_number_i),
        .idle_o        (bank_idle[bank]),
        .update_valid_i(bank_update_valid[bank]),
        .update_i      (update),
        .update_ready_o(bank_ready[bank]),
        .head_valid_o  (head_valid_o[bank]),
        .head_req_o    (head_req_o[bank]),
        .head_rdata_i  (head_rdata_i[bank]),
        .link_valid_o  (bank_link_valid[bank]),
        .link_o        (bank_link[bank])
    );
  end

  // Link rows
  assign link_valid = {inner_valid_q, bank_link_valid};
  assign link = {inner_link_q, bank_link};

  lhj_bp_build_links #(
      .SOURCES(LINK_SOURCES)
  ) u_links (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .size_i            (size_q),
      .node_count_i      (node_count_q),
      .inputs_done_i     (inputs_done_q),
      .done_o            (links_done),
      .link_valid_i      (link_valid),
      .link_i            (link),
      .next_row_o        (link_next_row),
      .link_write_valid_o(link_write_valid_o),
      .link_write_o      (link_write_o)
  );

  // Place the node lanes after those already in the current half
  assign fill_offset = fill_lanes_q[1:0];

  always_comb begin
    for (int unsigned slot = 0; slot < 2 * HALF_LANES; slot++) begin
      window[slot] = (slot < HALF_LANES) ? pending_q[slot%HALF_LANES] : '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if ((lane + 32'(fill_offset) == slot) && (lane < 32'(node_lanes))) begin
          window[slot] = held_q.data[lane];
        end
      end
    end
  end

  assign half_full = (32'(fill_offset) + 32'(node_lanes)) >= HALF_LANES;

  // Write the last half of the phase when it is partly filled
  assign flush = inputs_done_q && running_q && (fill_offset != '0) && !flushed_q;

  // Write each half as it fills
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_lanes_q <= '0;
      flushed_q <= 1'b0;
      node_valid_q <= 1'b0;
    end else if (clear) begin
      fill_lanes_q <= '0;
      flushed_q <= 1'b0;
      node_valid_q <= 1'b0;
    end else begin
      node_valid_q <= (advance && half_full) || flush;
      if (advance) fill_lanes_q <= fill_lanes_q + NODE_COUNT_W'(node_lanes);
      if (flush) flushed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      pending_q <= half_full ? window[2*HALF_LANES-1:HALF_LANES] : window[HALF_LANES-1:0];
      if (half_full) begin
        node_half_q <= fill_lanes_q[2+:HALF_INDEX_W];
        node_data_q <= window[HALF_LANES-1:0];
      end
    end else if (flush) begin
      node_half_q <= fill_lanes_q[2+:HALF_INDEX_W];
      node_data_q <= pending_q;
    end
  end

  // Send the half to its bank
  always_comb begin
    for (int unsigned bank = 0; bank < NODE_BANKS; bank++) begin
      node_write_valid_o[bank] = node_valid_q &&
          (node_half_q[1+:NODE_BANK_W] == NODE_BANK_W'(bank));
      node_write_o[bank].row = node_half_q[1+NODE_BANK_W+:NODE_ROW_W];
      node_write_o[bank].halves = node_half_q[0] ? 2'b10 : 2'b01;
      node_write_o[bank].data = {node_data_q, node_data_q};
    end
  end

  assign done_o = done_q;
  assign idle_o = !running_q && !held_valid_q && (bank_idle == '1) && !node_valid_q;

  // Assertions
`ifndef SYNTHESIS
  logic [LANES-1:0] node_lane_valid;
  logic [TABLE_BANKS-1:0] bank_conflict;
  assign node_lane_valid = held_q.lane_valid & node_lane;

  // Mark banks that take two or more lanes of one beat
  for (genvar bank = 0; bank < TABLE_BANKS; bank++) begin : gen_conflict
    assign bank_conflict[bank] = !$onehot0(bank_update_valid[bank]);
  end
`endif

  `LHJ_ASSERT(NodeLanesPrefix_A,
              held_valid_q |-> (node_lane_valid & (node_lane_valid + 1'b1)) == '0)
  `LHJ_ASSERT(LaneValidPrefix_A,
              held_valid_q |-> (held_q.lane_valid & (held_q.lane_valid + 1'b1)) == '0)
  `LHJ_ASSERT(SizeStable_A, running_q |-> size_i == size_q)
  `LHJ_ASSERT(NodesWithinCapacity_A, node_count_q <= node_capacity(size_q))
  `LHJ_ASSERT(OneNodeWrite_A, $onehot0(node_write_valid_o))
  `LHJ_ASSERT(OneLinkWrite_A, $onehot0(link_write_valid_o))
  // The read manager may drop its stream in the cycle its error reaches the
  // abort, so a held beat only has to stay until then.
  `LHJ_ASSERT(BeatHeld_A,
              beat_valid_i && !beat_ready_o && !abort_i |=> abort_i || (beat_valid_i && $stable(beat_i)))
  `LHJ_ASSERT_KNOWN(BeatValidKnown_A, 1'b1, beat_valid_i)
  `LHJ_ASSERT_KNOWN(HeldBeatKnown_A, held_valid_q, {held_q.lane_valid, held_q.tuple_start})
  `LHJ_COVER(SameBucketInBeat_C, advance && (inner_valid != '0))
  `LHJ_COVER(HeadQueueFull_C, held_valid_q && !queues_ready)
  `LHJ_COVER(TailTuple_C, advance && (tail_start != '0))
  `LHJ_COVER(BankConflict_C, advance && (bank_conflict != '0))

endmodule
