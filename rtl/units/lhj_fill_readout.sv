// Fill line read-out

`include "lhj_assert.svh"

module lhj_fill_readout
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT,
    parameter int unsigned OUT_DEPTH = 6,
    localparam int unsigned ROW_W = PARTITION_BITS_MAX - BANK_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Full lines from the banks
    input  logic        [BANKS-1:0] event_valid_i,
    output logic        [BANKS-1:0] event_ready_o,
    input  line_event_t [BANKS-1:0] event_i,

    // Partial lines from the drain
    input  logic        drain_valid_i,
    output logic        drain_ready_o,
    input  line_event_t drain_i,

    // Bank access
    output logic [BANKS-1:0]                        grant_o,
    output logic [BANKS-1:0]                        read_o,
    output logic [ROW_W-1:0]                        read_row_o,
    output logic                                    read_head_o,
    output logic [ROW_W-1:0]                        read_index_o,
    input  logic [BANKS-1:0][SLOTS-1:0][LANE_W-1:0] rdata_i,

    // Lines to flush
    output logic  line_valid_o,
    input  logic  line_ready_i,
    output line_t line_o,

    output logic busy_o
);

  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAGES = 4;

  logic credit;
  logic pick_found;
  logic [BANK_W-1:0] pick_bank;
  line_event_t pick_event;
  logic take_bank;
  logic take_drain;
  logic [BANK_W-1:0] round_robin_q;

  // Grant, read and two cycles of RAM latency
  logic [STAGES-1:0] stage_valid_q;
  line_event_t [STAGES-1:0] stage_event_q;
  logic [STAGES-1:0][BANK_W-1:0] stage_bank_q;

  logic out_in_ready;
  line_t out_line;
  logic [OUT_COUNT_W-1:0] out_count;

  // Count reads in flight against the output FIFO
  assign credit = (32'(out_count) + 32'($countones(stage_valid_q))) < OUT_DEPTH;

  // Pick the next bank round-robin
  always_comb begin
    pick_found = 1'b0;
    pick_bank  = '0;
    for (int unsigned offset = 0; offset < BANKS; offset++) begin
      automatic logic [BANK_W-1:0] bank = round_robin_q + BANK_W'(offset);
      if (!pick_found && event_valid_i[bank]) begin
        pick_found = 1'b1;
        pick_bank  = bank;
      end
    end
  end

  // Select the picked event with a one-hot decode of its bank
  // A binary select of the wide event would load each bit of the pick with
  // hundreds of multiplexers behind the round-robin search.
  always_comb begin
    pick_event = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (pick_bank == BANK_W'(bank)) pick_event = pick_event | event_i[bank];
    end
  end

  // Serve partial lines only when no full line waits
  // Every partial line then follows the full lines of its partition.
  assign take_bank  = credit && pick_found;
  assign take_drain = credit && !pick_found && drain_valid_i;

  always_comb begin
    event_ready_o = '0;
    event_ready_o[pick_bank] = take_bank;
  end

  assign drain_ready_o = take_drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_robin_q <= '0;
      stage_valid_q <= '0;
    end else if (flush_i) begin
      round_robin_q <= '0;
      stage_valid_q <= '0;
    end else begin
      if (take_bank) round_robin_q <= pick_bank + 1'b1;
      stage_valid_q <= {stage_valid_q[STAGES-2:0], take_bank || take_drain};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_event_q[0] <= take_bank ? pick_event : drain_i;
    stage_bank_q[0]  <= take_bank ? pick_bank : part_bank(drain_i.part);
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      stage_event_q[stage] <= stage_event_q[stage-1];
      stage_bank_q[stage]  <= stage_bank_q[stage-1];
    end
  end

  // Hold off the bank's fill write a cycle ahead of the read
  always_comb begin
    grant_o = '0;
    read_o = '0;
    grant_o[stage_bank_q[0]] = stage_valid_q[0];
    read_o[stage_bank_q[1]] = stage_valid_q[1];
  end

  assign read_row_o   = stage_event_q[1].row[ROW_W-1:0];
  assign read_head_o  = stage_event_q[1].head;
  assign read_index_o = stage_event_q[1].part[BANK_W+:ROW_W];

  // Join the event with its data
  always_comb begin
    out_line.part = stage_event_q[STAGES-1].part;
    out_line.first_slot = stage_event_q[STAGES-1].first_slot;
    out_line.last_slot = stage_event_q[STAGES-1].last_slot;
    out_line.head = stage_event_q[STAGES-1].head;
    out_line.data = rdata_i[stage_bank_q[STAGES-1]];
  end

  lhj_fifo #(
      .data_t(line_t),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (stage_valid_q[STAGES-1]),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_line),
      .out_valid_o(line_valid_o),
      .out_ready_i(line_ready_i),
      .out_data_o (line_o),
      .count_o    (out_count)
  );

  assign busy_o = (stage_valid_q != '0) || line_valid_o;

  // Count grants that pass over a waiting bank
  // A fair round-robin serves a waiting queue before it grants every other bank
  // once, so a waiting bank is passed over at most BANKS - 1 times.
`ifndef SYNTHESIS
  logic [BANKS-1:0][BANK_W:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (flush_i || !event_valid_i[bank] || (take_bank && pick_bank == BANK_W'(bank))) begin
          passed_q[bank] <= '0;
        end else if (take_bank) begin
          passed_q[bank] <= passed_q[bank] + 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_fair
    `LHJ_ASSERT(RoundRobinFair_A, passed_q[bank] < (BANK_W + 1)'(BANKS))
  end
`endif

  `LHJ_ASSERT(OutFits_A, stage_valid_q[STAGES-1] |-> out_in_ready)
  `LHJ_ASSERT(LineSlotOrder_A, line_valid_o |-> line_o.first_slot <= line_o.last_slot)
  `LHJ_ASSERT(HeadOnlyFromDrain_A, take_bank |-> !event_i[pick_bank].head)
  `LHJ_ASSERT(EventInItsBank_A, take_bank |-> part_bank(event_i[pick_bank].part) == pick_bank)
  `LHJ_ASSERT(
      HeadIsWholeTail_A,
      line_valid_o && line_o.head |-> line_o.first_slot != '0 && line_o.last_slot == SLOT_W'(SLOTS - 1))
  // Check handshakes, which a flush may cut short
  `LHJ_ASSERT(LineHandshake_A,
              line_valid_o && !line_ready_i && !flush_i |=> line_valid_o && $stable(line_o))
  `LHJ_ASSERT(DrainHandshake_A,
              drain_valid_i && !drain_ready_o && !flush_i |=> drain_valid_i && $stable(drain_i))

endmodule
