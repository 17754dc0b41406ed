// FIFO properties

`include "lhj_assert.svh"

module lhj_fifo_props #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               in_valid_i,
    input logic               in_ready_o,
    input logic [  WIDTH-1:0] in_data_i,
    input logic               out_valid_o,
    input logic               out_ready_i,
    input logic [  WIDTH-1:0] out_data_o,
    input logic [COUNT_W-1:0] count_o
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] model_q[DEPTH];
  logic [COUNT_W-1:0] model_count_q;
  logic push;
  logic pop;
  logic [WIDTH-1:0] model_head;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign model_head = model_q[0];

  // Model the queue as a shift register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (clear_i) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      for (int unsigned entry = 0; entry + 1 < DEPTH; entry++) model_q[entry] <= model_q[entry+1];
    end
    if (push) model_q[INDEX_W'(32'(model_count_q) - 32'(pop))] <= in_data_i;
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FifoCount_A : assert (count_o == model_count_q);
      FifoReady_A : assert (in_ready_o == (model_count_q != COUNT_W'(DEPTH)));
      FifoValid_A : assert (out_valid_o == (model_count_q != '0));
      FifoOrder_A : assert (!out_valid_o || out_data_o == model_head);
    end
  end
`else
  `LHJ_ASSERT(FifoCount_A, count_o == model_count_q)
  `LHJ_ASSERT(FifoReady_A, in_ready_o == (model_count_q != COUNT_W'(DEPTH)))
  `LHJ_ASSERT(FifoValid_A, out_valid_o == (model_count_q != '0))
  `LHJ_ASSERT(FifoOrder_A, out_valid_o |-> out_data_o == model_head)
`endif

endmodule

`ifndef FORMAL
bind lhj_fifo lhj_fifo_props #(
    .WIDTH($bits(data_t)),
    .DEPTH(DEPTH)
) u_fifo_props (.*);
`endif

`ifdef FORMAL

module lhj_fifo_formal #(
    parameter int unsigned DEPTH = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic in_valid_i,
    input logic [3:0] in_data_i,
    input logic out_ready_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic in_ready;
  logic out_valid;
  logic [3:0] out_data;
  logic [COUNT_W-1:0] count;

  lhj_fifo #(
      .data_t(logic [3:0]),
      .DEPTH (DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  lhj_fifo_props #(
      .WIDTH(4),
      .DEPTH(DEPTH)
  ) u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

endmodule

`endif
