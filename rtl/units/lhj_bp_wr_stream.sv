// Write staging of one stream

`include "lhj_assert.svh"

module lhj_bp_wr_stream
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    parameter int unsigned LINES = 16,
    localparam int unsigned INDEX_W = $clog2(LINES),
    localparam int unsigned PTR_W = INDEX_W + 1,
    localparam int unsigned LINE_NUMBER_W = ADDR_W - LINE_ADDR_LSB,
    localparam int unsigned BURST_LEN_W = $clog2(BP_WR_BURST_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Lines of this stream that are kept
    input  logic                     line_valid_i,
    input  logic [LINE_NUMBER_W-1:0] line_number_i,
    input  logic                     line_low_i,
    input  logic                     line_high_i,
    input  logic                     line_close_i,
    output logic                     ready_o,
    output logic [      INDEX_W-1:0] write_index_o,
    output logic                     idle_o,

    // Next burst
    output logic                   burst_valid_o,
    output logic [    INDEX_W-1:0] burst_entry_o,
    output logic [     ADDR_W-1:0] burst_addr_o,
    output logic [BURST_LEN_W-1:0] burst_len_o,
    output logic                   burst_upper_o,
    input  logic                   burst_take_i,

    // Lines whose last beat has been read
    input logic line_done_i
);

  localparam int unsigned BLOCK_LINES = BP_WR_BURST_BEATS * STRB_W / LINE_BYTES;
  localparam int unsigned BLOCK_LINE_W = $clog2(BLOCK_LINES);
  localparam int unsigned LINE_COUNT_W = BLOCK_LINE_W + 1;
  localparam int unsigned BEAT_COUNT_W = BURST_LEN_W + 1;
  localparam int unsigned BEAT_ADDR_LSB = $clog2(STRB_W);
  localparam int unsigned BLOCK_ADDR_LSB = LINE_ADDR_LSB + BLOCK_LINE_W;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PTR_W-1:0] ptr_t;

  // Ring pointers
  ptr_t write_ptr_q;
  ptr_t issue_ptr_q;
  ptr_t free_ptr_q;
  ptr_t write_ptr_d;
  ptr_t issue_ptr_d;
  ptr_t free_ptr_d;
  ptr_t pending;

  // Staged lines
  logic [LINE_NUMBER_W-1:0] entry_line_q[LINES];
  logic [LINES-1:0] entry_low_q;
  logic [LINES-1:0] entry_high_q;
  logic [LINES-1:0] entry_joins_q;
  logic [LINES-1:0] entry_final_q;
  logic stage;
  logic line_joins;
  logic line_final;

  // Last staged line and close
  logic [LINE_NUMBER_W-1:0] last_line_q;
  logic last_open_q;
  logic last_high_q;
  logic closed_q;
  logic room_q;
  logic waiting_q;

  // Burst search
  logic [BLOCK_LINES-1:0] run_joins;
  logic [BLOCK_LINES-1:0] run;
  index_t head;
  logic [LINE_COUNT_W-1:0] run_lines;
  logic run_final;
  logic run_high;
  logic run_complete;
  logic [BEAT_COUNT_W-1:0] run_beats;

  // Registered burst
  logic burst_valid_q;
  index_t burst_entry_q;
  logic [LINE_COUNT_W-1:0] burst_lines_q;
  logic [ADDR_W-1:0] burst_addr_q;
  logic [BURST_LEN_W-1:0] burst_len_q;
  logic burst_upper_q;

  // Classify the incoming line
  // A line continues the run of the line before it only inside one block and
  // only where no empty half lies between them, so every run is one burst.
  // Inside a block the next line differs only in its low bits, which keeps a
  // full-width increment off the input path.
  assign stage = line_valid_i && (line_low_i || line_high_i);
  assign line_joins = last_open_q
      && (line_number_i[LINE_NUMBER_W-1:BLOCK_LINE_W] == last_line_q[LINE_NUMBER_W-1:BLOCK_LINE_W])
      && (line_number_i[BLOCK_LINE_W-1:0] == last_line_q[BLOCK_LINE_W-1:0] + 1'b1)
      && (line_number_i[BLOCK_LINE_W-1:0] != '0) && line_low_i && last_high_q;
  assign line_final = (line_number_i[BLOCK_LINE_W-1:0] == BLOCK_LINE_W'(BLOCK_LINES - 1))
      || !line_high_i;

  // Store the line description
  always_ff @(posedge clk_i) begin
    if (stage) entry_line_q[write_ptr_q[INDEX_W-1:0]] <= line_number_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_low_q   <= '0;
      entry_high_q  <= '0;
      entry_joins_q <= '0;
      entry_final_q <= '0;
    end else if (stage) begin
      entry_low_q[write_ptr_q[INDEX_W-1:0]]   <= line_low_i;
      entry_high_q[write_ptr_q[INDEX_W-1:0]]  <= line_high_i;
      entry_joins_q[write_ptr_q[INDEX_W-1:0]] <= line_joins;
      entry_final_q[write_ptr_q[INDEX_W-1:0]] <= line_final;
    end
  end

  // Remember the last line until the stream closes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_line_q <= '0;
      last_open_q <= 1'b0;
      last_high_q <= 1'b0;
    end else if (abort_i) begin
      last_open_q <= 1'b0;
    end else if (line_valid_i) begin
      if (stage) begin
        last_line_q <= line_number_i;
        last_high_q <= line_high_i;
        last_open_q <= !line_close_i;
      end else if (line_close_i) begin
        last_open_q <= 1'b0;
      end
    end
  end

  // Hold a closed stream until its last line has an AW
  // Lines of the next round are refused meanwhile, so they never join a burst
  // of the closed stream and never keep its partial block waiting.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= 1'b0;
    end else if (abort_i) begin
      closed_q <= 1'b0;
    end else if (line_valid_i && line_close_i) begin
      closed_q <= 1'b1;
    end else if (issue_ptr_q == write_ptr_q) begin
      closed_q <= 1'b0;
    end
  end

  // Advance the pointers
  // An abort drops the lines that have no AW yet.
  assign write_ptr_d = abort_i ? issue_ptr_q : write_ptr_q + PTR_W'(stage);
  assign issue_ptr_d = issue_ptr_q + (burst_take_i ? PTR_W'(burst_lines_q) : '0);
  assign free_ptr_d  = free_ptr_q + PTR_W'(line_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      issue_ptr_q <= '0;
      free_ptr_q <= '0;
      room_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_d;
      issue_ptr_q <= issue_ptr_d;
      free_ptr_q <= free_ptr_d;
      room_q <= ptr_t'(write_ptr_d - free_ptr_d) != PTR_W'(LINES);
    end
  end

  assign ready_o = room_q && !closed_q;
  assign write_index_o = write_ptr_q[INDEX_W-1:0];

  // Find the run of lines at the head
  assign pending = write_ptr_q - issue_ptr_q;
  assign head = issue_ptr_q[INDEX_W-1:0];

  always_comb begin
    run_joins[0] = 1'b1;
    for (int unsigned offset = 1; offset < BLOCK_LINES; offset++) begin
      run_joins[offset] = (PTR_W'(offset) < pending)
          && entry_joins_q[index_t'(head + index_t'(offset))];
    end
  end

  for (genvar offset = 0; offset < BLOCK_LINES; offset++) begin : gen_run
    assign run[offset] = &run_joins[offset:0];
  end

  always_comb begin
    run_lines = LINE_COUNT_W'(1);
    run_final = entry_final_q[head];
    run_high  = entry_high_q[head];
    for (int unsigned offset = 1; offset < BLOCK_LINES; offset++) begin
      if (run[offset]) begin
        run_lines = LINE_COUNT_W'(offset + 1);
        run_final = entry_final_q[index_t'(head+index_t'(offset))];
        run_high  = entry_high_q[index_t'(head+index_t'(offset))];
      end
    end
  end

  // Send a run once nothing more can join it
  assign run_complete = run_final || (pending > PTR_W'(run_lines)) || closed_q;
  assign run_beats = BEAT_COUNT_W'({run_lines, 1'b0}) - BEAT_COUNT_W'(!entry_low_q[head])
      - BEAT_COUNT_W'(!run_high);

  // Register the burst
  // A taken burst is not offered again in the next cycle, because that offer
  // was formed before the head moved.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      burst_entry_q <= '0;
      burst_lines_q <= '0;
      burst_addr_q  <= '0;
      burst_len_q   <= '0;
      burst_upper_q <= 1'b0;
    end else begin
      burst_valid_q <= !abort_i && !burst_take_i && (pending != '0) && run_complete;
      burst_entry_q <= head;
      burst_lines_q <= run_lines;
      burst_addr_q  <= {entry_line_q[head], !entry_low_q[head], BEAT_ADDR_LSB'(0)};
      burst_len_q   <= BURST_LEN_W'(run_beats - 1'b1);
      burst_upper_q <= !entry_low_q[head];
    end
  end

  assign burst_valid_o = burst_valid_q;
  assign burst_entry_o = burst_entry_q;
  assign burst_addr_o  = burst_addr_q;
  assign burst_len_o   = burst_len_q;
  assign burst_upper_o = burst_upper_q;

  // Note staged lines that only wait for more
  // Any line of this stream clears the flag for a cycle, because the flag is
  // formed from the state before that line is staged.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= !abort_i && !line_valid_i && (pending != '0) && !run_complete;
    end
  end

  // Report idle with nothing issued or closed
  // An open run that waits for its block to fill still counts as idle.
  assign idle_o = !closed_q && (issue_ptr_q == free_ptr_q)
      && ((write_ptr_q == issue_ptr_q) || waiting_q);

`ifndef SYNTHESIS
  // Track every line of the stream, empty ones too, for the order check
  logic seen_open_q;
  logic [LINE_NUMBER_W-1:0] seen_line_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_open_q <= 1'b0;
      seen_line_q <= '0;
    end else if (abort_i) begin
      seen_open_q <= 1'b0;
    end else if (line_valid_i) begin
      seen_open_q <= !line_close_i;
      seen_line_q <= line_number_i;
    end
  end

  `LHJ_ASSERT(LinesInOrder_A, line_valid_i && seen_open_q |-> line_number_i > seen_line_q)
`endif

  // Check the ring
  `LHJ_ASSERT(StageWithRoom_A, stage |-> room_q && !closed_q)
  `LHJ_ASSERT(RingInRange_A, ptr_t'(write_ptr_q - free_ptr_q) <= PTR_W'(LINES))
  `LHJ_ASSERT(IssueInsideRing_A,
              ptr_t'(issue_ptr_q - free_ptr_q) <= ptr_t'(write_ptr_q - free_ptr_q))
  `LHJ_ASSERT(DoneOnlyIssued_A, line_done_i |-> issue_ptr_q != free_ptr_q)

  // Check bursts
  `LHJ_ASSERT(TakeOffered_A, burst_take_i |-> burst_valid_q && !abort_i)
  `LHJ_ASSERT(TakeStaged_A, burst_take_i |-> PTR_W'(burst_lines_q) <= pending)
  `LHJ_ASSERT(BurstInBlock_A,
              burst_valid_q |-> burst_addr_q[BLOCK_ADDR_LSB-1:BEAT_ADDR_LSB] <= ~burst_len_q)
  `LHJ_ASSERT(RunBeatsNonZero_A, pending != '0 |-> run_beats != '0)

  // Check that idle leaves nothing to issue
  `LHJ_ASSERT(
      IdleNothingIssuable_A,
      idle_o |-> !burst_valid_q && (pending == '0 || !run_complete) && pending < PTR_W'(BLOCK_LINES))

  // Cover the ways a burst ends
  `LHJ_COVER(FullBlock_C, burst_take_i && burst_len_q == BURST_LEN_W'(BP_WR_BURST_BEATS - 1))
  `LHJ_COVER(ClosedPartial_C, closed_q && burst_take_i)
  `LHJ_COVER(UpperStart_C, burst_take_i && burst_upper_q)
  `LHJ_COVER(RingFull_C, !room_q)
  `LHJ_COVER(IdleWithRun_C, idle_o && pending != '0)

endmodule
