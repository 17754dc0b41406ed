// Synchronous FIFO

`include "lhj_assert.svh"

module lhj_fifo #(
    parameter type data_t = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  data_t               in_data_i,
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output data_t               out_data_o,
    output logic  [COUNT_W-1:0] count_o
);

  data_t storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o  = (count_q != COUNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);

  // Select the head entry
  // A depth that is not a power of two reads through a compare per entry, so
  // no read index can pass the end of the storage.
  if ((1 << PTR_W) == DEPTH) begin : gen_read_index
    assign out_data_o = storage_q[read_ptr_q];
  end else begin : gen_read_select
    always_comb begin
      out_data_o = storage_q[0];
      for (int unsigned entry = 1; entry < DEPTH; entry++) begin
        if (read_ptr_q == PTR_W'(entry)) out_data_o = storage_q[entry];
      end
    end
  end
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Advance a pointer with wrap
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Update pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (push) storage_q[write_ptr_q] <= in_data_i;
  end

  `LHJ_ASSERT(CountInRange_A, count_q <= COUNT_W'(DEPTH))
  `LHJ_ASSERT(NoPushWhenFull_A, in_valid_i && !in_ready_o |-> !push)
  `LHJ_ASSERT_KNOWN(PushKnown_A, 1'b1, in_valid_i)
  `LHJ_ASSERT_KNOWN(PopKnown_A, out_valid_o, out_ready_i)

endmodule
