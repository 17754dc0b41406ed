// 1R1W 128 x 64 register file model

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] memory_q[128];

  // Write the masked bits of a row
  always_ff @(posedge wclk) begin
    if (wen_in) memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read a row
  // Bits that are written in the same cycle read as unknown, and the output
  // goes unknown on an idle cycle.
  always_ff @(posedge rclk) begin
    if (!ren_in) begin
      rdata_out <= 'x;
    end else if (wen_in && (waddr_in == raddr_in)) begin
      rdata_out <= (memory_q[raddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in);
    end else begin
      rdata_out <= memory_q[raddr_in];
    end
  end

endmodule
