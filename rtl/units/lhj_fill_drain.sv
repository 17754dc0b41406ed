// Fill drain walk

`include "lhj_assert.svh"

module lhj_fill_drain
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT,
    parameter int unsigned DRAIN_DEPTH = 4,
    localparam int unsigned ROW_W = PARTITION_BITS_MAX - BANK_W,
    localparam int unsigned PARTS = 1 << PARTITION_BITS_MAX,
    localparam int unsigned RING_SHIFT_W = $clog2(ROW_W + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic start_i,

    // Geometry
    input logic [ PART_BITS_W-1:0] part_bits_i,
    input logic [RING_SHIFT_W-1:0] ring_shift_i,
    input logic [       ROW_W-1:0] ring_mask_i,

    // Partitions with a held head or a partial line, in index order
    input logic [PARTS-1:0] held_i,
    input logic [PARTS-1:0] nonempty_i,

    // Fill state reads
    output logic        [BANKS-1:0] state_read_o,
    output logic        [ROW_W-1:0] state_read_index_o,
    input  fill_state_t [BANKS-1:0] state_rdata_i,

    // Held heads and partial lines
    output logic        event_valid_o,
    input  logic        event_ready_i,
    output line_event_t event_o,

    output logic busy_o
);

  localparam int unsigned CHUNK = (PARTS < 32) ? PARTS : 32;
  localparam int unsigned CHUNK_W = $clog2(CHUNK);
  localparam int unsigned CHUNKS = PARTS / CHUNK;
  localparam int unsigned CHUNK_INDEX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_DEPTH + 1);
  localparam int unsigned STAGES = 3;

  // Walk
  logic walking_q;
  logic loaded_q;
  logic [CHUNK-1:0] held_word_q;
  logic [CHUNK-1:0] nonempty_word_q;
  logic [CHUNK-1:0] word;
  logic [CHUNK_INDEX_W-1:0] word_chunk_q;
  logic [CHUNK_INDEX_W:0] next_chunk_q;
  logic [CHUNK_INDEX_W:0] chunk_limit;
  logic [CHUNKS-1:0][CHUNK-1:0] held_chunks;
  logic [CHUNKS-1:0][CHUNK-1:0] nonempty_chunks;
  logic found;
  logic [CHUNK_W-1:0] found_index;
  logic found_head;
  logic credit;
  logic load;
  logic issue;

  // State read, two cycles of RAM latency
  logic [STAGES-1:0] stage_valid_q;
  logic [STAGES-1:0][PART_W-1:0] stage_part_q;
  logic [STAGES-1:0][BANK_W-1:0] stage_bank_q;
  logic [PART_W-1:0] found_part;
  logic [STAGES-1:0] stage_head_q;
  logic [PART_W-1:0] part;
  logic head;
  logic [ROW_W-1:0] part_index;
  logic [ROW_W-1:0] base;
  logic [ROW_W-1:0] row;
  logic [SLOT_W-1:0] line_first;
  fill_state_t state;
  line_event_t partial;

  logic fifo_in_ready;
  logic [DRAIN_COUNT_W-1:0] fifo_count;

  // Walk the chunks that hold 2^bits partitions
  always_comb begin
    chunk_limit = (CHUNK_INDEX_W + 1)'(1);
    if (part_bits_i > PART_BITS_W'(CHUNK_W)) begin
      chunk_limit = (CHUNK_INDEX_W + 1)'(1) << (part_bits_i - PART_BITS_W'(CHUNK_W));
    end
    if (32'(chunk_limit) > CHUNKS) chunk_limit = (CHUNK_INDEX_W + 1)'(CHUNKS);
  end

  assign held_chunks = held_i;
  assign nonempty_chunks = nonempty_i;
  assign word = held_word_q | nonempty_word_q;

  // Find the lowest partition of the word with a line left
  always_comb begin
    found = 1'b0;
    found_index = '0;
    for (int index = CHUNK - 1; index >= 0; index--) begin
      if (word[index]) begin
        found = 1'b1;
        found_index = CHUNK_W'(index);
      end
    end
  end

  // Send the held head of a partition ahead of its partial line
  assign found_head = held_word_q[found_index];

  assign credit = (32'(fifo_count) + 32'($countones(stage_valid_q))) < DRAIN_DEPTH;
  assign load = walking_q && (!loaded_q || !found);
  assign issue = walking_q && loaded_q && found && credit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
      loaded_q <= 1'b0;
      next_chunk_q <= '0;
      stage_valid_q <= '0;
    end else if (flush_i) begin
      walking_q <= 1'b0;
      loaded_q <= 1'b0;
      next_chunk_q <= '0;
      stage_valid_q <= '0;
    end else begin
      if (start_i) begin
        walking_q <= 1'b1;
        loaded_q <= 1'b0;
        next_chunk_q <= '0;
      end else if (load) begin
        if (next_chunk_q < chunk_limit) begin
          loaded_q <= 1'b1;
          next_chunk_q <= next_chunk_q + 1'b1;
        end else begin
          walking_q <= 1'b0;
        end
      end
      stage_valid_q <= {stage_valid_q[STAGES-2:0], issue};
    end
  end

  assign found_part = PART_W'(word_chunk_q) << CHUNK_W | PART_W'(found_index);

  // Load a chunk or clear the line just issued
  // The held word is reset because the paged build holds no head, and an unreset register that
  // only ever loads zero would be taken as a constant of unknown power-up value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_word_q <= '0;
    end else if (load) begin
      held_word_q <= held_chunks[next_chunk_q[CHUNK_INDEX_W-1:0]];
    end else if (issue) begin
      held_word_q[found_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      nonempty_word_q <= nonempty_chunks[next_chunk_q[CHUNK_INDEX_W-1:0]];
      word_chunk_q <= next_chunk_q[CHUNK_INDEX_W-1:0];
    end else if (issue) begin
      if (!found_head) nonempty_word_q[found_index] <= 1'b0;
    end
    stage_part_q[0] <= found_part;
    stage_bank_q[0] <= part_bank(found_part);
    stage_head_q[0] <= found_head;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      stage_part_q[stage] <= stage_part_q[stage-1];
      stage_bank_q[stage] <= stage_bank_q[stage-1];
      stage_head_q[stage] <= stage_head_q[stage-1];
    end
  end

  // Read the state of the partition
  always_comb begin
    state_read_o = '0;
    state_read_o[stage_bank_q[0]] = stage_valid_q[0];
  end

  assign state_read_index_o = stage_part_q[0][BANK_W+:ROW_W];

  // Turn the state into a held head line or a partial line
  assign part = stage_part_q[STAGES-1];
  assign head = stage_head_q[STAGES-1];
  assign part_index = part[BANK_W+:ROW_W];
  assign state = state_rdata_i[stage_bank_q[STAGES-1]];

  assign base = part_index << ring_shift_i;
  assign row = head ? base : base | (state.buffer[ROW_W-1:0] & ring_mask_i);
  assign line_first = state.held ? '0 : state.line_start;

  always_comb begin
    partial.part = part;
    partial.row = FILL_ROW_W'(row);
    partial.first_slot = head ? state.line_start : line_first;
    partial.last_slot = head ? SLOT_W'(SLOTS - 1) : state.next_slot - 1'b1;
    partial.head = head;
  end

  lhj_fifo #(
      .data_t(line_event_t),
      .DEPTH (DRAIN_DEPTH)
  ) u_partial (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (stage_valid_q[STAGES-1]),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (partial),
      .out_valid_o(event_valid_o),
      .out_ready_i(event_ready_i),
      .out_data_o (event_o),
      .count_o    (fifo_count)
  );

  assign busy_o = walking_q || (stage_valid_q != '0) || event_valid_o;

  `LHJ_ASSERT(PartialFits_A, stage_valid_q[STAGES-1] |-> fifo_in_ready)
  `LHJ_ASSERT(NeverEmptyLine_A, stage_valid_q[STAGES-1] && !head |-> state.next_slot > line_first)
  `LHJ_ASSERT(HeadIsHeld_A,
              stage_valid_q[STAGES-1] && head |-> state.held && state.line_start != '0)
  `LHJ_ASSERT(NoStartWhileWalking_A, start_i |-> !busy_o)

endmodule
