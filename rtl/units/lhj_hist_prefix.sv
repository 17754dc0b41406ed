// Prefix walk and first slots

`include "lhj_assert.svh"

module lhj_hist_prefix
  import lhj_pkg::*;
#(
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT,
    // A read holds its credit for four cycles, so five keep one partition per cycle.
    parameter int unsigned SLOT_DEPTH = 5
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input logic                     start_i,
    input logic        [PART_W-1:0] last_part_i,
    input tuple_size_e              tuple_size_i,

    // Counter reads and cursor writes
    output logic                                  read_o,
    output logic          [PART_W-1:0]            read_part_o,
    input  logic          [ BANKS-1:0][LEN_W-1:0] count_i,
    output logic                                  write_o,
    output logic          [PART_W-1:0]            write_part_o,
    output cursor_entry_t                         write_entry_o,

    // First slots to fill
    output logic       slot_init_valid_o,
    input  logic       slot_init_ready_i,
    output slot_init_t slot_init_o,

    output logic done_o,
    output logic idle_o
);

  localparam int unsigned OUTSTANDING_W = $clog2(SLOT_DEPTH + 1);

  logic                           walk_q;
  logic                           issuing_q;
  logic                           restart_q;
  logic       [              1:0] lanes_log2_q;
  logic                           hold_heads_q;
  logic       [       PART_W-1:0] next_part_q;
  logic       [OUTSTANDING_W-1:0] outstanding_q;
  logic                           s1_valid_q;
  logic       [       PART_W-1:0] s1_part_q;
  logic                           s2_valid_q;
  logic       [       PART_W-1:0] s2_part_q;
  logic                           s3_valid_q;
  logic       [       PART_W-1:0] s3_part_q;
  logic       [        LEN_W-1:0] count_q;
  logic       [        LEN_W-1:0] start_q;
  logic                           done_q;

  logic                           issue;
  logic                           pop;
  logic       [          LEN_W:0] next_start;
  logic       [       SLOT_W-1:0] slot;
  logic       [         SLOT_W:0] head_slots;
  logic       [         SLOT_W:0] head_tuples;
  logic                           head_held;
  logic       [       SLOT_W-1:0] line_mask;
  logic       [        LEN_W-1:0] head_end;
  logic       [        LEN_W-1:0] cursor_start;
  logic       [OUTSTANDING_W-1:0] queue_count;
  slot_init_t                     slot_init;
  logic                           slot_room;

  // Issue a read only while the slot queue has room for its result, because fill can stall
  assign issue = issuing_q && (outstanding_q != OUTSTANDING_W'(SLOT_DEPTH));
  assign pop   = slot_init_valid_o && slot_init_ready_i;

  // Walk the partitions in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      issuing_q <= 1'b0;
      restart_q <= 1'b0;
      next_part_q <= '0;
      outstanding_q <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      walk_q <= 1'b0;
      issuing_q <= 1'b0;
      restart_q <= 1'b0;
      next_part_q <= '0;
      outstanding_q <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      restart_q <= start_i;
      outstanding_q <= outstanding_q + OUTSTANDING_W'(issue) - OUTSTANDING_W'(pop);
      done_q <= walk_q && !issuing_q && pop && (outstanding_q == OUTSTANDING_W'(1));
      if (start_i) begin
        walk_q <= 1'b1;
        issuing_q <= 1'b1;
        next_part_q <= '0;
      end else begin
        if (issue) begin
          next_part_q <= next_part_q + 1'b1;
          if (next_part_q == last_part_i) issuing_q <= 1'b0;
        end
        if (done_q) walk_q <= 1'b0;
      end
    end
  end

  // Copy the job fields of the walk at its start
  // Heads are held only below the largest partition bits, where every partition owns two or more
  // buffers. The top bit of the last partition is clear exactly then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_log2_q <= '0;
      hold_heads_q <= 1'b0;
    end else if (start_i) begin
      lanes_log2_q <= tuple_log2_lanes(tuple_size_i);
      hold_heads_q <= !last_part_i[PARTITION_BITS_MAX-1];
    end
  end

  // Follow the reads through the RAM and take the count from its bank
  // The count is registered, and zero without a read, so that the add below starts at registers
  // with no select or enable in front of it.
  always_ff @(posedge clk_i) begin
    s1_part_q <= next_part_q;
    s2_part_q <= s1_part_q;
    s3_part_q <= s2_part_q;
    count_q   <= (s2_valid_q && !clear_i) ? count_i[part_bank(s2_part_q)] : '0;
  end

  // Accumulate the start offset
  assign next_start = {1'b0, start_q} + {1'b0, count_q};

  always_ff @(posedge clk_i) begin
    if (restart_q) begin
      start_q <= '0;
    end else begin
      start_q <= next_start[LEN_W-1:0];
    end
  end

  // Convert the start to a slot
  assign slot = SLOT_W'(start_q[SLOT_W-1:0] << lanes_log2_q);

  // Decide whether fill will hold the head line
  assign head_slots = (SLOT_W + 1)'(SLOTS) - (SLOT_W + 1)'(slot);
  assign head_tuples = head_slots >> lanes_log2_q;
  assign head_held = hold_heads_q && (slot != '0) && (count_q >= LEN_W'(head_tuples));

  // Start the cursor of a held partition at its first full line
  // The start is rounded up by setting its bits within the line and adding one, so the carry
  // chain starts at the start register and not behind the head size.
  assign line_mask = SLOT_W'((SLOTS >> lanes_log2_q) - 1);
  assign head_end = (start_q | LEN_W'(line_mask)) + 1'b1;
  assign cursor_start = head_held ? head_end : start_q;

  assign slot_init.part = s3_part_q;
  assign slot_init.slot = slot;
  assign slot_init.hold = head_held;

  // Queue first slots for fill
  lhj_fifo #(
      .data_t(slot_init_t),
      .DEPTH (SLOT_DEPTH)
  ) u_slots (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (s3_valid_q),
      .in_ready_o (slot_room),
      .in_data_i  (slot_init),
      .out_valid_o(slot_init_valid_o),
      .out_ready_i(slot_init_ready_i),
      .out_data_o (slot_init_o),
      .count_o    (queue_count)
  );

  assign read_o = issue;
  assign read_part_o = next_part_q;
  assign write_o = s3_valid_q;
  assign write_part_o = s3_part_q;
  assign write_entry_o.limit = next_start[LEN_W-1:0];
  assign write_entry_o.cursor = cursor_start;
  assign done_o = done_q;
  assign idle_o = !walk_q && (outstanding_q == '0) && !done_q;

  `LHJ_ASSERT_HANDSHAKE(SlotStable_A, slot_init_valid_o, slot_init_ready_i, slot_init_o, clk_i,
                        (rst_ni && !clear_i))
  `LHJ_ASSERT(SlotRoom_A, s3_valid_q |-> slot_room)
  `LHJ_ASSERT(OutstandingInRange_A, outstanding_q <= OUTSTANDING_W'(SLOT_DEPTH))
  `LHJ_ASSERT(
      OutstandingMatches_A,
      32'(outstanding_q) == 32'(queue_count) + 32'(s1_valid_q) + 32'(s2_valid_q) + 32'(s3_valid_q))
  `LHJ_ASSERT(SlotsInOrder_A, pop |=> (!slot_init_valid_o || clear_i || slot_init_o.part == $past
                              (slot_init_o.part) + 1'b1))
  `LHJ_ASSERT(StartNoWrap_A, s3_valid_q |-> !next_start[LEN_W])
  `LHJ_ASSERT(NoCountWithoutRead_A, !s3_valid_q |-> count_q == '0)
  `LHJ_ASSERT(FieldsStable_A, walk_q |-> lanes_log2_q == tuple_log2_lanes(tuple_size_i))
  `LHJ_ASSERT(NoStartWhileBusy_A, start_i |-> !walk_q && outstanding_q == '0)
  `LHJ_ASSERT(DonePulse_A, done_q |=> !done_q)
  `LHJ_ASSERT_KNOWN(CountKnown_A, s3_valid_q, count_q)
  `LHJ_ASSERT(HeadEndMatches_A,
              s3_valid_q && head_held |-> head_end == start_q + LEN_W'(head_tuples))
  `LHJ_ASSERT(HeldCursorInPartition_A,
              s3_valid_q && head_held |-> cursor_start <= next_start[LEN_W-1:0])
  `LHJ_ASSERT(HeadWholeTuples_A,
              s3_valid_q && head_held |-> (head_tuples << lanes_log2_q) == head_slots)

endmodule
