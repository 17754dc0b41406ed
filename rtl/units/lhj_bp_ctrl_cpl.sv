// Completion queue

`include "lhj_assert.svh"

module lhj_bp_ctrl_cpl
  import lhj_pkg::*;
  import lhj_bp_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(CPL_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Posts from the sequencer
    input  logic    push_i,
    input  bp_cpl_t record_i,
    output logic    room_o,

    // Head record for the registers
    input  logic    pop_i,
    output logic    head_valid_o,
    output bp_cpl_t head_o,

    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned RECORD_W = $bits(bp_cpl_t);
  localparam int unsigned PTR_W = $clog2(CPL_DEPTH);
  localparam int unsigned RAM_LATENCY = 2;

  // The two oldest records sit in flops, the rest in the RAM. Pops come at least
  // three cycles apart, so a refill read started by one pop lands before the next.
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  logic    [        PTR_W-1:0] write_ptr_q;
  logic    [        PTR_W-1:0] read_ptr_q;
  logic    [      COUNT_W-1:0] ram_count_q;
  logic    [      COUNT_W-1:0] count_q;
  logic    [  RAM_LATENCY-1:0] read_pipe_q;
  bp_cpl_t [  STAGE_DEPTH-1:0] stage_q;
  logic    [STAGE_COUNT_W-1:0] stage_count_q;
  logic    [STAGE_COUNT_W-1:0] stage_left;
  logic    [STAGE_COUNT_W-1:0] in_flight;
  logic                        pop;
  logic                        push_direct;
  logic                        push_ram;
  logic                        read_ram;
  logic                        arrive;
  logic    [     RECORD_W-1:0] ram_rdata;

  assign pop = pop_i && (stage_count_q != '0);
  assign room_o = (count_q != COUNT_W'(CPL_DEPTH));
  assign head_valid_o = (stage_count_q != '0);
  assign head_o = stage_q[0];
  assign count_o = count_q;

  // Route a post past the RAM while nothing older waits there
  assign stage_left = stage_count_q - STAGE_COUNT_W'(pop);
  assign in_flight = STAGE_COUNT_W'(read_pipe_q[0]) + STAGE_COUNT_W'(read_pipe_q[1]);
  assign push_direct = push_i && (ram_count_q == '0) && (in_flight == '0) &&
      (stage_left != STAGE_COUNT_W'(STAGE_DEPTH));
  assign push_ram = push_i && !push_direct;

  // Refill the stage from the RAM
  assign read_ram = (ram_count_q != '0) && (stage_left + in_flight < STAGE_COUNT_W'(STAGE_DEPTH));
  assign arrive = read_pipe_q[RAM_LATENCY-1];

  lhj_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(CPL_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read_ram),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata),
      .write_i(push_ram),
      .waddr_i(write_ptr_q),
      .wmask_i(1'b1),
      .wdata_i(record_i)
  );

  // Advance pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      ram_count_q <= '0;
      count_q     <= '0;
      read_pipe_q <= '0;
    end else begin
      if (push_ram) write_ptr_q <= write_ptr_q + 1'b1;
      if (read_ram) read_ptr_q <= read_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + COUNT_W'(push_ram) - COUNT_W'(read_ram);
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop);
      read_pipe_q <= {read_pipe_q[RAM_LATENCY-2:0], read_ram};
    end
  end

  // Shift the stage on a pop and append a record from the RAM or the post
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stage_count_q <= '0;
    end else begin
      if (pop) stage_q[0] <= stage_q[1];
      if (arrive) stage_q[stage_left[0]] <= bp_cpl_t'(ram_rdata);
      if (push_direct) stage_q[stage_left[0]] <= record_i;
      stage_count_q <= stage_left + STAGE_COUNT_W'(arrive) + STAGE_COUNT_W'(push_direct);
    end
  end

  `LHJ_ASSERT(NoPushWhenFull_A, push_i |-> room_o)
  `LHJ_ASSERT(CountAdds_A, count_q == COUNT_W'(stage_count_q) + ram_count_q + COUNT_W'(in_flight))
  `LHJ_ASSERT(StageBound_A, stage_count_q + in_flight <= STAGE_COUNT_W'(STAGE_DEPTH))
  `LHJ_ASSERT(OneIntoStage_A, !(arrive && push_direct))
  `LHJ_ASSERT(HeadWhenCounted_A, count_q != '0 |-> head_valid_o)
  `LHJ_COVER(PushMeetsPop_C, push_i && pop)
  `LHJ_COVER(Full_C, count_q == COUNT_W'(CPL_DEPTH))

endmodule
