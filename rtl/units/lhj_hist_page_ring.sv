// Free-page ring

`include "lhj_assert.svh"

module lhj_hist_page_ring
  import lhj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pushes and discards from the registers
    input  logic  push_i,
    input  page_t push_page_i,
    output logic  dropped_o,
    input  logic  discard_i,

    // Head page for the job
    output logic  head_valid_o,
    output page_t head_o,
    input  logic  take_i,

    output logic [PAGE_COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = $clog2(PAGE_RING_DEPTH);
  localparam int unsigned RAM_LATENCY = 2;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned OWED_W = 2;

  logic  [    PAGE_COUNT_W-1:0] count_q;
  logic  [    PAGE_COUNT_W-1:0] stored_q;
  logic  [           PTR_W-1:0] write_ptr_q;
  logic  [           PTR_W-1:0] read_ptr_q;
  logic  [     RAM_LATENCY-1:0] read_pipe_q;
  logic  [          OWED_W-1:0] owed_q;

  logic                         full;
  logic                         push;
  logic                         bypass;
  logic                         store;
  logic                         read;
  logic  [PREFETCH_COUNT_W-1:0] in_flight;
  page_t                        ram_rdata;
  logic                         prefetch_push;
  page_t                        prefetch_in;
  logic                         prefetch_room;
  logic                         prefetch_valid;
  logic  [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic                         discard_pop;
  logic                         pop;
  logic  [    PAGE_COUNT_W-1:0] remaining;
  logic  [    PAGE_COUNT_W-1:0] owed_total;

  // Drop a push into a full ring, even when the job takes a page in the same cycle
  assign full = (count_q == PAGE_COUNT_W'(PAGE_RING_DEPTH));
  assign push = push_i && !full;
  assign dropped_o = push_i && full;

  // Put a push straight into the prefetch queue when nothing older is in the RAM
  assign in_flight = PREFETCH_COUNT_W'($countones(read_pipe_q));
  assign bypass = push && (stored_q == '0) && (read_pipe_q == '0) && prefetch_room;
  assign store = push && !bypass;

  // Keep the prefetch queue topped up from the RAM
  assign read = (stored_q != '0) &&
      ((PREFETCH_COUNT_W + 1)'(prefetch_count) + (PREFETCH_COUNT_W + 1)'(in_flight)
       < (PREFETCH_COUNT_W + 1)'(PREFETCH_DEPTH));

  lhj_ram_1r1w #(
      .WIDTH($bits(page_t)),
      .DEPTH(PAGE_RING_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata),
      .write_i(store),
      .waddr_i(write_ptr_q),
      .wmask_i(1'b1),
      .wdata_i(push_page_i)
  );

  assign prefetch_push = bypass || read_pipe_q[RAM_LATENCY-1];
  assign prefetch_in   = bypass ? push_page_i : ram_rdata;

  lhj_fifo #(
      .data_t(page_t),
      .DEPTH (PREFETCH_DEPTH)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (prefetch_push),
      .in_ready_o (prefetch_room),
      .in_data_i  (prefetch_in),
      .out_valid_o(prefetch_valid),
      .out_ready_i(pop),
      .out_data_o (head_o),
      .count_o    (prefetch_count)
  );

  // Hide the head while a discard is owed, so the job never takes that page
  assign head_valid_o = prefetch_valid && (owed_q == '0);
  assign discard_pop = prefetch_valid && (owed_q != '0);
  assign pop = (take_i && head_valid_o) || discard_pop;

  // A discard in the cycle of a take removes the page after the taken one, and a discard of an
  // empty ring is forgotten.
  assign remaining = count_q - PAGE_COUNT_W'(pop);
  assign owed_total = PAGE_COUNT_W'(owed_q) + PAGE_COUNT_W'(discard_i) - PAGE_COUNT_W'(discard_pop);

  // Advance pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      stored_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      read_pipe_q <= '0;
      owed_q <= '0;
    end else begin
      count_q  <= count_q + PAGE_COUNT_W'(push) - PAGE_COUNT_W'(pop);
      stored_q <= stored_q + PAGE_COUNT_W'(store) - PAGE_COUNT_W'(read);
      if (store) write_ptr_q <= write_ptr_q + 1'b1;
      if (read) read_ptr_q <= read_ptr_q + 1'b1;
      read_pipe_q <= {read_pipe_q[RAM_LATENCY-2:0], read};
      owed_q <= OWED_W'((owed_total > remaining) ? remaining : owed_total);
    end
  end

  assign count_o = count_q;

  `LHJ_ASSERT(CountInRange_A, count_q <= PAGE_COUNT_W'(PAGE_RING_DEPTH))
  `LHJ_ASSERT(CountMatches_A, 32'(count_q) == 32'(stored_q) + 32'(in_flight) + 32'(prefetch_count))
  `LHJ_ASSERT(NoPopWhenEmpty_A, pop |-> count_q != '0 && prefetch_valid)
  `LHJ_ASSERT(TakeOnlyHead_A, take_i |-> head_valid_o)
  `LHJ_ASSERT(PrefetchRoom_A, read_pipe_q[RAM_LATENCY-1] |-> prefetch_room)
  `LHJ_ASSERT(OneSource_A, !(bypass && read_pipe_q[RAM_LATENCY-1]))
  `LHJ_ASSERT(OwedBelowLimit_A, owed_total <= PAGE_COUNT_W'((1 << OWED_W) - 1))
  `LHJ_ASSERT_KNOWN(PushKnown_A, push_i, push_page_i)
  `LHJ_COVER(PushMeetsTake_C, push && take_i)
  `LHJ_COVER(DiscardMeetsTake_C, discard_i && take_i && head_valid_o)
  `LHJ_COVER(DroppedPush_C, dropped_o)

endmodule
