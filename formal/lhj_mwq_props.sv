// Multi-write queue properties

`include "lhj_assert.svh"

module lhj_mwq_props #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned PUSH = 4,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic    [    PUSH-1:0] in_valid_i,
    input logic    [    PUSH-1:0][WIDTH-1:0] in_data_i,
    input logic                   in_ready_o,
    input logic                   out_valid_o,
    input logic                   out_ready_i,
    input logic    [   WIDTH-1:0] out_data_o,
    input logic    [ COUNT_W-1:0] count_o
);

  logic [WIDTH-1:0] model_q[DEPTH];
  logic [COUNT_W-1:0] model_count_q;
  logic [COUNT_W-1:0] accepted;
  logic ready_settled_q;
  logic room;
  logic pop;

  assign pop = out_valid_o && out_ready_i;
  assign room = 32'(model_count_q) + PUSH <= DEPTH;

  // Count accepted entries
  always_comb begin
    accepted = '0;
    for (int unsigned port = 0; port < PUSH; port++) begin
      accepted = accepted + COUNT_W'(in_valid_i[port] && in_ready_o);
    end
  end

  // Model the queue as a shift register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      ready_settled_q <= 1'b0;
    end else if (clear_i) begin
      model_count_q <= '0;
      ready_settled_q <= 1'b1;
    end else begin
      model_count_q <= model_count_q + accepted - COUNT_W'(pop);
      ready_settled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    automatic int unsigned slot = 32'(model_count_q) - 32'(pop);
    if (pop) begin
      for (int unsigned entry = 0; entry + 1 < DEPTH; entry++) model_q[entry] <= model_q[entry+1];
    end
    if (in_ready_o) begin
      for (int unsigned port = 0; port < PUSH; port++) begin
        if (in_valid_i[port]) begin
          model_q[slot%DEPTH] <= in_data_i[port];
          slot++;
        end
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      MwqCount_A : assert (count_o == model_count_q);
      MwqValid_A : assert (out_valid_o == (model_count_q != '0));
      MwqOrder_A : assert (!out_valid_o || out_data_o == model_q[0]);
      MwqNoOverflow_A : assert (!in_ready_o || room);
      MwqReadyWhenRoom_A : assert (!ready_settled_q || in_ready_o == room);
    end
  end
`else
  `LHJ_ASSERT(MwqCount_A, count_o == model_count_q)
  `LHJ_ASSERT(MwqValid_A, out_valid_o == (model_count_q != '0))
  `LHJ_ASSERT(MwqOrder_A, out_valid_o |-> out_data_o == model_q[0])
  `LHJ_ASSERT(MwqNoOverflow_A, in_ready_o |-> room)
  `LHJ_ASSERT(MwqReadyWhenRoom_A, ready_settled_q |-> in_ready_o == room)
`endif

endmodule

`ifndef FORMAL
bind lhj_mwq lhj_mwq_props #(
    .WIDTH($bits(data_t)),
    .PUSH (PUSH),
    .DEPTH(DEPTH)
) u_mwq_props (.*);
`endif

`ifdef FORMAL

module lhj_mwq_formal #(
    parameter int unsigned PUSH = 2,
    parameter int unsigned DEPTH = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic [PUSH-1:0]       in_valid_i,
    input logic [PUSH-1:0][1:0]  in_data_i,
    input logic                  out_ready_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic in_ready;
  logic out_valid;
  logic [1:0] out_data;
  logic [COUNT_W-1:0] count;

  lhj_mwq #(
      .data_t(logic [1:0]),
      .PUSH  (PUSH),
      .DEPTH (DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_data_i),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  lhj_mwq_props #(
      .WIDTH(2),
      .PUSH (PUSH),
      .DEPTH(DEPTH)
  ) u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_data_i),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

endmodule

`endif
