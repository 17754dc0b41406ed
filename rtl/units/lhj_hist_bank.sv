// Counter bank

`include "lhj_assert.svh"

module lhj_hist_bank
  import lhj_pkg::*;
#(
    parameter int unsigned ROWS = 512,
    parameter int unsigned AMOUNT_W = 4,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Read-modify-write, base value two cycles after the request
    input  logic                         rmw_valid_i,
    input  logic          [   ROW_W-1:0] rmw_row_i,
    input  logic          [AMOUNT_W-1:0] rmw_amount_i,
    input  logic                         rmw_write_i,
    input  logic                         rmw_bound_i,
    output logic                         rmw_valid_o,
    output cursor_entry_t                rmw_base_o,
    output logic          [AMOUNT_W-1:0] rmw_take_o,
    output logic                         busy_o,

    // Plain access
    input  logic                      read_i,
    input  logic          [ROW_W-1:0] raddr_i,
    output cursor_entry_t             rdata_o,
    input  logic                      write_i,
    input  logic          [ROW_W-1:0] waddr_i,
    input  cursor_entry_t             wdata_i
);

  localparam int unsigned ENTRY_W = $bits(cursor_entry_t);

  // Request stages
  logic                             s1_valid_q;
  logic          [       ROW_W-1:0] s1_row_q;
  logic          [    AMOUNT_W-1:0] s1_amount_q;
  logic                             s1_write_q;
  logic                             s1_bound_q;
  logic                             s2_valid_q;
  logic          [       ROW_W-1:0] s2_row_q;
  logic          [    AMOUNT_W-1:0] s2_amount_q;
  logic                             s2_write_q;
  logic                             s2_bound_q;
  logic                             s2_near_q;
  logic                             s2_far_q;

  // Writes of the last two cycles
  logic                             near_valid_q;
  logic          [       ROW_W-1:0] near_row_q;
  cursor_entry_t                    near_value_q;
  cursor_entry_t                    far_value_q;

  cursor_entry_t                    ram_rdata;
  cursor_entry_t                    base;
  logic                             short_room;
  logic          [    AMOUNT_W-1:0] take;
  logic          [      AMOUNT_W:0] low_sum;
  logic          [LEN_W-AMOUNT_W:0] upper_step;
  logic          [         LEN_W:0] room_left;
  cursor_entry_t                    next;
  logic                             rmw_write;
  logic                             ram_read;
  logic                             ram_write;
  logic          [       ROW_W-1:0] ram_waddr;
  cursor_entry_t                    ram_wdata;

  // Advance the request stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      near_valid_q <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      near_valid_q <= 1'b0;
    end else begin
      s1_valid_q   <= rmw_valid_i;
      s2_valid_q   <= s1_valid_q;
      near_valid_q <= rmw_write;
    end
  end

  // The RAM misses the writes of the two cycles after its read, so compare the
  // row one stage early against both and forward the newer value.
  always_ff @(posedge clk_i) begin
    s1_row_q <= rmw_row_i;
    s1_amount_q <= rmw_amount_i;
    s1_write_q <= rmw_write_i;
    s1_bound_q <= rmw_bound_i;
    s2_row_q <= s1_row_q;
    s2_amount_q <= s1_amount_q;
    s2_write_q <= s1_write_q;
    s2_bound_q <= s1_bound_q;
    s2_near_q <= rmw_write && (s1_row_q == s2_row_q);
    s2_far_q <= near_valid_q && (s1_row_q == near_row_q);
    near_row_q <= s2_row_q;
    near_value_q <= next;
    far_value_q <= near_value_q;
  end

  // Take the newest value of the row
  always_comb begin
    if (s2_near_q) begin
      base = near_value_q;
    end else if (s2_far_q) begin
      base = far_value_q;
    end else begin
      base = ram_rdata;
    end
  end

  // Clip a bounded amount to the room
  // The room is short only when its upper bits are zero and its low bits lie below the narrow
  // amount, so the compare and the clip reach only the low bits of the cursor add.
  assign short_room = s2_bound_q && (base.room[LEN_W-1:AMOUNT_W] == '0)
      && (base.room[AMOUNT_W-1:0] < s2_amount_q);
  assign take = short_room ? base.room[AMOUNT_W-1:0] : s2_amount_q;

  // Advance the cursor by the take
  // The upper bits are incremented beside the narrow add and selected by its carry, so that the
  // clip does not sit in front of a carry chain, which synthesis would otherwise build.
  assign low_sum = {1'b0, base.cursor[AMOUNT_W-1:0]} + {1'b0, take};
  assign upper_step = {1'b0, base.cursor[LEN_W-1:AMOUNT_W]} + 1'b1;
  assign next.cursor = {
    low_sum[AMOUNT_W] ? upper_step[LEN_W-AMOUNT_W-1:0] : base.cursor[LEN_W-1:AMOUNT_W],
    low_sum[AMOUNT_W-1:0]
  };

  // Spend the room, all of it when short
  assign room_left = {1'b0, base.room} - (LEN_W + 1)'(s2_bound_q ? s2_amount_q : '0);
  assign next.room = short_room ? '0 : room_left[LEN_W-1:0];

  assign rmw_write = s2_valid_q && s2_write_q;
  assign rmw_valid_o = s2_valid_q;
  assign rmw_base_o = base;
  assign rmw_take_o = take;
  assign busy_o = s1_valid_q || s2_valid_q;
  assign rdata_o = ram_rdata;

  // Share the RAM ports
  assign ram_read = rmw_valid_i || read_i;
  assign ram_write = rmw_write || write_i;
  assign ram_waddr = rmw_write ? s2_row_q : waddr_i;
  assign ram_wdata = rmw_write ? next : wdata_i;

  lhj_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (ram_read),
      .raddr_i(rmw_valid_i ? rmw_row_i : raddr_i),
      .rdata_o(ram_rdata),
      .write_i(ram_write),
      .waddr_i(ram_waddr),
      .wmask_i(1'b1),
      .wdata_i(ram_wdata)
  );

  `LHJ_ASSERT(OneReader_A, !(rmw_valid_i && read_i))
  `LHJ_ASSERT(OneWriter_A, !(rmw_write && write_i))
  `LHJ_ASSERT(CountNoWrap_A, rmw_write && low_sum[AMOUNT_W] |-> !upper_step[LEN_W-AMOUNT_W])
  `LHJ_ASSERT(TakeWithinAmount_A, s2_valid_q |-> take <= s2_amount_q)
  `LHJ_ASSERT(RoomNoWrap_A, rmw_write && !short_room |-> !room_left[LEN_W])
  `LHJ_ASSERT(
      CursorWithinLimit_A,
      rmw_write && s2_bound_q |-> (LEN_W + 1)'(next.cursor) + (LEN_W + 1)'(next.room) == (LEN_W + 1)'(base.cursor) + (LEN_W + 1)'(base.room))
  `LHJ_ASSERT_KNOWN(RmwKnown_A, rmw_valid_i, {rmw_row_i, rmw_amount_i, rmw_write_i, rmw_bound_i})
  `LHJ_ASSERT_KNOWN(BaseKnown_A, rmw_write, base)

endmodule
