// Cursor lookups for line addresses and end offsets

`include "lhj_assert.svh"

module lhj_hist_cursor
  import lhj_pkg::*;
#(
    parameter int unsigned AMOUNT_W  = 4,
    parameter int unsigned RSP_DEPTH = 8
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   clear_i,
    input logic                                   drop_i,
    input logic                                   addr_enable_i,
    input logic                                   meta_enable_i,
    input logic        [ADDR_W-LINE_ADDR_LSB-1:0] out_line_i,
    input tuple_size_e                            tuple_size_i,

    // Line address requests
    input  logic                   addr_req_valid_i,
    output logic                   addr_req_ready_o,
    input  addr_req_t              addr_req_i,
    output logic                   addr_rsp_valid_o,
    input  logic                   addr_rsp_ready_i,
    output logic      [ADDR_W-1:0] addr_rsp_o,
    output logic      [ SLOTS-1:0] addr_rsp_keep_o,

    // End offset requests
    input  logic              meta_req_valid_i,
    output logic              meta_req_ready_o,
    input  logic [PART_W-1:0] meta_req_part_i,
    output logic              meta_rsp_valid_o,
    input  logic              meta_rsp_ready_i,
    output logic [ LEN_W-1:0] meta_rsp_offset_o,

    // Counter banks
    output logic                                    rmw_valid_o,
    output logic          [  PART_W-1:0]            rmw_part_o,
    output logic          [  BANK_W-1:0]            rmw_bank_o,
    output logic          [AMOUNT_W-1:0]            rmw_amount_o,
    output logic                                    rmw_write_o,
    input  cursor_entry_t [   BANKS-1:0]            base_i,
    input  logic          [   BANKS-1:0][LEN_W-1:0] next_i,

    output logic idle_o
);

  localparam int unsigned OUTSTANDING_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned LINE_INDEX_W = ADDR_W - LINE_ADDR_LSB;
  localparam int unsigned LOW_W = LINE_INDEX_W / 2;
  localparam int unsigned HIGH_W = LINE_INDEX_W - LOW_W;

  typedef struct packed {
    logic                    meta;
    logic [LINE_INDEX_W-1:0] value;
    logic [SLOTS-1:0]        keep;
  } response_t;

  logic                              ready_q;
  logic          [OUTSTANDING_W-1:0] outstanding_q;

  // Lookup stages
  logic                              s1_valid_q;
  logic                              s1_meta_q;
  logic                              s1_head_q;
  logic          [       BANK_W-1:0] s1_bank_q;
  logic                              s2_valid_q;
  logic                              s2_meta_q;
  logic                              s2_head_q;
  logic          [       BANK_W-1:0] s2_bank_q;
  logic                              s3_valid_q;
  logic                              s3_meta_q;
  logic                              s3_head_q;
  logic          [       BANK_W-1:0] s3_bank_q;
  logic                              s4_valid_q;
  logic                              s4_meta_q;
  logic                              s4_head_q;
  cursor_entry_t                     s4_base_q;
  logic          [        LEN_W-1:0] s4_next_q;
  logic                              s5_valid_q;
  logic                              s5_meta_q;
  logic          [        LOW_W-1:0] s5_low_q;
  logic                              s5_carry_q;
  logic          [       HIGH_W-1:0] s5_operand_q;
  logic          [        SLOTS-1:0] s5_keep_q;

  logic                              addr_accept;
  logic                              meta_accept;
  logic                              accept;
  logic                              head_accept;
  logic                              pop;
  logic          [              1:0] lanes_log2;
  logic          [        LEN_W-1:0] offset;
  logic          [     AMOUNT_W-1:0] take;
  logic          [       SLOT_W-1:0] first_slot;
  logic          [        SLOTS-1:0] keep;
  logic          [ LINE_INDEX_W-1:0] operand;
  logic          [        LOW_W-1:0] low_addend;
  logic          [          LOW_W:0] low_sum;
  logic          [       HIGH_W-1:0] high_addend;
  logic          [         HIGH_W:0] high_sum;
  response_t                         response;
  response_t                         rsp;
  logic                              response_room;
  logic                              rsp_valid;
  logic          [OUTSTANDING_W-1:0] rsp_count;

  // Accept a request only when its response has a place
  assign addr_req_ready_o = drop_i || (addr_enable_i && ready_q);
  assign meta_req_ready_o = drop_i || (meta_enable_i && ready_q);
  assign addr_accept = addr_req_valid_i && addr_enable_i && ready_q && !clear_i;
  assign meta_accept = meta_req_valid_i && meta_enable_i && ready_q && !clear_i;
  assign accept = addr_accept || meta_accept;

  // Read the cursor and add the line's tuples to it
  // A held head reads the entry of the partition before it instead, whose limit is the start
  // of the head's partition. The bank forwards an update still in its pipeline.
  assign head_accept = addr_accept && addr_req_i.head;
  assign rmw_valid_o = accept;
  assign rmw_part_o = meta_accept ? meta_req_part_i :
      head_accept ? addr_req_i.part - 1'b1 : addr_req_i.part;
  assign rmw_amount_o = (meta_accept || head_accept) ? '0 : AMOUNT_W'(addr_req_i.tuples);
  assign rmw_write_o = !meta_accept && !head_accept;

  // Fold the bank of the partition before without its borrow chain
  // A decrement flips every bit up to the lowest set one, so the bank of p - 1 is the bank of p
  // with the fold of those flipped bits. The full decrement sets the row only, which is not on
  // the path into the bank enables.
  function automatic logic [BANK_W-1:0] bank_before(logic [PART_W-1:0] part);
    logic [PART_W-1:0] flipped;
    for (int unsigned bit_index = 0; bit_index < PART_W; bit_index++) begin
      flipped[bit_index] = (part & ~({PART_W{1'b1}} << bit_index)) == '0;
    end
    return part_bank(part) ^ part_bank(flipped);
  endfunction

  always_comb begin
    if (meta_accept) begin
      rmw_bank_o = part_bank(meta_req_part_i);
    end else if (head_accept) begin
      rmw_bank_o = bank_before(addr_req_i.part);
    end else begin
      rmw_bank_o = part_bank(addr_req_i.part);
    end
  end

  // Slot of a tuple offset within its line
  function automatic logic [SLOT_W-1:0] slot_of(logic [SLOT_W-1:0] tuples, logic [1:0] lanes);
    return SLOT_W'(tuples << lanes);
  endfunction

  // Slots first to first + count - 1 of a line
  function automatic logic [SLOTS-1:0] slot_run(logic [SLOT_W-1:0] first,
                                                logic [SLOT_W+AMOUNT_W-1:0] count);
    logic [2*SLOTS-1:0] ones;
    ones = ~({(2 * SLOTS) {1'b1}} << count);
    return SLOTS'(ones << first);
  endfunction

  function automatic logic slots_contiguous(logic [SLOTS-1:0] slots);
    logic [SLOTS-1:0] lowest;
    lowest = slots & (~slots + 1'b1);
    return ((slots + lowest) & slots) == '0;
  endfunction

  // Track lookups until their responses leave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      outstanding_q <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else if (clear_i) begin
      ready_q <= 1'b0;
      outstanding_q <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      ready_q <= (outstanding_q + OUTSTANDING_W'(accept) - OUTSTANDING_W'(pop))
          < OUTSTANDING_W'(RSP_DEPTH);
      outstanding_q <= outstanding_q + OUTSTANDING_W'(accept) - OUTSTANDING_W'(pop);
      s1_valid_q <= accept;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  // Take the entry and the updated cursor from the bank
  always_ff @(posedge clk_i) begin
    s1_meta_q <= meta_accept;
    s1_head_q <= head_accept;
    s1_bank_q <= rmw_bank_o;
    s2_meta_q <= s1_meta_q;
    s2_head_q <= s1_head_q;
    s2_bank_q <= s1_bank_q;
    s3_meta_q <= s2_meta_q;
    s3_head_q <= s2_head_q;
    s3_bank_q <= s2_bank_q;
    s4_meta_q <= s3_meta_q;
    s4_head_q <= s3_head_q;
    s4_base_q <= base_i[s3_bank_q];
    s4_next_q <= next_i[s3_bank_q];
  end

  // Place a held head at the limit of the partition before
  assign offset = s4_head_q ? s4_base_q.limit : s4_base_q.cursor;

  // Keep the slots of the taken tuples
  // The take is the cursor's advance, which never exceeds the line's tuples, so its low bits
  // suffice.
  assign lanes_log2 = tuple_log2_lanes(tuple_size_i);
  assign take = AMOUNT_W'(s4_next_q - s4_base_q.cursor);
  assign first_slot = slot_of(offset[SLOT_W-1:0], lanes_log2);

  always_comb begin
    if (s4_head_q) begin
      keep = SLOTS'('1) << first_slot;
    end else begin
      keep = slot_run(first_slot, (SLOT_W + AMOUNT_W)'(take) << lanes_log2);
    end
  end

  // Scale the cursor to lines and add the output address in two halves
  always_comb begin
    if (s4_meta_q) begin
      operand = LINE_INDEX_W'(offset);
      low_addend = '0;
    end else begin
      operand = LINE_INDEX_W'(offset >> (2'd3 - lanes_log2));
      low_addend = out_line_i[LOW_W-1:0];
    end
    low_sum = {1'b0, operand[LOW_W-1:0]} + {1'b0, low_addend};
  end

  always_ff @(posedge clk_i) begin
    s5_meta_q <= s4_meta_q;
    s5_low_q <= low_sum[LOW_W-1:0];
    s5_carry_q <= low_sum[LOW_W];
    s5_operand_q <= operand[LINE_INDEX_W-1:LOW_W];
    s5_keep_q <= keep;
  end

  assign high_addend = s5_meta_q ? '0 : out_line_i[LINE_INDEX_W-1:LOW_W];
  assign high_sum = {1'b0, s5_operand_q} + {1'b0, high_addend} + (HIGH_W + 1)'(s5_carry_q);
  assign response.meta = s5_meta_q;
  assign response.value = {high_sum[HIGH_W-1:0], s5_low_q};
  assign response.keep = s5_keep_q;

  // Queue responses in request order
  lhj_fifo #(
      .data_t(response_t),
      .DEPTH (RSP_DEPTH)
  ) u_responses (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (s5_valid_q),
      .in_ready_o (response_room),
      .in_data_i  (response),
      .out_valid_o(rsp_valid),
      .out_ready_i(rsp.meta ? meta_rsp_ready_i : addr_rsp_ready_i),
      .out_data_o (rsp),
      .count_o    (rsp_count)
  );

  assign pop = rsp_valid && (rsp.meta ? meta_rsp_ready_i : addr_rsp_ready_i);
  assign addr_rsp_valid_o = rsp_valid && !rsp.meta;
  assign addr_rsp_o = {rsp.value, LINE_ADDR_LSB'(0)};
  assign addr_rsp_keep_o = rsp.keep;
  assign meta_rsp_valid_o = rsp_valid && rsp.meta;
  assign meta_rsp_offset_o = rsp.value[LEN_W-1:0];
  assign idle_o = (outstanding_q == '0);

  `LHJ_ASSERT_HANDSHAKE(AddrRspStable_A, addr_rsp_valid_o, addr_rsp_ready_i, {
                        addr_rsp_o, addr_rsp_keep_o}, clk_i, (rst_ni && !clear_i))
  `LHJ_ASSERT_HANDSHAKE(MetaRspStable_A, meta_rsp_valid_o, meta_rsp_ready_i, meta_rsp_offset_o,
                        clk_i, (rst_ni && !clear_i))
  `LHJ_ASSERT(OneRequester_A, !(addr_accept && meta_accept))
  `LHJ_ASSERT(ResponseRoom_A, s5_valid_q |-> response_room)
  `LHJ_ASSERT(OutstandingInRange_A, outstanding_q <= OUTSTANDING_W'(RSP_DEPTH))
  `LHJ_ASSERT(
      OutstandingMatches_A,
      32'(outstanding_q) == 32'(rsp_count) + 32'(s1_valid_q) + 32'(s2_valid_q) + 32'(s3_valid_q) + 32'(s4_valid_q) + 32'(s5_valid_q))
  // A line with no kept slot can address the line past a range that ends at 2^48, and flush
  // drops it without using the address.
  `LHJ_ASSERT(AddressNoWrap_A, s5_valid_q && (s5_meta_q || s5_keep_q != '0) |-> !high_sum[HIGH_W])
  `LHJ_ASSERT(HeadHasPrevious_A, head_accept |-> addr_req_i.part != '0)
  `LHJ_ASSERT(BankOfPart_A, accept |-> rmw_bank_o == part_bank(rmw_part_o))
  `LHJ_ASSERT(TuplesFitLine_A, addr_accept |-> 32'(addr_req_i.tuples) <= SLOTS)
  `LHJ_ASSERT_KNOWN(BaseKnown_A, s4_valid_q, s4_base_q)
  `LHJ_ASSERT(CursorWithinLimit_A,
              s4_valid_q && !s4_meta_q && !s4_head_q |-> s4_base_q.cursor <= s4_base_q.limit)
  `LHJ_ASSERT(
      NextWithinLimit_A,
      s4_valid_q && !s4_meta_q && !s4_head_q |-> s4_next_q >= s4_base_q.cursor && s4_next_q <= s4_base_q.limit)
  `LHJ_ASSERT(TakeFitsLine_A, s4_valid_q |-> s4_next_q - s4_base_q.cursor <= LEN_W'(SLOTS))
  `LHJ_ASSERT(KeepFromFirstSlot_A, s4_valid_q && !s4_meta_q && keep != '0 |-> keep[first_slot])
  `LHJ_ASSERT(KeepContiguous_A, addr_rsp_valid_o |-> slots_contiguous(addr_rsp_keep_o))

endmodule
