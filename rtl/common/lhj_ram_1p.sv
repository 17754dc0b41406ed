// One-port RAM wrapper

`include "lhj_assert.svh"

// Read data appears two cycles after the request: one cycle in the array and
// one in the output register, which keeps the macro's clock-to-output time out
// of the logic that follows.
module lhj_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 512,
    parameter int unsigned GRANULE = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned GRANULES = WIDTH / GRANULE
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                req_i,
    input  logic                write_i,
    input  logic [  ADDR_W-1:0] addr_i,
    input  logic [GRANULES-1:0] wmask_i,
    input  logic [   WIDTH-1:0] wdata_i,
    output logic [   WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] array_q [DEPTH];
  logic [WIDTH-1:0] read_q;
  logic [WIDTH-1:0] rdata_q;

  // Access the array
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (write_i) begin
        for (int unsigned granule = 0; granule < GRANULES; granule++) begin
          if (wmask_i[granule]) begin
            array_q[addr_i][granule*GRANULE+:GRANULE] <= wdata_i[granule*GRANULE+:GRANULE];
          end
        end
      end else begin
        read_q <= array_q[addr_i];
      end
    end
  end

  // Register the output
  always_ff @(posedge clk_i) begin
    rdata_q <= read_q;
  end

  assign rdata_o = rdata_q;

  `LHJ_ASSERT_KNOWN(ReqKnown_A, 1'b1, req_i)
  `LHJ_ASSERT_KNOWN(AddrKnown_A, req_i, addr_i)
  `LHJ_ASSERT(AddrInRange_A, req_i |-> 32'(addr_i) < DEPTH)

endmodule
