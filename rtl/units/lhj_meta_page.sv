// Page headers and directory

`include "lhj_assert.svh"

module lhj_meta_page
  import lhj_pkg::*;
#(
    parameter int unsigned CLOSE_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    // verilator lint_off UNUSEDSIGNAL
    // Only the partition bits, page size and metadata address are used here.
    input  job_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  phase_e   phase_i,
    input  logic     phase_start_i,
    input  logic     abort_i,
    output logic     done_o,
    output logic     idle_o,

    // Page chains from hist
    output logic                      state_req_valid_o,
    input  logic                      state_req_ready_i,
    output logic         [PART_W-1:0] state_req_part_o,
    input  logic                      state_rsp_valid_i,
    output logic                      state_rsp_ready_o,
    input  page_report_t              state_rsp_i,

    // Closed pages from hist
    input  logic        close_valid_i,
    output logic        close_ready_o,
    input  page_close_t close_i,

    // Lines from fill, and the ready of flush before the hold
    input  logic line_valid_i,
    input  logic line_ready_i,
    output logic hold_lines_o,

    // Writes through flush
    output logic     meta_wr_valid_o,
    input  logic     meta_wr_ready_i,
    output meta_wr_t meta_wr_o,
    input  logic     writes_idle_i
);

  localparam int unsigned ENTRY_BYTES = 16;
  localparam int unsigned ENTRY_W = ENTRY_BYTES * 8;
  localparam int unsigned ENTRIES = LINE_BYTES / ENTRY_BYTES;
  localparam int unsigned ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam int unsigned LINE_INDEX_W = ADDR_W - LINE_ADDR_LSB;
  localparam int unsigned NUMBER_W = PART_W + 1;
  localparam int unsigned CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1);

  // Header fields
  localparam int unsigned HEADER_NEXT_LSB = 0;
  localparam int unsigned HEADER_TUPLES_LSB = 64;
  localparam int unsigned HEADER_PART_LSB = 96;
  localparam int unsigned HEADER_FLAGS_LSB = 112;
  localparam int unsigned HEADER_SIZE_LSB = 120;

  // Directory entry fields
  localparam int unsigned ENTRY_FIRST_LSB = 0;
  localparam int unsigned ENTRY_TUPLES_LSB = 64;
  localparam int unsigned ENTRY_PAGES_LSB = 96;

  // Walk state
  logic                                          walk_q;
  logic         [     NUMBER_W-1:0]              requested_q;
  logic         [     NUMBER_W-1:0]              received_q;
  logic                                          current_valid_q;
  logic                                          current_header_q;
  page_report_t                                  current_q;

  // Directory line under assembly
  logic         [      ENTRIES-1:0][ENTRY_W-1:0] entries_q;
  logic         [      ENTRIES-1:0]              filled_q;
  logic         [ LINE_INDEX_W-1:0]              directory_line_q;
  logic                                          directory_send_q;
  logic                                          final_q;
  logic                                          wait_q;
  logic                                          done_q;

  // Write register
  logic                                          out_valid_q;
  meta_wr_t                                      out_q;
  logic                                          out_header_q;
  logic                                          hold_q;

  logic                                          start;
  logic                                          drop;
  logic         [     NUMBER_W-1:0]              partitions;
  logic                                          take;
  logic                                          place;
  logic         [ENTRY_INDEX_W-1:0]              entry;
  logic                                          line_end;
  logic                                          load;
  logic                                          load_directory;
  logic                                          load_close;
  logic                                          load_last;
  logic         [      ENTRY_W-1:0]              directory_entry;
  logic         [   LINE_BYTES-1:0]              directory_strobe;
  logic                                          close_valid;
  page_close_t                                   close_head;
  logic         [CLOSE_COUNT_W-1:0]              close_count;
  logic                                          finish;
  logic                                          line_stalled;

  // Header line of a page
  function automatic logic [LINE_W-1:0] header_line(
      logic [PAGE_ADDR_W-1:0] next, logic [PAGE_TUPLES_W-1:0] tuples, logic [PART_W-1:0] part,
      logic last, page_size_e size);
    logic [LINE_W-1:0] line;
    line = '0;
    line[HEADER_NEXT_LSB+:64] = 64'({next, PAGE_LSB'(0)});
    line[HEADER_TUPLES_LSB+:32] = 32'(tuples);
    line[HEADER_PART_LSB+:16] = 16'(part);
    line[HEADER_FLAGS_LSB+:8] = 8'(last);
    line[HEADER_SIZE_LSB+:8] = 8'(size);
    return line;
  endfunction

  assign start = phase_start_i && (phase_i == PHASE_META);
  assign drop = (phase_i == PHASE_ABORT);
  assign partitions = NUMBER_W'(1) << cfg_i.part_bits;

  // Queue closed pages until flush takes their headers
  lhj_fifo #(
      .data_t(page_close_t),
      .DEPTH (CLOSE_DEPTH)
  ) u_closed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i || drop),
      .in_valid_i (close_valid_i),
      .in_ready_o (close_ready_o),
      .in_data_i  (close_i),
      .out_valid_o(close_valid),
      .out_ready_i(load_close),
      .out_data_o (close_head),
      .count_o    (close_count)
  );

  // Hold lines back while a header waits, because flush takes lines first. A line already
  // presented to flush and not taken keeps its place.
  assign line_stalled = line_valid_i && !hold_q && !line_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= (close_valid || out_valid_q) && !abort_i && !line_stalled;
    end
  end

  assign hold_lines_o = hold_q;

  // Request page chains in partition order
  assign state_req_valid_o = walk_q && (requested_q != partitions);
  assign state_req_part_o = requested_q[PART_W-1:0];

  // Take a chain once the previous one is placed
  assign place = current_valid_q && (!current_header_q || load_last) && !directory_send_q;
  assign state_rsp_ready_o = drop || !current_valid_q || place;
  assign take = state_rsp_valid_i && (!current_valid_q || place) && walk_q && !abort_i;
  assign entry = received_q[ENTRY_INDEX_W-1:0];
  assign line_end = (entry == ENTRY_INDEX_W'(ENTRIES - 1)) || (received_q == partitions - 1'b1);

  // Fill the directory entry
  always_comb begin
    directory_entry = '0;
    if (current_q.has_page) begin
      directory_entry[ENTRY_FIRST_LSB+:64]  = 64'({current_q.state.first, PAGE_LSB'(0)});
      directory_entry[ENTRY_TUPLES_LSB+:32] = current_q.state.tuples;
      directory_entry[ENTRY_PAGES_LSB+:32]  = current_q.state.pages;
    end
  end

  // Pick the next write: the directory line, then closed pages, then the last page
  assign load = !out_valid_q || meta_wr_ready_i;
  assign load_directory = load && directory_send_q && !abort_i;
  assign load_close = load && !directory_send_q && close_valid && !abort_i;
  assign load_last = load && !directory_send_q && !close_valid && current_valid_q
      && current_header_q && !abort_i;

  // Walk the partitions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      requested_q <= '0;
      received_q <= '0;
      current_valid_q <= 1'b0;
      current_header_q <= 1'b0;
      filled_q <= '0;
      directory_line_q <= '0;
      directory_send_q <= 1'b0;
      final_q <= 1'b0;
      wait_q <= 1'b0;
      done_q <= 1'b0;
    end else if (abort_i) begin
      walk_q <= 1'b0;
      requested_q <= '0;
      received_q <= '0;
      current_valid_q <= 1'b0;
      current_header_q <= 1'b0;
      filled_q <= '0;
      directory_send_q <= 1'b0;
      final_q <= 1'b0;
      wait_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= finish;
      if (finish) wait_q <= 1'b0;

      // Start a walk
      if (start) begin
        walk_q <= 1'b1;
        requested_q <= '0;
        received_q <= '0;
        filled_q <= '0;
        directory_line_q <= cfg_i.meta_addr[ADDR_W-1:LINE_ADDR_LSB];
      end

      // Count requests
      if (state_req_valid_o && state_req_ready_i) requested_q <= requested_q + 1'b1;

      // Place the chain in the directory line
      if (place) begin
        current_valid_q <= 1'b0;
        received_q <= received_q + 1'b1;
        filled_q[entry] <= 1'b1;
        if (line_end) begin
          directory_send_q <= 1'b1;
          final_q <= (received_q == partitions - 1'b1);
        end
      end

      // Hold a new chain, and write the last page's header if it has one
      if (take) begin
        current_valid_q  <= 1'b1;
        current_header_q <= state_rsp_i.has_page;
      end else if (load_last) begin
        current_header_q <= 1'b0;
      end

      // Send the directory line
      if (load_directory) begin
        directory_send_q <= 1'b0;
        filled_q <= '0;
        directory_line_q <= directory_line_q + 1'b1;
        if (final_q) begin
          walk_q <= 1'b0;
          wait_q <= 1'b1;
        end
      end
    end
  end

  // Hold the chain and the directory entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      entries_q <= '0;
    end else begin
      if (take) current_q <= state_rsp_i;
      if (place) entries_q[entry] <= directory_entry;
    end
  end

  // Expand entry flags to byte strobes
  always_comb begin
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      directory_strobe[ENTRY_BYTES*index+:ENTRY_BYTES] = {ENTRY_BYTES{filled_q[index]}};
    end
  end

  // Load the write register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_header_q <= 1'b0;
      out_q <= '0;
    end else if (abort_i) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q  <= load_directory || load_close || load_last;
      out_header_q <= load_close || load_last;
      if (load_directory) begin
        out_q.addr <= {directory_line_q, LINE_ADDR_LSB'(0)};
        out_q.strb <= directory_strobe;
        out_q.data <= LINE_W'(entries_q);
      end else if (load_close) begin
        out_q.addr <= {close_head.page, PAGE_LSB'(0)};
        out_q.strb <= '1;
        out_q.data <= header_line(
            close_head.next, close_head.tuples, close_head.part, 1'b0, cfg_i.page_size
        );
      end else if (load_last) begin
        out_q.addr <= {current_q.state.page, PAGE_LSB'(0)};
        out_q.strb <= '1;
        out_q.data <= header_line(
            '0, current_q.state.page_tuples, PART_W'(received_q), 1'b1, cfg_i.page_size
        );
      end
    end
  end

  assign meta_wr_valid_o = out_valid_q;
  assign meta_wr_o = out_q;

  // Finish once every write has its response
  assign finish = wait_q && !out_valid_q && !close_valid && writes_idle_i;
  assign done_o = done_q;
  assign idle_o = !walk_q && !wait_q && !done_q && !out_valid_q && !close_valid
      && !current_valid_q && !hold_q;

  `LHJ_ASSERT_HANDSHAKE(StateReqStable_A, state_req_valid_o, state_req_ready_i, state_req_part_o,
                        clk_i, (rst_ni && !abort_i))
  `LHJ_ASSERT_HANDSHAKE(MetaWrStable_A, meta_wr_valid_o, meta_wr_ready_i, meta_wr_o, clk_i,
                        (rst_ni && !abort_i))
  `LHJ_ASSERT(ResponseRequested_A, take |-> received_q + NUMBER_W'(current_valid_q) < requested_q)
  `LHJ_ASSERT(NoStartWhileBusy_A, start |-> !walk_q && !wait_q)
  `LHJ_ASSERT(NoResponseWhileIdle_A, state_rsp_valid_i && !drop |-> walk_q)
  `LHJ_ASSERT(OneSource_A, $onehot0({load_directory, load_close, load_last}))
  `LHJ_ASSERT(
      HeaderFullLine_A,
      out_valid_q && out_header_q |-> meta_wr_o.strb == '1 && meta_wr_o.addr[PAGE_LSB-1:0] == '0)
  `LHJ_ASSERT(DirectoryStrobed_A, out_valid_q && !out_header_q |-> meta_wr_o.strb != '0)
  `LHJ_ASSERT(HeaderWithPage_A, load_last |-> current_q.has_page)
  `LHJ_ASSERT(
      CloseOnlyInPass_A,
      close_valid_i |-> phase_i inside {PHASE_SCATTER, PHASE_DRAIN, PHASE_SETTLE, PHASE_ABORT})
  `LHJ_ASSERT(NoCloseInWalk_A, close_valid_i |-> !walk_q && !wait_q)
  `LHJ_ASSERT(CloseCountInRange_A, close_count <= CLOSE_COUNT_W'(CLOSE_DEPTH))
  `LHJ_ASSERT(StrobesContiguous_A,
              directory_send_q |-> filled_q[0] && (filled_q & (filled_q + 1'b1)) == '0)
  `LHJ_ASSERT(DonePulse_A, done_q |=> !done_q)
  `LHJ_ASSERT(HoldOnlyInJob_A, hold_q |-> phase_i != PHASE_IDLE)
  `LHJ_ASSERT_KNOWN(ResponseKnown_A, take && state_rsp_i.has_page, state_rsp_i)
  `LHJ_COVER(LinesHeld_C, hold_q && line_valid_i)
  `LHJ_COVER(CloseQueueHalf_C, 32'(close_count) >= CLOSE_DEPTH / 2)
  `LHJ_COVER(WalkMeetsCloses_C, start && close_valid)

endmodule
