// Read manager burst walk

`include "lhj_assert.svh"

module lhj_rd_walk
  import lhj_pkg::*;
#(
    parameter int unsigned BODY_SLOTS = RD_OUTSTANDING,
    parameter bit SEGMENT_PORT = 1'b0,
    localparam int unsigned ROB_SLOT_W = $clog2(BODY_SLOTS),
    localparam int unsigned OFFSET_W = $clog2(STRB_W),
    localparam int unsigned BEAT_INDEX_W = $clog2(RD_BURST_BEATS),
    localparam int unsigned LANE_COUNT_W = LEN_W + 3,
    localparam int unsigned BYTES_W = LANE_COUNT_W + $clog2(LANE_BYTES) + 1,
    localparam int unsigned COUNT_W = BYTES_W - OFFSET_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass control
    // verilator lint_off UNUSEDSIGNAL
    input job_cfg_t       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic           pass_start_i,
    input logic           stopping_i,
    input logic           running_i,
    input logic     [1:0] tuple_log2_i,

    // Stream segments
    input  logic              segment_valid_i,
    output logic              segment_ready_o,
    input  logic [ADDR_W-1:0] segment_addr_i,
    input  logic [ LEN_W-1:0] segment_tuples_i,
    input  logic              segment_last_i,

    // Side burst outside the reorder buffer
    input  logic                 side_valid_i,
    output logic                 side_ready_o,
    input  logic [  RD_ID_W-1:0] side_id_i,
    input  logic [   ADDR_W-1:0] side_addr_i,
    input  logic [AXI_LEN_W-1:0] side_len_i,

    // Slot of the next body burst
    input  logic                    ar_slot_busy_i,
    output logic                    ar_load_o,
    output logic [  ROB_SLOT_W-1:0] ar_slot_o,
    output logic [BEAT_INDEX_W-1:0] ar_last_index_o,
    output logic [     COUNT_W-1:0] ar_left_o,
    output logic                    setup_o,

    // Segments for the drain
    output logic                drain_valid_o,
    input  logic                drain_load_i,
    output logic [ COUNT_W-1:0] drain_items_o,
    output logic [ COUNT_W-1:0] drain_reads_o,
    output logic [OFFSET_W-1:0] drain_offset_o,
    output logic [   LANES-1:0] drain_last_lanes_o,
    output logic                drain_last_o,

    // AXI4 read address
    output logic [  RD_ID_W-1:0] m_axi_arid_o,
    output logic [   ADDR_W-1:0] m_axi_araddr_o,
    output logic [AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - OFFSET_W;
  localparam int unsigned BLOCK_ADDR_W = BEAT_ADDR_W - BEAT_INDEX_W;
  localparam int unsigned TAKE_W = BEAT_INDEX_W + 1;

  // A page chain keeps a few segments between the burst walk and the drain,
  // while a pass has only one.
  localparam int unsigned SEGMENT_DEPTH = SEGMENT_PORT ? 4 : 2;
  localparam int unsigned SEGMENT_COUNT_W = $clog2(SEGMENT_DEPTH + 1);

  typedef struct packed {
    logic [COUNT_W-1:0]  items;
    logic [COUNT_W-1:0]  reads;
    logic [OFFSET_W-1:0] offset;
    logic [LANES-1:0]    last_lanes;
    logic                last;
  } segment_t;

  // Step a slot number, wrapping after the last body slot
  function automatic logic [ROB_SLOT_W-1:0] next_slot(logic [ROB_SLOT_W-1:0] slot);
    return (slot == ROB_SLOT_W'(BODY_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Segment setup
  logic segment_take;
  logic [ADDR_W-1:0] take_addr;
  logic [LEN_W-1:0] take_tuples;
  logic take_last;
  logic [1:0] take_log2;
  logic setup_q;
  logic [LANE_COUNT_W-1:0] lane_count_q;
  logic [OFFSET_W-1:0] offset_q;
  logic [BEAT_ADDR_W-1:0] segment_beat_q;
  logic segment_last_q;
  logic walker_load;
  logic [COUNT_W-1:0] read_beats;
  logic [BLOCK_ADDR_W-1:0] next_block;
  segment_t setup_segment;

  // Segments waiting for the drain
  logic segment_room;
  segment_t drain_segment;
  logic [SEGMENT_COUNT_W-1:0] segment_count;

  // Address channel
  logic [BEAT_ADDR_W-1:0] ar_beat_q;
  logic [COUNT_W-1:0] ar_left_q;
  logic [ROB_SLOT_W-1:0] ar_slot_q;
  logic [TAKE_W-1:0] ar_room;
  logic [TAKE_W-1:0] ar_take;
  logic ar_fits;
  logic ar_step;
  logic ar_load;
  logic side_load;
  logic arvalid_q;
  logic [RD_ID_W-1:0] arid_q;
  logic [ADDR_W-1:0] araddr_q;
  logic [AXI_LEN_W-1:0] arlen_q;

  // Pick the segment source
  // A pass is taken as one segment in its start cycle.
  always_comb begin
    if (SEGMENT_PORT) begin
      segment_take = segment_valid_i && segment_ready_o && !stopping_i;
      take_addr = segment_addr_i;
      take_tuples = segment_tuples_i;
      take_last = segment_last_i;
      take_log2 = tuple_log2_i;
    end else begin
      segment_take = pass_start_i;
      take_addr = cfg_i.in_addr;
      take_tuples = cfg_i.length;
      take_last = 1'b1;
      take_log2 = tuple_log2_lanes(cfg_i.tuple_size);
    end
  end

  assign segment_ready_o = SEGMENT_PORT && running_i && !setup_q;

  // Capture the segment shape
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
    end else if (segment_take) begin
      setup_q <= 1'b1;
    end else if (stopping_i || walker_load) begin
      setup_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_count_q <= '0;
      offset_q <= '0;
      segment_beat_q <= '0;
      segment_last_q <= 1'b0;
    end else if (segment_take) begin
      lane_count_q <= LANE_COUNT_W'(take_tuples) << take_log2;
      offset_q <= take_addr[OFFSET_W-1:0];
      segment_beat_q <= take_addr[ADDR_W-1:OFFSET_W];
      segment_last_q <= take_last;
    end
  end

  // Count the memory beats that hold input bytes
  assign read_beats = COUNT_W'(({lane_count_q, 3'b000} + BYTES_W'(offset_q) + BYTES_W'(STRB_W - 1)) >>
                               OFFSET_W);

  // Describe the segment for the drain
  always_comb begin
    setup_segment.items  = COUNT_W'((lane_count_q + LANE_COUNT_W'(2 * LANES - 1)) >> $clog2(LANES));
    setup_segment.reads  = read_beats;
    setup_segment.offset = offset_q;
    setup_segment.last   = segment_last_q;
    unique case (lane_count_q[1:0])
      2'd1: setup_segment.last_lanes = 4'b0001;
      2'd2: setup_segment.last_lanes = 4'b0011;
      2'd3: setup_segment.last_lanes = 4'b0111;
      default: setup_segment.last_lanes = 4'b1111;
    endcase
  end

  // The walk takes the next segment once every burst of the current one is
  // presented, so the bursts of consecutive segments follow back to back.
  assign walker_load = setup_q && (ar_left_q == '0) && segment_room && !stopping_i;

  // Queue segments for the drain
  lhj_fifo #(
      .data_t(segment_t),
      .DEPTH (SEGMENT_DEPTH)
  ) u_segments (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (stopping_i || pass_start_i),
      .in_valid_i (walker_load),
      .in_ready_o (segment_room),
      .in_data_i  (setup_segment),
      .out_valid_o(drain_valid_o),
      .out_ready_i(drain_load_i),
      .out_data_o (drain_segment),
      .count_o    (segment_count)
  );

  assign drain_items_o = drain_segment.items;
  assign drain_reads_o = drain_segment.reads;
  assign drain_offset_o = drain_segment.offset;
  assign drain_last_lanes_o = drain_segment.last_lanes;
  assign drain_last_o = drain_segment.last;

  // Size the next burst
  assign ar_room = TAKE_W'(RD_BURST_BEATS) - TAKE_W'(ar_beat_q[BEAT_INDEX_W-1:0]);
  assign ar_fits = (ar_left_q[COUNT_W-1:TAKE_W] == '0) && (ar_left_q[TAKE_W-1:0] <= ar_room);
  assign ar_take = ar_fits ? ar_left_q[TAKE_W-1:0] : ar_room;

  // An address is loaded only while none is presented, which keeps ARREADY and
  // the error response off the address adders. A burst takes 16 cycles of data,
  // so one address every other cycle loses no throughput.
  assign ar_step = (ar_left_q != '0) && !ar_slot_busy_i && !arvalid_q && !side_valid_i;
  assign ar_load = ar_step && !stopping_i;

  // A side burst takes the address register ahead of the walk.
  assign side_load = side_valid_i && !arvalid_q && !stopping_i;
  assign side_ready_o = side_load;

  // Step to the next burst block
  // Synthesis turns an increment behind a load enable into a ripple chain, so
  // the carries are formed here as a prefix of ANDs.
  always_comb begin
    logic [BLOCK_ADDR_W-1:0] block;
    logic [BLOCK_ADDR_W-1:0] ones_below;
    block = ar_beat_q[BEAT_ADDR_W-1:BEAT_INDEX_W];
    ones_below = block;
    for (int unsigned span = 1; span < BLOCK_ADDR_W; span = span * 2) begin
      ones_below = ones_below & ((ones_below << span) | ~({BLOCK_ADDR_W{1'b1}} << span));
    end
    next_block = block ^ {ones_below[BLOCK_ADDR_W-2:0], 1'b1};
  end

  // Walk the bursts
  // The walk goes on in the cycle of a stop, which is harmless because the
  // remaining count is cleared and the next pass starts it again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_beat_q <= '0;
    end else if (walker_load) begin
      ar_beat_q <= segment_beat_q;
    end else if (ar_step) begin
      ar_beat_q <= {next_block, BEAT_INDEX_W'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_slot_q <= '0;
    end else if (pass_start_i) begin
      ar_slot_q <= '0;
    end else if (ar_step) begin
      ar_slot_q <= next_slot(ar_slot_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_left_q <= '0;
    end else if (pass_start_i || stopping_i) begin
      ar_left_q <= '0;
    end else if (walker_load) begin
      ar_left_q <= read_beats;
    end else if (ar_step) begin
      ar_left_q <= ar_left_q - COUNT_W'(ar_take);
    end
  end

  assign ar_load_o = ar_load;
  assign ar_slot_o = ar_slot_q;
  assign ar_last_index_o = BEAT_INDEX_W'(ar_take - 1'b1);
  assign ar_left_o = ar_left_q;
  assign setup_o = setup_q;

  // Present the address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
      arid_q <= '0;
      araddr_q <= '0;
      arlen_q <= '0;
    end else if (ar_load) begin
      arvalid_q <= 1'b1;
      arid_q <= RD_ID_W'(ar_slot_q);
      araddr_q <= {ar_beat_q, OFFSET_W'(0)};
      arlen_q <= AXI_LEN_W'(ar_take - 1'b1);
    end else if (side_load) begin
      arvalid_q <= 1'b1;
      arid_q <= side_id_i;
      araddr_q <= side_addr_i;
      arlen_q <= side_len_i;
    end else if (m_axi_arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid_o = arvalid_q;
  assign m_axi_arid_o = arid_q;
  assign m_axi_araddr_o = araddr_q;
  assign m_axi_arlen_o = arlen_q;
  assign m_axi_arsize_o = AXI_SIZE_32B;
  assign m_axi_arburst_o = AXI_BURST_INCR;

  // Assertions
`ifndef SYNTHESIS
  logic [63:0] input_first_beat;
  logic [63:0] input_last_beat;
  logic [63:0] burst_first_beat;
  logic [63:0] burst_last_beat;
  logic [31:0] burst_end_index;
  logic [63:0] setup_last_beat;
  logic [63:0] walk_first_beat_q;
  logic [63:0] walk_last_beat_q;
  logic ar_side_q;

  // Keep the input beats of the segment behind each burst
  assign setup_last_beat = (64'({segment_beat_q, offset_q}) + (64'(lane_count_q) << 3) - 64'd1) >>
      OFFSET_W;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_first_beat_q <= '0;
      walk_last_beat_q <= '0;
      input_first_beat <= '0;
      input_last_beat <= '0;
      ar_side_q <= 1'b0;
    end else begin
      if (walker_load) begin
        walk_first_beat_q <= 64'(segment_beat_q);
        walk_last_beat_q  <= setup_last_beat;
      end
      if (ar_load) begin
        input_first_beat <= walk_first_beat_q;
        input_last_beat <= walk_last_beat_q;
        ar_side_q <= 1'b0;
      end else if (side_load) begin
        ar_side_q <= 1'b1;
      end
    end
  end

  assign burst_first_beat = 64'(m_axi_araddr_o) >> OFFSET_W;
  assign burst_last_beat  = burst_first_beat + 64'(m_axi_arlen_o);
  assign burst_end_index  = 32'(m_axi_araddr_o[OFFSET_W+:BEAT_INDEX_W]) + 32'(m_axi_arlen_o);
