// 1R1W RAM wrapper

`include "lhj_assert.svh"

// Read data appears two cycles after the read request. A read in the same cycle
// as a write to the same row returns the old contents, so a unit that needs the
// new value forwards it itself.
module lhj_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned GRANULE = WIDTH,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned GRANULES = WIDTH / GRANULE
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                read_i,
    input  logic [  ADDR_W-1:0] raddr_i,
    output logic [   WIDTH-1:0] rdata_o,
    input  logic                write_i,
    input  logic [  ADDR_W-1:0] waddr_i,
    input  logic [GRANULES-1:0] wmask_i,
    input  logic [   WIDTH-1:0] wdata_i
);

  logic [WIDTH-1:0] array_q [DEPTH];
  logic [WIDTH-1:0] read_q;
  logic [WIDTH-1:0] rdata_q;

  // Write port
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      for (int unsigned granule = 0; granule < GRANULES; granule++) begin
        if (wmask_i[granule]) begin
          array_q[waddr_i][granule*GRANULE+:GRANULE] <= wdata_i[granule*GRANULE+:GRANULE];
        end
      end
    end
  end

  // Read port
  always_ff @(posedge clk_i) begin
    if (read_i) read_q <= array_q[raddr_i];
  end

  // Register the output
  always_ff @(posedge clk_i) begin
    rdata_q <= read_q;
  end

  assign rdata_o = rdata_q;

  `LHJ_ASSERT_KNOWN(ReadKnown_A, 1'b1, read_i)
  `LHJ_ASSERT_KNOWN(WriteKnown_A, 1'b1, write_i)
  `LHJ_ASSERT(ReadInRange_A, read_i |-> 32'(raddr_i) < DEPTH)
  `LHJ_ASSERT(WriteInRange_A, write_i |-> 32'(waddr_i) < DEPTH)

endmodule
