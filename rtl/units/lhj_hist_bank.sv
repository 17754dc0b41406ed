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
    input  logic                rmw_valid_i,
    input  logic [   ROW_W-1:0] rmw_row_i,
    input  logic [AMOUNT_W-1:0] rmw_amount_i,
    input  logic                rmw_write_i,
    output logic                rmw_valid_o,
    output logic [   LEN_W-1:0] rmw_base_o,
    output logic                busy_o,

    // Plain access
    input  logic             read_i,
    input  logic [ROW_W-1:0] raddr_i,
    output logic [LEN_W-1:0] rdata_o,
    input  logic             write_i,
    input  logic [ROW_W-1:0] waddr_i,
    input  logic [LEN_W-1:0] wdata_i
);

  // Request stages
  logic                s1_valid_q;
  logic [   ROW_W-1:0] s1_row_q;
  logic [AMOUNT_W-1:0] s1_amount_q;
  logic                s1_write_q;
  logic                s2_valid_q;
  logic [   ROW_W-1:0] s2_row_q;
  logic [AMOUNT_W-1:0] s2_amount_q;
  logic                s2_write_q;
  logic                s2_near_q;
  logic                s2_far_q;

  // Writes of the last two cycles
  logic                near_valid_q;
  logic [   ROW_W-1:0] near_row_q;
  logic [   LEN_W-1:0] near_value_q;
  logic [   LEN_W-1:0] far_value_q;

  logic [   LEN_W-1:0] ram_rdata;
  logic [   LEN_W-1:0] base;
  logic [     LEN_W:0] sum;
  logic                rmw_write;
  logic                ram_read;
  logic                ram_write;
  logic [   ROW_W-1:0] ram_waddr;
  logic [   LEN_W-1:0] ram_wdata;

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
    s2_row_q <= s1_row_q;
    s2_amount_q <= s1_amount_q;
    s2_write_q <= s1_write_q;
    s2_near_q <= rmw_write && (s1_row_q == s2_row_q);
    s2_far_q <= near_valid_q && (s1_row_q == near_row_q);
    near_row_q <= s2_row_q;
    near_value_q <= sum[LEN_W-1:0];
    far_value_q <= near_value_q;
  end

  // Add to the newest value of the row
  always_comb begin
    if (s2_near_q) begin
      base = near_value_q;
    end else if (s2_far_q) begin
      base = far_value_q;
    end else begin
      base = ram_rdata;
    end
    sum = {1'b0, base} + (LEN_W + 1)'(s2_amount_q);
  end

  assign rmw_write = s2_valid_q && s2_write_q;
  assign rmw_valid_o = s2_valid_q;
  assign rmw_base_o = base;
  assign busy_o = s1_valid_q || s2_valid_q;
  assign rdata_o = ram_rdata;

  // Share the RAM ports
  assign ram_read = rmw_valid_i || read_i;
  assign ram_write = rmw_write || write_i;
  assign ram_waddr = rmw_write ? s2_row_q : waddr_i;
  assign ram_wdata = rmw_write ? sum[LEN_W-1:0] : wdata_i;

  lhj_ram_1r1w #(
      .WIDTH(LEN_W),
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
  `LHJ_ASSERT(CountNoWrap_A, rmw_write |-> !sum[LEN_W])
  `LHJ_ASSERT_KNOWN(RmwKnown_A, rmw_valid_i, {rmw_row_i, rmw_amount_i, rmw_write_i})
  `LHJ_ASSERT_KNOWN(BaseKnown_A, rmw_write, base)

endmodule
