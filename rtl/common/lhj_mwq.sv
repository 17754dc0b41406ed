// Multi-write queue

`include "lhj_assert.svh"

module lhj_mwq #(
    parameter type data_t = logic,
    parameter int unsigned PUSH = 4,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic  [   PUSH-1:0] in_valid_i,
    input  data_t [   PUSH-1:0] in_data_i,
    output logic                in_ready_o,
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output data_t               out_data_o,
    output logic  [COUNT_W-1:0] count_o
);

  data_t storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] push_count;
  logic push;
  logic pop;
  logic ready_q;

  // Ready is registered: room for a full group after this cycle
  assign in_ready_o = ready_q;
  assign push = in_ready_o && (in_valid_i != '0);
  assign out_valid_o = (count_q != '0);
  assign out_data_o = storage_q[read_ptr_q];
  assign count_o = count_q;
  assign pop = out_valid_o && out_ready_i;

  // Count accepted entries
  always_comb begin
    push_count = '0;
    for (int unsigned port = 0; port < PUSH; port++) begin
      push_count = push_count + COUNT_W'(in_valid_i[port] && in_ready_o);
    end
  end

  // Update pointers, count and ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      ready_q <= 1'b1;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(push_count);
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_q + push_count - COUNT_W'(pop);
      ready_q <= (32'(count_q) + 32'(push_count) - 32'(pop)) + PUSH <= DEPTH;
    end
  end

  // Write accepted entries in port order
  always_ff @(posedge clk_i) begin
    if (push) begin
      automatic logic [PTR_W-1:0] slot = write_ptr_q;
      for (int unsigned port = 0; port < PUSH; port++) begin
        if (in_valid_i[port]) begin
          storage_q[slot] <= in_data_i[port];
          slot = slot + 1'b1;
        end
      end
    end
  end

  `LHJ_ASSERT(CountInRange_A, count_q <= COUNT_W'(DEPTH))
  `LHJ_ASSERT(ReadyMeansRoom_A, in_ready_o |-> 32'(count_q) + PUSH <= DEPTH)

  // Check parameters
  if (DEPTH < PUSH || (1 << PTR_W) != DEPTH) begin : gen_depth_check
    $fatal(1, "lhj_mwq: DEPTH must be a power of two not below PUSH");
  end

endmodule
