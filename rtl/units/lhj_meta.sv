// Metadata and completion

`include "lhj_assert.svh"

module lhj_meta
  import lhj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job control
    // verilator lint_off UNUSEDSIGNAL
    // Only the partition bits and metadata address are used here.
    input  job_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  phase_e   phase_i,
    input  logic     phase_start_i,
    input  logic     abort_i,
    output logic     done_o,
    output logic     idle_o,

    // End offsets from hist
    output logic              offset_req_valid_o,
    input  logic              offset_req_ready_i,
    output logic [PART_W-1:0] offset_req_part_o,
    input  logic              offset_rsp_valid_i,
    output logic              offset_rsp_ready_o,
    input  logic [ LEN_W-1:0] offset_rsp_i,

    // Writes through flush
    output logic     meta_wr_valid_o,
    input  logic     meta_wr_ready_i,
    output meta_wr_t meta_wr_o,
    input  logic     writes_idle_i
);

  localparam int unsigned ENTRIES = LINE_BYTES / 4;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned LINE_INDEX_W = ADDR_W - LINE_ADDR_LSB;
  localparam int unsigned NUMBER_W = PART_W + 1;

  // Walk state
  logic                               walk_q;
  logic [    NUMBER_W-1:0]            requested_q;
  logic [    NUMBER_W-1:0]            received_q;
  logic [       LEN_W-1:0]            previous_end_q;

  // Count of the last response, subtracted a cycle after it arrives
  logic                               count_valid_q;
  logic                               count_last_q;
  logic                               count_final_q;
  logic [     ENTRY_W-1:0]            count_entry_q;
  logic [       LEN_W-1:0]            count_end_q;
  logic [       LEN_W-1:0]            count_base_q;

  // Line pair under assembly
  logic [     ENTRIES-1:0][LEN_W-1:0] counts_q;
  logic [     ENTRIES-1:0][LEN_W-1:0] ends_q;
  logic [     ENTRIES-1:0]            filled_q;
  logic [LINE_INDEX_W-1:0]            counts_line_q;
  logic [LINE_INDEX_W-1:0]            ends_line_q;
  logic [    NUMBER_W-1:0]            ends_lines_q;

  // Line pair being sent
  logic                               send_valid_q;
  logic                               send_ends_q;
  logic                               send_final_q;
  logic [     ENTRIES-1:0][LEN_W-1:0] send_counts_q;
  logic [     ENTRIES-1:0][LEN_W-1:0] send_offsets_q;
  logic [     ENTRIES-1:0]            send_filled_q;
  logic [LINE_INDEX_W-1:0]            send_counts_line_q;
  logic [LINE_INDEX_W-1:0]            send_ends_line_q;

  logic                               wait_q;
  logic                               done_q;

  logic                               start;
  logic                               drop;
  logic [    NUMBER_W-1:0]            partitions;
  logic [    NUMBER_W-1:0]            ends_lines;
  logic [     ENTRY_W-1:0]            entry;
  logic [       LEN_W-1:0]            count;
  logic [     ENTRIES-1:0][LEN_W-1:0] counts;
  logic                               receive;
  logic                               line_end;
  logic                               copy;
  logic                               written;
  logic [  LINE_BYTES-1:0]            strobe;

  assign start = phase_start_i && (phase_i == PHASE_META);
  assign drop = (phase_i == PHASE_ABORT);
  assign partitions = NUMBER_W'(1) << cfg_i.part_bits;

  // Place the end offsets one counts array further on, and at least one line
  assign ends_lines = (partitions > NUMBER_W'(ENTRIES)) ? (partitions >> ENTRY_W) : NUMBER_W'(1);

  // Register the line count of the end offsets
  // The count is registered so that the address add at the walk start begins at
  // registers. The configuration is loaded in the fetch and holds for the whole
  // job, so a count one cycle old is current when the metadata phase starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_lines_q <= '0;
    end else begin
      ends_lines_q <= ends_lines;
    end
  end

  // Request end offsets in partition order
  assign offset_req_valid_o = walk_q && (requested_q != partitions);
  assign offset_req_part_o = requested_q[PART_W-1:0];

  // Take responses, except a pair's last one while the previous pair is still being sent
  // The last response waits on the registered send flag alone, so the copy in the next cycle
  // always finds the send registers free.
  assign entry = received_q[ENTRY_W-1:0];
  assign line_end = (entry == ENTRY_W'(ENTRIES - 1)) || (received_q == partitions - 1'b1);
  assign offset_rsp_ready_o = drop || !(line_end && send_valid_q);
  assign receive = offset_rsp_valid_i && !(line_end && send_valid_q) && walk_q && !abort_i;
  assign count = count_end_q - count_base_q;
  assign copy = count_valid_q && count_last_q && !abort_i;
  assign written = meta_wr_valid_o && meta_wr_ready_i;

  // Walk the partitions and assemble each line pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      requested_q <= '0;
      received_q <= '0;
      previous_end_q <= '0;
      filled_q <= '0;
      counts_line_q <= '0;
      ends_line_q <= '0;
      wait_q <= 1'b0;
      done_q <= 1'b0;
    end else if (abort_i) begin
      walk_q <= 1'b0;
      requested_q <= '0;
      received_q <= '0;
      filled_q <= '0;
      wait_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= wait_q && writes_idle_i;
      if (wait_q && writes_idle_i) wait_q <= 1'b0;

      // Start a walk
      if (start) begin
        walk_q <= 1'b1;
        requested_q <= '0;
        received_q <= '0;
        previous_end_q <= '0;
        filled_q <= '0;
        counts_line_q <= cfg_i.meta_addr[ADDR_W-1:LINE_ADDR_LSB];
        ends_line_q <= cfg_i.meta_addr[ADDR_W-1:LINE_ADDR_LSB] + LINE_INDEX_W'(ends_lines_q);
      end

      // Count requests
      if (offset_req_valid_o && offset_req_ready_i) requested_q <= requested_q + 1'b1;

      // Hand a complete pair to the send registers and start the next
      if (copy) begin
        filled_q <= '0;
        counts_line_q <= counts_line_q + 1'b1;
        ends_line_q <= ends_line_q + 1'b1;
      end

      // Place a response in both lines
      if (receive) begin
        received_q <= received_q + 1'b1;
        previous_end_q <= offset_rsp_i;
        filled_q[entry] <= 1'b1;
      end

      // End the walk with the last write of the last pair
      if (written && send_ends_q && send_final_q) begin
        walk_q <= 1'b0;
        wait_q <= 1'b1;
      end
    end
  end

  // Hold each response for its count
  // The response comes from the output queue of hist, so the subtraction waits a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= receive;
    end
  end

  always_ff @(posedge clk_i) begin
    if (receive) begin
      count_last_q  <= line_end;
      count_final_q <= (received_q == partitions - 1'b1);
      count_entry_q <= entry;
      count_end_q   <= offset_rsp_i;
      count_base_q  <= previous_end_q;
    end
  end

  // Reset the entries, so that the unused bytes of a short line are never unknown
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counts_q <= '0;
      ends_q   <= '0;
    end else begin
      if (count_valid_q) counts_q[count_entry_q] <= count;
      if (receive) ends_q[entry] <= offset_rsp_i;
    end
  end

  // Merge the count that lands in the cycle of the copy
  always_comb begin
    counts = counts_q;
    counts[count_entry_q] = count;
  end

  // Send the counts line, then the end offsets line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
      send_ends_q <= 1'b0;
      send_final_q <= 1'b0;
      send_counts_q <= '0;
      send_offsets_q <= '0;
      send_filled_q <= '0;
      send_counts_line_q <= '0;
      send_ends_line_q <= '0;
    end else if (abort_i) begin
      send_valid_q <= 1'b0;
      send_ends_q  <= 1'b0;
    end else if (copy) begin
      send_valid_q <= 1'b1;
      send_ends_q <= 1'b0;
      send_final_q <= count_final_q;
      send_counts_q <= counts;
      send_offsets_q <= ends_q;
      send_filled_q <= filled_q;
      send_counts_line_q <= counts_line_q;
      send_ends_line_q <= ends_line_q;
    end else if (written) begin
      send_ends_q <= !send_ends_q;
      if (send_ends_q) send_valid_q <= 1'b0;
    end
  end

  // Expand entry flags to byte strobes
  always_comb begin
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      strobe[4*index+:4] = {4{send_filled_q[index]}};
    end
  end

  assign meta_wr_valid_o = send_valid_q;
  assign meta_wr_o.addr = {send_ends_q ? send_ends_line_q : send_counts_line_q, LINE_ADDR_LSB'(0)};
  assign meta_wr_o.strb = strobe;
  assign meta_wr_o.data = send_ends_q ? send_offsets_q : send_counts_q;
  assign done_o = done_q;
  assign idle_o = !walk_q && !send_valid_q && !wait_q && !done_q && !count_valid_q;

  `LHJ_ASSERT_HANDSHAKE(OffsetReqStable_A, offset_req_valid_o, offset_req_ready_i,
                        offset_req_part_o, clk_i, (rst_ni && !abort_i))
  `LHJ_ASSERT_HANDSHAKE(MetaWrStable_A, meta_wr_valid_o, meta_wr_ready_i, meta_wr_o, clk_i,
                        (rst_ni && !abort_i))
  `LHJ_ASSERT(ResponseRequested_A, receive |-> received_q < requested_q)
  `LHJ_ASSERT(EndsNeverFall_A, receive |-> offset_rsp_i >= previous_end_q)
  `LHJ_ASSERT(CopyIntoFreeSend_A, copy |-> !send_valid_q)
  `LHJ_ASSERT(NoStartWhileBusy_A, start |-> idle_o)
  `LHJ_ASSERT(PartBitsHeldAtStart_A, start |-> $stable(cfg_i.part_bits))
  `LHJ_ASSERT(NoResponseWhileIdle_A, offset_rsp_valid_i && !drop |-> walk_q)
  `LHJ_ASSERT(LinePairOrdered_A, written && send_ends_q |-> send_ends_line_q > send_counts_line_q)
  `LHJ_ASSERT(StrobesContiguous_A,
              send_valid_q |-> send_filled_q[0] && (send_filled_q & (send_filled_q + 1'b1)) == '0)
  `LHJ_ASSERT(DonePulse_A, done_q |=> !done_q)
  `LHJ_ASSERT_KNOWN(ResponseKnown_A, receive, offset_rsp_i)

endmodule
