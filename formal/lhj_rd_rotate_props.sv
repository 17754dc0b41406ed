// Read realigner properties

`include "lhj_assert.svh"

module lhj_rd_rotate_props
  import lhj_pkg::*;
#(
    parameter int unsigned META_W = 1,
    localparam int unsigned OFFSET_W = $clog2(STRB_W)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic                in_valid_i,
    input logic [  DATA_W-1:0] in_low_i,
    input logic [  DATA_W-1:0] in_high_i,
    input logic [OFFSET_W-1:0] offset_i,
    input logic [  META_W-1:0] in_meta_i,

    input logic              out_valid_o,
    input logic [DATA_W-1:0] out_data_o,
    input logic [META_W-1:0] out_meta_o
);

  logic expected_valid_q;
  logic [DATA_W-1:0] expected_data_q;
  logic [META_W-1:0] expected_meta_q;

  // Shift the two beats by the offset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_valid_q <= 1'b0;
    end else begin
      expected_valid_q <= in_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      expected_data_q <= DATA_W'({in_high_i, in_low_i} >> {offset_i, 3'b000});
      expected_meta_q <= in_meta_i;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      RotateValid_A : assert (out_valid_o == expected_valid_q);
      RotateData_A : assert (!out_valid_o || (out_data_o == expected_data_q &&
                                              out_meta_o == expected_meta_q));
    end
  end
`else
  `LHJ_ASSERT(RotateValid_A, out_valid_o == expected_valid_q)
  `LHJ_ASSERT(RotateData_A, out_valid_o |-> out_data_o == expected_data_q &&
                                            out_meta_o == expected_meta_q)
`endif

endmodule

bind lhj_rd_rotate lhj_rd_rotate_props #(.META_W($bits(meta_t))) u_rotate_props (.*);

`ifdef FORMAL

module lhj_rd_rotate_formal
  import lhj_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              in_valid_i,
    input logic [DATA_W-1:0] in_low_i,
    input logic [DATA_W-1:0] in_high_i,
    input logic [       4:0] offset_i,
    input logic [       8:0] in_meta_i
);

  lhj_rd_rotate #(
      .meta_t(logic [8:0])
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_low_i   (in_low_i),
      .in_high_i  (in_high_i),
      .offset_i   (offset_i),
      .in_meta_i  (in_meta_i),
      .out_valid_o(),
      .out_data_o (),
      .out_meta_o ()
  );

endmodule

`endif
