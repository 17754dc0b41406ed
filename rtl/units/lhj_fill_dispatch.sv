// Fill lane merge and dispatch

`include "lhj_assert.svh"

module lhj_fill_dispatch
  import lhj_pkg::*;
  import lhj_fill_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 16,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic drop_i,
    input logic accept_all_i,

    // Beats with partitions
    input  logic       part_valid_i,
    output logic       part_ready_o,
    input  part_beat_t part_i,

    // Bank queues
    input  logic        [BANKS-1:0][QUEUE_COUNT_W-1:0] queue_count_i,
    output logic        [BANKS-1:0][        LANES-1:0] push_valid_o,
    output fill_entry_t [LANES-1:0]                    push_entry_o,

    output logic last_push_o,
    output logic busy_o
);

  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned SUM_W = QUEUE_COUNT_W + 3;

  typedef logic [BANKS-1:0][LANE_COUNT_W-1:0] bank_lanes_t;
  typedef logic [LANES-1:0][BANK_W-1:0] lane_banks_t;

  logic accept;
  logic ready_q;
  lane_banks_t in_bank;
  bank_lanes_t beat_lanes;
  bank_lanes_t accept_lanes;
  logic [BANKS-1:0][SUM_W-1:0] spare;
  logic [BANKS-1:0] room_idle;
  logic [BANKS-1:0] room_beat;

  // Input stage
  logic s1_valid_q;
  logic [LANES-1:0] s1_lane_valid_q;
  logic [LANES-1:0][PART_W-1:0] s1_part_q;
  lane_banks_t s1_bank_q;
  logic [LANES-1:0][LANE_W-1:0] s1_data_q;
  logic s1_last_q;
  bank_lanes_t s1_lanes_q;

  // Compare stage
  logic s2_valid_q;
  logic [LANES-1:0] s2_lane_valid_q;
  logic [LANES-1:0][PART_W-1:0] s2_part_q;
  lane_banks_t s2_bank_q;
  logic [LANES-1:0][LANE_W-1:0] s2_data_q;
  logic [LANES-1:0][LANES-1:0] s2_same_q;
  logic s2_last_q;
  bank_lanes_t s2_entries_q;
  logic [LANES-1:0][LANES-1:0] same;
  logic [LANES-1:0] leader;
  bank_lanes_t entries;
  logic [LANES-1:0] s2_leader_q;

  // Merge stage
  fill_entry_t [LANES-1:0] merged;
  logic [BANKS-1:0][LANES-1:0] s3_valid_d;
  logic s3_live_q;
  logic s3_last_q;
  logic [BANKS-1:0][LANES-1:0] s3_valid_q;
  fill_entry_t [LANES-1:0] s3_entry_q;

  assign part_ready_o = ready_q || accept_all_i;
  assign accept = part_valid_i && part_ready_o && !drop_i;

  // Count the lanes of a beat per bank
  function automatic bank_lanes_t lanes_per_bank(logic [LANES-1:0] valid, lane_banks_t bank);
    bank_lanes_t lanes;
    lanes = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (valid[lane]) lanes[bank[lane]] = lanes[bank[lane]] + 1'b1;
    end
    return lanes;
  endfunction

  // Fold each lane's partition into its bank once, on entry
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      in_bank[lane] = part_bank(part_i.part[lane]);
    end
  end

  assign beat_lanes   = lanes_per_bank(part_i.lane_valid, in_bank);
  assign accept_lanes = accept ? beat_lanes : '0;

  // Find the lanes that each bank queue can still take
  // The beat arrives late from the hash unit, so the entries in flight are summed from
  // registers alone and the beat's lane count meets only the final compare.
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      automatic
      logic [SUM_W-1:0]
      reserved = SUM_W'(queue_count_i[bank]) + SUM_W'($countones(
          s3_valid_q[bank]
      )) + SUM_W'(s2_entries_q[bank]) + SUM_W'(s1_lanes_q[bank]);
      room_idle[bank] = (reserved + SUM_W'(LANES) <= SUM_W'(QUEUE_DEPTH));
      spare[bank] = SUM_W'(QUEUE_DEPTH) - SUM_W'(LANES) - reserved;
      room_beat[bank] = room_idle[bank] && (SUM_W'(beat_lanes[bank]) <= spare[bank]);
    end
  end

  // Reserve room for every entry in flight and one more beat
  // Ready is registered, so it must cover the three stages and the beat accepted now.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (flush_i) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= accept ? &room_beat : &room_idle;
    end
  end

  // Compare partitions of lane pairs
  always_comb begin
    same = '0;
    for (int unsigned first = 0; first < LANES; first++) begin
      for (int unsigned second = first + 1; second < LANES; second++) begin
        same[first][second] = (s1_part_q[first] == s1_part_q[second]);
      end
    end
  end

  // Mark the first lane of each partition and count entries per bank
  always_comb begin
    leader  = '0;
    entries = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      leader[lane] = s1_lane_valid_q[lane];
      for (int unsigned earlier = 0; earlier < lane; earlier++) begin
        if (s1_lane_valid_q[earlier] && same[earlier][lane]) leader[lane] = 1'b0;
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (leader[lane]) begin
        entries[s1_bank_q[lane]] = entries[s1_bank_q[lane]] + 1'b1;
      end
    end
  end

  // Merge each partition's lanes behind its first lane
  always_comb begin
    merged = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      automatic logic [WORD_INDEX_W:0] words = '0;
      merged[lane].part = s2_part_q[lane];
      for (int unsigned member = lane; member < LANES; member++) begin
        if (member == lane || (s2_lane_valid_q[member] && s2_same_q[lane][member])) begin
          merged[lane].data[words[WORD_INDEX_W-1:0]] = s2_data_q[member];
          words = words + 1'b1;
        end
      end
      merged[lane].last_word = WORD_INDEX_W'(words - 1'b1);
    end
  end

  // Route leaders to their bank queues
  always_comb begin
    s3_valid_d = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        s3_valid_d[bank][lane] = s2_valid_q && s2_leader_q[lane]
            && (s2_bank_q[lane] == BANK_W'(bank));
      end
    end
  end

  // Advance the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_lanes_q <= '0;
      s2_valid_q <= 1'b0;
      s2_entries_q <= '0;
      s3_live_q <= 1'b0;
      s3_valid_q <= '0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s1_lanes_q <= '0;
      s2_valid_q <= 1'b0;
      s2_entries_q <= '0;
      s3_live_q <= 1'b0;
      s3_valid_q <= '0;
    end else begin
      s1_valid_q <= accept;
      s1_lanes_q <= accept_lanes;
      s2_valid_q <= s1_valid_q;
      s2_entries_q <= s1_valid_q ? entries : '0;
      s3_live_q <= s2_valid_q;
      s3_valid_q <= s3_valid_d;
    end
  end

  // Carry the payload
  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_lane_valid_q <= part_i.lane_valid;
      s1_part_q <= part_i.part;
      s1_bank_q <= in_bank;
      s1_data_q <= part_i.data;
      s1_last_q <= part_i.last;
    end
    if (s1_valid_q) begin
      s2_lane_valid_q <= s1_lane_valid_q;
      s2_part_q <= s1_part_q;
      s2_bank_q <= s1_bank_q;
      s2_data_q <= s1_data_q;
      s2_same_q <= same;
      s2_leader_q <= leader;
      s2_last_q <= s1_last_q;
    end
    if (s2_valid_q) begin
      s3_entry_q <= merged;
      s3_last_q  <= s2_last_q;
    end
  end

  assign push_valid_o = s3_valid_q;
  assign push_entry_o = s3_entry_q;
  assign last_push_o = s3_live_q && s3_last_q;
  assign busy_o = s1_valid_q || s2_valid_q || s3_live_q;

  `LHJ_ASSERT(PartHandshake_A, part_valid_i && !part_ready_o && !drop_i |=> part_valid_i && $stable
                               (part_i))
  `LHJ_ASSERT_KNOWN(PartKnown_A, part_valid_i, part_i.lane_valid)
  `LHJ_ASSERT(LeaderBank_A, s2_valid_q |-> s2_bank_q[0] == part_bank(s2_part_q[0]))

  // Check that no push finds its queue short of room
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_room_check
    `LHJ_ASSERT(PushFits_A, 32'(queue_count_i[bank]) + 32'($countones(s3_valid_q[bank]
                )) <= QUEUE_DEPTH)
  end

endmodule
