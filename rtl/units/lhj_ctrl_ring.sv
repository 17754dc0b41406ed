// Descriptor ring

`include "lhj_assert.svh"

module lhj_ctrl_ring
  import lhj_pkg::*;
#(
    localparam int unsigned PTR_W   = $clog2(RING_DEPTH),
    localparam int unsigned COUNT_W = $clog2(RING_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Submits from the staging words
    input  logic              submit_i,
    input  logic [DESC_W-1:0] desc_i,
    output logic              overflow_o,

    // Descriptor reads for the sequencer
    input  logic              read_i,
    output logic              grant_o,
    output logic [DESC_W-1:0] desc_o,

    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned RAM_GRANULES = 1;

  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               full;
  logic               push;
  logic               pop;

  // Give the single port to a submit, and hold a read off for a cycle
  // The staging words may change after the submit, so the submit cannot wait.
  // Submits are at least three cycles apart, so a read waits one cycle at most.
  assign full = (count_q == COUNT_W'(RING_DEPTH));
  assign push = submit_i && !full;
  assign pop = read_i && !push;
  assign overflow_o = submit_i && full;
  assign grant_o = pop;

  lhj_ram_1p #(
      .WIDTH  (DESC_W),
      .DEPTH  (RING_DEPTH),
      .GRANULE(DESC_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (push || pop),
      .write_i(push),
      .addr_i (push ? write_ptr_q : read_ptr_q),
      .wmask_i({RAM_GRANULES{1'b1}}),
      .wdata_i(desc_i),
      .rdata_o(desc_o)
  );

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign count_o = count_q;

  `LHJ_ASSERT(CountInRange_A, count_q <= COUNT_W'(RING_DEPTH))
  `LHJ_ASSERT(NoReadWhenEmpty_A, pop |-> count_q != '0)
  `LHJ_ASSERT(SubmitsApart_A, submit_i |=> !submit_i)
  `LHJ_ASSERT(ReadWaitsOneCycle_A, read_i && !grant_o |=> grant_o)
  `LHJ_COVER(ReadHeldOff_C, read_i && push)
  `LHJ_COVER(DropWhileRead_C, overflow_o && pop)

endmodule
