// Read beat realigner

`include "lhj_assert.svh"

// The rotate is split at the lane boundary. The lane select is registered and
// the byte select that follows is left for the consumer's register (the output
// FIFO of the read manager).
module lhj_rd_rotate
  import lhj_pkg::*;
#(
    parameter type meta_t = logic,
    localparam int unsigned OFFSET_W = $clog2(STRB_W),
    localparam int unsigned BYTE_SEL_W = $clog2(LANE_BYTES),
    localparam int unsigned LANE_SEL_W = OFFSET_W - BYTE_SEL_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Two memory beats and the byte offset of the first job byte
    input logic                 in_valid_i,
    input logic  [  DATA_W-1:0] in_low_i,
    input logic  [  DATA_W-1:0] in_high_i,
    input logic  [OFFSET_W-1:0] offset_i,
    input meta_t                in_meta_i,

    // Realigned beat
    output logic               out_valid_o,
    output logic  [DATA_W-1:0] out_data_o,
    output meta_t              out_meta_o
);

  localparam int unsigned WINDOW_BYTES = 2 * STRB_W;
  localparam int unsigned KEEP_BYTES = STRB_W + LANE_BYTES - 1;

  logic [WINDOW_BYTES-1:0][7:0] window;
  logic [KEEP_BYTES-1:0][7:0] kept_d;
  logic [KEEP_BYTES-1:0][7:0] kept_q;
  logic [STRB_W-1:0][7:0] out_bytes;
  logic [LANE_SEL_W-1:0] lane_sel;
  logic [BYTE_SEL_W-1:0] byte_sel_q;
  meta_t meta_q;
  logic valid_q;

  assign window   = {in_high_i, in_low_i};
  assign lane_sel = offset_i[OFFSET_W-1:BYTE_SEL_W];

  // Select lanes
  always_comb begin
    for (int unsigned index = 0; index < KEEP_BYTES; index++) begin
      kept_d[index] = window[index+LANE_BYTES*32'(lane_sel)];
    end
  end

  // Register the lane stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      kept_q <= kept_d;
      byte_sel_q <= offset_i[BYTE_SEL_W-1:0];
      meta_q <= in_meta_i;
    end
  end

  // Select bytes
  always_comb begin
    for (int unsigned index = 0; index < STRB_W; index++) begin
      out_bytes[index] = kept_q[index+32'(byte_sel_q)];
    end
  end

  assign out_data_o  = out_bytes;
  assign out_valid_o = valid_q;
  assign out_meta_o  = meta_q;

  `LHJ_ASSERT_KNOWN(InValidKnown_A, 1'b1, in_valid_i)
  `LHJ_ASSERT_KNOWN(OffsetKnown_A, in_valid_i, offset_i)

  // Check parameters
  if (LANE_SEL_W != $clog2(LANES)) begin : gen_width_check
    $fatal(1, "lhj_rd_rotate: a beat must hold a power of two lanes");
  end

endmodule
