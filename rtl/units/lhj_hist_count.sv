// Histogram intake and bank queues

`include "lhj_assert.svh"

module lhj_hist_count
  import lhj_pkg::*;
#(
    parameter int unsigned ROW_W = 9,
    parameter int unsigned AMOUNT_W = 4,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic drop_i,

    // Beats with partitions
    input  logic       part_valid_i,
    output logic       part_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // Only the partitions and lane flags of a beat are counted.
    input  part_beat_t part_i,
    // verilator lint_on UNUSEDSIGNAL

    // Increments to the banks, one per bank and cycle
    output logic [BANKS-1:0]               increment_valid_o,
    output logic [BANKS-1:0][   ROW_W-1:0] increment_row_o,
    output logic [BANKS-1:0][AMOUNT_W-1:0] increment_amount_o,
    input  logic                           banks_busy_i,

    output logic done_o,
    output logic idle_o
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [ROW_W-1:0]    row;
    logic [AMOUNT_W-1:0] amount;
  } increment_t;

  // Held beat
  logic                               beat_valid_q;
  logic       [LANES-1:0]             beat_count_q;
  logic       [LANES-1:0][PART_W-1:0] beat_part_q;
  logic       [LANES-1:0][BANK_W-1:0] beat_bank_q;
  logic                               beat_last_q;
  logic                               last_q;
  logic                               done_q;

  logic                               accept;
  logic                               push;
  logic                               queues_ready;
  logic                               queues_empty;
  logic       [LANES-1:0]             leader;
  increment_t [LANES-1:0]             increment;
  logic       [BANKS-1:0]             queue_ready;
  logic       [BANKS-1:0]             queue_empty;
  increment_t [BANKS-1:0]             queue_out;

  assign queues_ready = &queue_ready;
  assign queues_empty = &queue_empty;
  assign part_ready_o = drop_i || !beat_valid_q || queues_ready;
  assign accept = part_valid_i && part_ready_o && !drop_i && !clear_i;
  assign push = beat_valid_q && queues_ready;

  // Hold one beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (clear_i) begin
      beat_valid_q <= 1'b0;
    end else if (accept) begin
      beat_valid_q <= 1'b1;
    end else if (push) begin
      beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      beat_count_q <= part_i.tuple_start & part_i.lane_valid;
      beat_part_q  <= part_i.part;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        beat_bank_q[lane] <= part_bank(part_i.part[lane]);
      end
      beat_last_q <= part_i.last;
    end
  end

  // Merge lanes of one partition into the first of them
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      leader[lane] = beat_count_q[lane];
      increment[lane].row = beat_part_q[lane][BANK_W+:ROW_W];
      increment[lane].amount = '0;
      for (int unsigned other = 0; other < LANES; other++) begin
        if (beat_count_q[other] && beat_part_q[other] == beat_part_q[lane]) begin
          if (other < lane) leader[lane] = 1'b0;
          if (other >= lane) increment[lane].amount = increment[lane].amount + 1'b1;
        end
      end
    end
  end

  // Queue increments per bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_queue
    logic [LANES-1:0] to_bank;
    logic [QUEUE_COUNT_W-1:0] count;

    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        to_bank[lane] = push && leader[lane] && (beat_bank_q[lane] == BANK_W'(bank));
      end
    end

    lhj_mwq #(
        .data_t(increment_t),
        .PUSH  (LANES),
        .DEPTH (QUEUE_DEPTH)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (to_bank),
        .in_data_i  (increment),
        .in_ready_o (queue_ready[bank]),
        .out_valid_o(increment_valid_o[bank]),
        .out_ready_i(1'b1),
        .out_data_o (queue_out[bank]),
        .count_o    (count)
    );

    assign queue_empty[bank] = (count == '0);
    assign increment_row_o[bank] = queue_out[bank].row;
    assign increment_amount_o[bank] = queue_out[bank].amount;
  end

  // Report the end once the last beat has reached the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      last_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= last_q && queues_empty && !banks_busy_i;
      if (push && beat_last_q) begin
        last_q <= 1'b1;
      end else if (queues_empty && !banks_busy_i) begin
        last_q <= 1'b0;
      end
    end
  end

  assign done_o = done_q;
  assign idle_o = !beat_valid_q && queues_empty && !last_q && !done_q;

  `LHJ_ASSERT_HANDSHAKE(PartStable_A, part_valid_i, part_ready_o, part_i, clk_i,
                        (rst_ni && !clear_i && !drop_i))
  `LHJ_ASSERT(OneLastPending_A, push && beat_last_q |-> !last_q)
  `LHJ_ASSERT(NoBeatAfterLast_A, last_q |-> !beat_valid_q)
  `LHJ_ASSERT(DonePulse_A, done_q |=> !done_q)
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane_check
    `LHJ_ASSERT(PartInRange_A,
                beat_valid_q && beat_count_q[lane] |-> 32'(beat_part_q[lane]) < BANKS << ROW_W)
  end

  `LHJ_ASSERT_KNOWN(BeatKnown_A, beat_valid_q, {beat_count_q, beat_part_q, beat_last_q})
  `LHJ_ASSERT(BeatBank_A, beat_valid_q |-> beat_bank_q[0] == part_bank(beat_part_q[0]))

endmodule
