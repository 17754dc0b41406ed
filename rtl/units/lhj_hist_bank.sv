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

    // Read-modify-write, base and updated cursor three cycles after the request
    input  logic                         rmw_valid_i,
    input  logic          [   ROW_W-1:0] rmw_row_i,
    input  logic          [AMOUNT_W-1:0] rmw_amount_i,
    input  logic                         rmw_write_i,
    input  logic                         rmw_bound_i,
    output logic                         rmw_valid_o,
    output cursor_entry_t                rmw_base_o,
    output logic          [   LEN_W-1:0] rmw_next_o,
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
  localparam int unsigned TOTAL_W = AMOUNT_W + 1;

  // Request stages
  logic                         s1_valid_q;
  logic          [   ROW_W-1:0] s1_row_q;
  logic          [AMOUNT_W-1:0] s1_amount_q;
  logic                         s1_write_q;
  logic                         s1_bound_q;
  logic                         s2_valid_q;
  logic          [   ROW_W-1:0] s2_row_q;
  logic          [AMOUNT_W-1:0] s2_amount_q;
  logic                         s2_write_q;
  logic                         s2_bound_q;
  logic                         s3_valid_q;
  logic          [   ROW_W-1:0] s3_row_q;
  logic          [AMOUNT_W-1:0] s3_amount_q;
  logic                         s3_write_q;
  logic                         s3_bound_q;
  logic                         s3_near_q;
  logic                         s3_far_q;
  logic                         s3_farther_q;
  cursor_entry_t                s3_entry_q;

  // Writes of the last three cycles
  logic                         near_valid_q;
  logic          [   ROW_W-1:0] near_row_q;
  logic          [   LEN_W-1:0] near_cursor_q;
  logic                         far_valid_q;
  logic          [   ROW_W-1:0] far_row_q;
  logic          [   LEN_W-1:0] far_cursor_q;
  logic          [   LEN_W-1:0] farther_cursor_q;

  // Next cursors prepared a cycle ahead
  typedef struct packed {
    logic             clip;
    logic [LEN_W-1:0] sum;
  } step_t;

  step_t                       own_far_q;
  step_t                       own_farther_q;
  step_t                       own_ram_q;
  step_t                       after_near_q;
  step_t                       after_far_q;
  step_t                       after_farther_q;
  step_t                       after_ram_q;
  logic                        ahead_near_q;
  logic                        ahead_far_q;
  logic                        ahead_farther_q;
  logic                        ahead_bound_q;

  cursor_entry_t               ram_rdata;
  cursor_entry_t               base;
  logic          [TOTAL_W-1:0] own_amount;
  logic          [TOTAL_W-1:0] pair_amount;
  step_t                       after_pick;
  step_t                       pick;
  logic          [  LEN_W-1:0] next_cursor;
  cursor_entry_t               next;
  logic                        rmw_write;
  logic                        ram_read;
  logic                        ram_write;
  logic          [  ROW_W-1:0] ram_waddr;
  cursor_entry_t               ram_wdata;

  // Advance a cursor, clipped to the limit when bound
  // The clip is applied a cycle later, so that its select, which drives the whole cursor, does
  // not follow the compare. A cursor already past its limit, which the prefix never writes,
  // advances by the whole amount.
  function automatic step_t step(logic [LEN_W-1:0] cursor, logic [TOTAL_W-1:0] amount,
                                 logic [LEN_W-1:0] limit, logic bound);
    step_t result;
    result.clip = bound && (limit - cursor < LEN_W'(amount));
    result.sum  = cursor + LEN_W'(amount);
    return result;
  endfunction

  // Advance the request stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      near_valid_q <= 1'b0;
      far_valid_q  <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      near_valid_q <= 1'b0;
      far_valid_q  <= 1'b0;
    end else begin
      s1_valid_q   <= rmw_valid_i;
      s2_valid_q   <= s1_valid_q;
      s3_valid_q   <= s2_valid_q;
      near_valid_q <= rmw_write;
      far_valid_q  <= near_valid_q;
    end
  end

  // The RAM misses the writes of the three cycles after its read, so compare the
  // row one stage early against all three and forward the newest value.
  always_ff @(posedge clk_i) begin
    s1_row_q <= rmw_row_i;
    s1_amount_q <= rmw_amount_i;
    s1_write_q <= rmw_write_i;
    s1_bound_q <= rmw_bound_i;
    s2_row_q <= s1_row_q;
    s2_amount_q <= s1_amount_q;
    s2_write_q <= s1_write_q;
    s2_bound_q <= s1_bound_q;
    s3_row_q <= s2_row_q;
    s3_amount_q <= s2_amount_q;
    s3_write_q <= s2_write_q;
    s3_bound_q <= s2_bound_q;
    s3_near_q <= rmw_write && (s2_row_q == s3_row_q);
    s3_far_q <= near_valid_q && (s2_row_q == near_row_q);
    s3_farther_q <= far_valid_q && (s2_row_q == far_row_q);
    s3_entry_q <= ram_rdata;
    near_row_q <= s3_row_q;
    far_row_q <= near_row_q;
    near_cursor_q <= next_cursor;
    far_cursor_q <= near_cursor_q;
    farther_cursor_q <= far_cursor_q;
  end

  // Prepare the next cursor from each source
  // Every update starts at registers, so that no forwarding select sits in front of an add. A
  // request right behind a write to its row advances that write's base, from whichever source,
  // by the sum of both amounts, because two updates in a row are one update by their sum.
  assign own_amount  = TOTAL_W'(s2_amount_q);
  assign pair_amount = TOTAL_W'(s3_amount_q) + TOTAL_W'(s2_amount_q);

  always_ff @(posedge clk_i) begin
    own_far_q <= step(near_cursor_q, own_amount, ram_rdata.limit, s2_bound_q);
    own_farther_q <= step(far_cursor_q, own_amount, ram_rdata.limit, s2_bound_q);
    own_ram_q <= step(ram_rdata.cursor, own_amount, ram_rdata.limit, s2_bound_q);
    after_near_q <= step(near_cursor_q, pair_amount, ram_rdata.limit, s2_bound_q);
    after_far_q <= step(far_cursor_q, pair_amount, ram_rdata.limit, s2_bound_q);
    after_farther_q <= step(farther_cursor_q, pair_amount, ram_rdata.limit, s2_bound_q);
    after_ram_q <= step(s3_entry_q.cursor, pair_amount, ram_rdata.limit, s2_bound_q);
    ahead_near_q <= s3_near_q;
    ahead_far_q <= s3_far_q;
    ahead_farther_q <= s3_farther_q;
    ahead_bound_q <= s3_bound_q;
  end

  // Take the newest cursor of the row
  // No update changes a limit, so the limit always comes from the RAM.
  always_comb begin
    base.limit = s3_entry_q.limit;
    if (s3_near_q) begin
      base.cursor = near_cursor_q;
    end else if (s3_far_q) begin
      base.cursor = far_cursor_q;
    end else if (s3_farther_q) begin
      base.cursor = farther_cursor_q;
    end else begin
      base.cursor = s3_entry_q.cursor;
    end
  end

  // Select the next cursor
  always_comb begin
    if (ahead_near_q) begin
      after_pick = after_near_q;
    end else if (ahead_far_q) begin
      after_pick = after_far_q;
    end else if (ahead_farther_q) begin
      after_pick = after_farther_q;
    end else begin
      after_pick = after_ram_q;
    end

    if (s3_near_q) begin
      pick = after_pick;
    end else if (s3_far_q) begin
      pick = own_far_q;
    end else if (s3_farther_q) begin
      pick = own_farther_q;
    end else begin
      pick = own_ram_q;
    end

    next_cursor = pick.clip ? s3_entry_q.limit : pick.sum;
  end

  assign next.limit = s3_entry_q.limit;
  assign next.cursor = next_cursor;

  assign rmw_write = s3_valid_q && s3_write_q;
  assign rmw_valid_o = s3_valid_q;
  assign rmw_base_o = base;
  assign rmw_next_o = next_cursor;
  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q;
  assign rdata_o = ram_rdata;

  // Share the RAM ports
  assign ram_read = rmw_valid_i || read_i;
  assign ram_write = rmw_write || write_i;
  assign ram_waddr = rmw_write ? s3_row_q : waddr_i;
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

  // Expected update, from the forwarded base
  logic [LEN_W:0] wide_sum;
  logic [LEN_W:0] expected;

  assign wide_sum = (LEN_W + 1)'(base.cursor) + (LEN_W + 1)'(s3_amount_q);
  assign expected = (s3_bound_q && wide_sum > (LEN_W + 1)'(base.limit)) ? (LEN_W + 1)'(base.limit)
      : wide_sum;

  `LHJ_ASSERT(OneReader_A, !(rmw_valid_i && read_i))
  `LHJ_ASSERT(OneWriter_A, !(rmw_write && write_i))
  `LHJ_ASSERT(CountNoWrap_A, rmw_write && !s3_bound_q |-> !wide_sum[LEN_W])
  `LHJ_ASSERT(NearSameBound_A, s3_valid_q && s3_near_q |-> s3_bound_q == ahead_bound_q)
  `LHJ_ASSERT(
      NextFromBase_A,
      rmw_write && (!s3_bound_q || base.cursor <= base.limit) |-> (LEN_W + 1)'(next.cursor) == expected)
  `LHJ_ASSERT_KNOWN(RmwKnown_A, rmw_valid_i, {rmw_row_i, rmw_amount_i, rmw_write_i, rmw_bound_i})
  `LHJ_ASSERT_KNOWN(BaseKnown_A, rmw_write, base)

endmodule
