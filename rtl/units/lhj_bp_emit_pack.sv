// Emit line packer

`include "lhj_assert.svh"

module lhj_bp_emit_pack
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter stream_e STREAM = STREAM_RESULT,
    parameter int unsigned LINE_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Stream start
    input logic              start_i,
    input logic [ADDR_W-1:0] base_addr_i,

    // Lanes appended to the stream
    input  logic                         chunk_valid_i,
    input  logic [ SLOT_W:0]             chunk_lanes_i,
    input  logic [SLOTS-1:0][LANE_W-1:0] chunk_data_i,
    output logic                         open_o,

    // Stream end
    input  logic close_i,
    output logic close_ready_o,

    // Lines
    output logic     line_valid_o,
    input  logic     line_ready_i,
    output wr_line_t line_o,
    output logic     idle_o
);

  localparam int unsigned COUNT_W = $clog2(LINE_DEPTH + 1);

  logic chunk_valid_q;
  logic [SLOT_W:0] chunk_lanes_q;
  logic [SLOTS-1:0][LANE_W-1:0] chunk_data_q;
  logic [SLOT_W-1:0] fill_q;
  logic [ADDR_W-1:0] addr_q;
  logic [SLOTS-1:0][LANE_W-1:0] buffer_q;

  logic [SLOTS-1:0] chunk_mask;
  logic [SLOTS-1:0] placed_mask;
  logic [SLOTS-1:0] filled_mask;
  logic [SLOTS-1:0] current_mask;
  logic [SLOTS-1:0][LANE_W-1:0] placed_data;
  logic [SLOTS-1:0][LANE_W-1:0] line_data;
  logic [SLOT_W:0] fill_end;
  logic line_done;

  logic push;
  wr_line_t push_line;
  logic fifo_ready;
  logic [COUNT_W-1:0] fifo_count;

  // Expand a lane mask to byte strobes
  function automatic logic [LINE_BYTES-1:0] lane_strobes(logic [SLOTS-1:0] lanes);
    logic [LINE_BYTES-1:0] strobes;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      strobes[slot*LANE_BYTES+:LANE_BYTES] = {LANE_BYTES{lanes[slot]}};
    end
    return strobes;
  endfunction

  // Register the chunk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
      chunk_lanes_q <= '0;
    end else if (clear_i) begin
      chunk_valid_q <= 1'b0;
    end else begin
      chunk_valid_q <= chunk_valid_i;
      if (chunk_valid_i) chunk_lanes_q <= chunk_lanes_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_valid_i) chunk_data_q <= chunk_data_i;
  end

  // Rotate the chunk to the fill point
  // A chunk never holds more than a line, so the lanes that wrap past the end
  // of the line are exactly those below the fill point, and they open the next
  // line.
  always_comb begin
    chunk_mask  = (chunk_lanes_q >= (SLOT_W + 1)'(SLOTS)) ? '1 : SLOTS'((1 << chunk_lanes_q) - 1);
    filled_mask = SLOTS'((1 << fill_q) - 1);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      placed_data[slot] = chunk_data_q[SLOT_W'(slot-fill_q)];
      placed_mask[slot] = chunk_mask[SLOT_W'(slot-fill_q)];
    end
    current_mask = placed_mask & ~filled_mask;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      line_data[slot] = current_mask[slot] ? placed_data[slot] : buffer_q[slot];
    end
    fill_end  = {1'b0, fill_q} + chunk_lanes_q;
    line_done = chunk_valid_q && (fill_end >= (SLOT_W + 1)'(SLOTS));
  end

  // Form the pushed line
  always_comb begin
    push_line.stream = STREAM;
    push_line.close  = close_i;
    push_line.addr   = addr_q;
    if (close_i) begin
      push_line.strb = lane_strobes(filled_mask);
      push_line.data = buffer_q;
    end else begin
      push_line.strb = '1;
      push_line.data = line_data;
    end
  end
  assign push = line_done || close_i;

  // Advance the fill point and the line address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      addr_q <= '0;
    end else if (clear_i) begin
      fill_q <= '0;
    end else if (start_i) begin
      fill_q <= '0;
      addr_q <= base_addr_i;
    end else if (close_i) begin
      fill_q <= '0;
    end else if (chunk_valid_q) begin
      fill_q <= fill_end[SLOT_W-1:0];
      if (line_done) addr_q <= addr_q + ADDR_W'(LINE_BYTES);
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_valid_q) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (placed_mask[slot]) buffer_q[slot] <= placed_data[slot];
      end
    end
  end

  // Queue finished lines
  lhj_fifo #(
      .data_t(wr_line_t),
      .DEPTH (LINE_DEPTH)
  ) u_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_line),
      .out_valid_o(line_valid_o),
      .out_ready_i(line_ready_i),
      .out_data_o (line_o),
      .count_o    (fifo_count)
  );

  // Flow control
  // A chunk taken now can push a line two cycles later, behind the chunk still
  // registered here, so room is kept for both.
  assign open_o = (32'(fifo_count) + 32'(chunk_valid_q) + 32'd1) <= LINE_DEPTH;
  assign close_ready_o = !chunk_valid_q && fifo_ready;
  assign idle_o = !chunk_valid_q && !line_valid_o;

  // Assertions
  `LHJ_ASSERT(ChunkLanesInRange_A,
              chunk_valid_i |-> (chunk_lanes_i != '0) && (chunk_lanes_i <= (SLOT_W + 1)'(SLOTS)))
  `LHJ_ASSERT(ChunkOnlyWhenOpen_A, chunk_valid_i |-> open_o)
  `LHJ_ASSERT(CloseAlone_A, close_i |-> close_ready_o && !start_i)
  `LHJ_ASSERT(PushHasRoom_A, push |-> fifo_ready)
  `LHJ_ASSERT(StartAligned_A, start_i |-> (base_addr_i[LINE_ADDR_LSB-1:0] == '0))
  `LHJ_ASSERT_KNOWN(ChunkKnown_A, 1'b1, chunk_valid_i)
  `LHJ_ASSERT_KNOWN(CloseKnown_A, 1'b1, close_i)

endmodule