`endif

  `LHJ_ASSERT_HANDSHAKE(ArStable_A, m_axi_arvalid_o, m_axi_arready_i, m_axi_araddr_o)
  `LHJ_ASSERT(ArIdStable_A, m_axi_arvalid_o && !m_axi_arready_i |=> $stable(m_axi_arid_o))
  `LHJ_ASSERT(ArLenStable_A, m_axi_arvalid_o && !m_axi_arready_i |=> $stable(m_axi_arlen_o))
  `LHJ_ASSERT(ArAfterFirstBeat_A,
              m_axi_arvalid_o && !ar_side_q |-> burst_first_beat >= input_first_beat)
  `LHJ_ASSERT(ArBeforeLastBeat_A,
              m_axi_arvalid_o && !ar_side_q |-> burst_last_beat <= input_last_beat)
  `LHJ_ASSERT(ArInsideBlock_A, m_axi_arvalid_o |-> burst_end_index < RD_BURST_BEATS)
  `LHJ_ASSERT(BodyIdInsideSlots_A, m_axi_arvalid_o && !ar_side_q |-> 32'(m_axi_arid_o) < BODY_SLOTS)
  `LHJ_ASSERT(SideIdOutsideSlots_A,
              m_axi_arvalid_o && ar_side_q |-> 32'(m_axi_arid_o) >= BODY_SLOTS)
  `LHJ_ASSERT(SegmentNotEmpty_A, segment_take |-> take_tuples != '0)
  `LHJ_ASSERT(SegmentQueueRoom_A, walker_load |-> 32'(segment_count) < SEGMENT_DEPTH)

endmodule
