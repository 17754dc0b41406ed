// Page chains and line addresses

`include "lhj_assert.svh"

module lhj_hist_page
  import lhj_pkg::*;
#(
    parameter int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT,
    parameter int unsigned RSP_DEPTH = 8,
    parameter int unsigned STATE_DEPTH = 4,
    parameter int unsigned TAKE_DEPTH = 4
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        clear_i,
    input logic        drop_i,
    input logic        addr_enable_i,
    input logic        meta_enable_i,
    input page_size_e  page_size_i,
    input tuple_size_e tuple_size_i,

    // Line address requests
    input  logic                   addr_req_valid_i,
    output logic                   addr_req_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // Every paged line starts at slot 0, so the head flag is ignored.
    input  addr_req_t              addr_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   addr_rsp_valid_o,
    input  logic                   addr_rsp_ready_i,
    output logic      [ADDR_W-1:0] addr_rsp_o,

    // Page chain reads for meta
    input  logic                      state_req_valid_i,
    output logic                      state_req_ready_o,
    input  logic         [PART_W-1:0] state_req_part_i,
    output logic                      state_rsp_valid_o,
    input  logic                      state_rsp_ready_i,
    output page_report_t              state_rsp_o,

    // Head of the free-page ring
    input  logic  head_valid_i,
    input  page_t head_i,
    output logic  take_o,

    // Closed pages
    output logic        close_valid_o,
    input  logic        close_ready_i,
    output page_close_t close_o,

    output logic mismatch_o,
    output logic idle_o
);

  localparam int unsigned PARTS = 1 << PARTITION_BITS_MAX;
  localparam int unsigned INDEX_W = PARTITION_BITS_MAX;
  localparam int unsigned WINDOW = 4;
  localparam int unsigned SLOT_INDEX_W = $clog2(WINDOW);
  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW + 1);
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned STATE_COUNT_W = $clog2(STATE_DEPTH + 1);
  localparam int unsigned LINE_INDEX_W = ADDR_W - LINE_ADDR_LSB;
  localparam int unsigned PAGE_LINES_MIN = (1 << PAGE_LSB) / LINE_BYTES;
  localparam int unsigned TUPLES_W = 4;
  localparam int unsigned TAKE_COUNT_W = $clog2(TAKE_DEPTH + 1);
  localparam int unsigned PAGE_LINES_MIN_W = $clog2(PAGE_LINES_MIN);

  typedef logic [SLOT_INDEX_W-1:0] slot_t;

  // Requests waiting for their page chain, oldest at the head
  logic         [        WINDOW-1:0]               slot_valid_q;
  logic         [        WINDOW-1:0]               slot_landed_q;
  logic         [        WINDOW-1:0]               slot_forwarded_q;
  logic         [        WINDOW-1:0]               slot_has_page_q;
  logic         [        WINDOW-1:0][  PART_W-1:0] slot_part_q;
  logic         [        WINDOW-1:0][TUPLES_W-1:0] slot_tuples_q;
  page_line_t                                      slot_state_q       [WINDOW];
  slot_t                                           head_q;
  slot_t                                           tail_q;
  logic         [WINDOW_COUNT_W-1:0]               count_q;

  // Chain reads in flight
  logic                                            read1_valid_q;
  slot_t                                           read1_slot_q;
  logic         [       INDEX_W-1:0]               read1_index_q;
  logic                                            read2_valid_q;
  slot_t                                           read2_slot_q;
  logic         [       INDEX_W-1:0]               read2_index_q;

  // Chain written back one cycle after its update
  logic                                            write_valid_q;
  logic         [        PART_W-1:0]               write_part_q;
  page_line_t                                      write_state_q;

  // Address stage
  logic                                            out_valid_q;
  logic         [   PAGE_ADDR_W-1:0]               out_page_q;
  logic         [   PAGE_LINE_W-1:0]               out_line_q;
  logic         [  LINE_INDEX_W-1:0]               out_line_index;

  // Meta reads
  logic                                            meta1_valid_q;
  logic                                            meta2_valid_q;
  logic                                            meta3_valid_q;
  logic         [       INDEX_W-1:0]               meta1_index_q;
  logic         [       INDEX_W-1:0]               meta2_index_q;
  logic         [ STATE_COUNT_W-1:0]               meta_outstanding_q;
  logic         [ CHAIN_PAGES_W-1:0]               meta_pages_before;
  logic         [         LEN_W-1:0]               meta_full_lines;
  logic                                            meta3_has_page_q;
  page_line_t                                      meta3_line_q;
  page_chain_t                                     meta3_chain_q;
  logic         [         LEN_W-1:0]               meta3_full_lines_q;
  page_report_t                                    meta_report;
  logic                                            meta_room;
  logic         [ STATE_COUNT_W-1:0]               meta_rsp_count;

  logic         [         PARTS-1:0]               has_page_q;

  // Head slot
  logic                                            accept;
  logic                                            meta_accept;
  logic                                            line_read;
  logic                                            meta_read;
  logic                                            head_ready;
  logic         [        PART_W-1:0]               head_part;
  logic         [      TUPLES_W-1:0]               head_tuples;
  logic                                            head_has_page;
  page_line_t                                      head_state;
  logic         [   PAGE_LINE_W-1:0]               page_lines;
  logic                                            need_page;
  logic                                            usable;
  logic                                            closes;
  logic                                            rsp_room;
  logic                                            go;
  page_line_t                                      next_state;
  logic         [   PAGE_ADDR_W-1:0]               line_page;
  logic         [   PAGE_LINE_W-1:0]               line_number;
  logic         [        WINDOW-1:0]               forward_hit;
  logic                                            incoming_forward;
  page_line_t                                      incoming_state;
  logic         [               1:0]               line_tuples_log2;
  logic         [ PAGE_TUPLES_W-1:0]               full_page_tuples;

  // Page takes waiting for the chain array
  page_take_t                                      take_in;
  page_take_t                                      take_head;
  logic                                            take_room;
  logic                                            take_valid;
  logic                                            take_pop;
  logic         [  TAKE_COUNT_W-1:0]               take_count;

  // Page counts read for their increment
  logic                                            count1_valid_q;
  logic         [       INDEX_W-1:0]               count1_index_q;
  logic                                            count2_valid_q;
  logic         [       INDEX_W-1:0]               count2_index_q;
  logic                                            chain_idle;

  // RAM ports and queues
  logic                                            ram_read;
  logic         [       INDEX_W-1:0]               ram_raddr;
  page_line_t                                      ram_rdata;
  logic                                            chain_req;
  logic                                            chain_write;
  logic         [       INDEX_W-1:0]               chain_addr;
  page_chain_t                                     chain_wdata;
  page_chain_t                                     chain_rdata;
  logic                                            rsp_ready;
  logic         [   RSP_COUNT_W-1:0]               rsp_count;
  logic                                            mismatch_q;

  // Take a request while the window has a free slot
  assign addr_req_ready_o = drop_i || (addr_enable_i && (count_q != WINDOW_COUNT_W'(WINDOW)));
  assign line_read = addr_req_valid_i && addr_enable_i && (count_q != WINDOW_COUNT_W'(WINDOW));
  assign accept = line_read && !clear_i;

  // Take a meta read while its response has a place
  assign meta_room = (meta_outstanding_q != STATE_COUNT_W'(STATE_DEPTH));
  assign state_req_ready_o = drop_i || (meta_enable_i && meta_room && chain_idle);
  assign meta_read = state_req_valid_i && meta_enable_i && meta_room && chain_idle;
  assign meta_accept = meta_read && !clear_i;

  // Read the page of each new request
  // The RAM reads leave out the clear, which an error response raises late in the cycle, and the
  // address follows the phase. A read in a clear cycle is harmless, because the clear drops it.
  assign ram_read = line_read || meta_read;
  assign ram_raddr = meta_enable_i ? state_req_part_i[INDEX_W-1:0] : addr_req_i.part[INDEX_W-1:0];

  lhj_ram_1r1w #(
      .WIDTH($bits(page_line_t)),
      .DEPTH(PARTS)
  ) u_lines (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (ram_read),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .write_i(write_valid_q),
      .waddr_i(write_part_q[INDEX_W-1:0]),
      .wmask_i(1'b1),
      .wdata_i(write_state_q)
  );

  // Select the head slot
  assign head_part = slot_part_q[head_q];
  assign head_tuples = slot_tuples_q[head_q];
  assign head_has_page = slot_has_page_q[head_q];
  assign head_state = slot_state_q[head_q];
  assign head_ready = slot_valid_q[head_q] && slot_landed_q[head_q];

  // Decide whether the head needs a page and whether the ring can give one
  assign page_lines = PAGE_LINE_W'(PAGE_LINES_MIN) << page_size_i;
  assign need_page = !head_has_page || (head_state.line == page_lines);
  assign usable = head_valid_i && (head_i.size == page_size_i);
  assign closes = need_page && head_has_page;
  assign rsp_room = (32'(rsp_count) + 32'(out_valid_q)) < RSP_DEPTH;
  assign go = head_ready && (!need_page || (usable && take_room)) && (!closes || close_ready_i)
      && rsp_room && !clear_i;
  assign take_o = go && need_page;

  // Place the line and update the page
  always_comb begin
    next_state  = head_state;
    line_page   = head_state.page;
    line_number = head_state.line;
    if (need_page) begin
      line_page = head_i.addr;
      line_number = PAGE_LINE_W'(1);
      next_state.page = head_i.addr;
      next_state.line = PAGE_LINE_W'(2);
      next_state.page_tuples = PAGE_TUPLES_W'(head_tuples);
    end else begin
      next_state.line = head_state.line + 1'b1;
      next_state.page_tuples = head_state.page_tuples + PAGE_TUPLES_W'(head_tuples);
    end
  end

  // Count tuples in a full page
  assign line_tuples_log2 = 2'(SLOT_W) - tuple_log2_lanes(tuple_size_i);
  assign full_page_tuples = PAGE_TUPLES_W'(page_lines - 1'b1) << line_tuples_log2;

  // Send the full page to meta with the page that follows it
  assign close_valid_o = go && closes;
  assign close_o.page = head_state.page;
  assign close_o.next = head_i.addr;
  assign close_o.tuples = head_state.page_tuples;
  assign close_o.part = head_part;

  // Hand the update to younger slots of the same partition
  always_comb begin
    for (int unsigned slot = 0; slot < WINDOW; slot++) begin
      forward_hit[slot] = go && slot_valid_q[slot] && (slot_t'(slot) != head_q)
          && (slot_part_q[slot] == head_part);
    end
  end

  // Forward to a new request the update of this cycle, or the write the RAM has not yet taken
  always_comb begin
    incoming_forward = 1'b0;
    incoming_state   = write_state_q;
    if (go && head_part == addr_req_i.part) begin
      incoming_forward = 1'b1;
      incoming_state   = next_state;
    end else if (write_valid_q && write_part_q == addr_req_i.part) begin
      incoming_forward = 1'b1;
    end
  end

  // Track slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_landed_q <= '0;
      slot_forwarded_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      read1_valid_q <= 1'b0;
      read2_valid_q <= 1'b0;
    end else if (clear_i) begin
      slot_valid_q <= '0;
      slot_landed_q <= '0;
      slot_forwarded_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      read1_valid_q <= 1'b0;
      read2_valid_q <= 1'b0;
    end else begin
      read1_valid_q <= accept;
      read2_valid_q <= read1_valid_q;
      count_q <= count_q + WINDOW_COUNT_W'(accept) - WINDOW_COUNT_W'(go);

      // Retire the head
      if (go) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end

      // Mark the read data of a slot
      if (read2_valid_q) slot_landed_q[read2_slot_q] <= 1'b1;

      // Mark slots that took an update
      slot_forwarded_q <= slot_forwarded_q | forward_hit;

      // Open a slot
      if (accept) begin
        slot_valid_q[tail_q] <= 1'b1;
        slot_landed_q[tail_q] <= 1'b0;
        slot_forwarded_q[tail_q] <= incoming_forward;
        tail_q <= tail_q + 1'b1;
      end
    end
  end

  // Load slot contents, letting an update win over read data of the same cycle
  always_ff @(posedge clk_i) begin
    if (accept) begin
      read1_slot_q  <= tail_q;
      read1_index_q <= addr_req_i.part[INDEX_W-1:0];
    end
    read2_slot_q  <= read1_slot_q;
    read2_index_q <= read1_index_q;

    if (read2_valid_q && !slot_forwarded_q[read2_slot_q]) begin
      slot_state_q[read2_slot_q] <= ram_rdata;
      slot_has_page_q[read2_slot_q] <= has_page_q[read2_index_q];
    end

    for (int unsigned slot = 0; slot < WINDOW; slot++) begin
      if (forward_hit[slot]) begin
        slot_state_q[slot] <= next_state;
        slot_has_page_q[slot] <= 1'b1;
      end
    end

    if (accept) begin
      slot_part_q[tail_q] <= addr_req_i.part;
      slot_tuples_q[tail_q] <= addr_req_i.tuples;
      slot_state_q[tail_q] <= incoming_state;
      slot_has_page_q[tail_q] <= incoming_forward;
    end
  end

  // Mark partitions with a page, and forget them for every new job and abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_page_q <= '0;
    end else if (clear_i) begin
      has_page_q <= '0;
    end else if (go) begin
      has_page_q[head_part[INDEX_W-1:0]] <= 1'b1;
    end
  end

  // Write the chain back and keep it for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
      mismatch_q    <= 1'b0;
    end else if (clear_i) begin
      write_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
      mismatch_q    <= 1'b0;
    end else begin
      write_valid_q <= go;
      out_valid_q   <= go;
      mismatch_q    <= head_ready && need_page && head_valid_i && (head_i.size != page_size_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      write_part_q  <= head_part;
      write_state_q <= next_state;
      out_page_q    <= line_page;
      out_line_q    <= line_number;
    end
  end

  // Queue every page take for the chain array
  assign take_in.part  = head_part;
  assign take_in.first = !head_has_page;
  assign take_in.page  = head_i.addr;

  lhj_fifo #(
      .data_t(page_take_t),
      .DEPTH (TAKE_DEPTH)
  ) u_takes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (take_o),
      .in_ready_o (take_room),
      .in_data_i  (take_in),
      .out_valid_o(take_valid),
      .out_ready_i(take_pop),
      .out_data_o (take_head),
      .count_o    (take_count)
  );

  // Share the chain port between page counts and meta
  // A page count is read and written back two cycles later, and the write goes ahead of the next
  // take. A partition takes pages at least a page of lines apart, so no read meets a count of
  // its own partition in flight. Meta reads only once every take is written.
  always_comb begin
    take_pop    = 1'b0;
    chain_req   = 1'b0;
    chain_write = 1'b0;
    chain_addr  = state_req_part_i[INDEX_W-1:0];
    chain_wdata = chain_rdata;
    chain_wdata.pages = chain_rdata.pages + 1'b1;
    if (count2_valid_q) begin
      chain_req   = 1'b1;
      chain_write = 1'b1;
      chain_addr  = count2_index_q;
    end else if (take_valid) begin
      take_pop   = 1'b1;
      chain_req  = 1'b1;
      chain_addr = take_head.part[INDEX_W-1:0];
      if (take_head.first) begin
        chain_write = 1'b1;
        chain_wdata.first = take_head.page;
        chain_wdata.pages = CHAIN_PAGES_W'(1);
      end
    end else if (meta_read) begin
      chain_req = 1'b1;
    end
  end

  assign chain_idle = (take_count == '0) && !count1_valid_q && !count2_valid_q;

  lhj_ram_1p #(
      .WIDTH  ($bits(page_chain_t)),
      .DEPTH  (PARTS),
      .GRANULE($bits(page_chain_t))
  ) u_chains (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (chain_req),
      .write_i(chain_write),
      .addr_i (chain_addr),
      .wmask_i(1'b1),
      .wdata_i(chain_wdata),
      .rdata_o(chain_rdata)
  );

  // Track page counts between read and write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count1_valid_q <= 1'b0;
      count2_valid_q <= 1'b0;
    end else if (clear_i) begin
      count1_valid_q <= 1'b0;
      count2_valid_q <= 1'b0;
    end else begin
      count1_valid_q <= take_pop && !take_head.first;
      count2_valid_q <= count1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_pop) count1_index_q <= take_head.part[INDEX_W-1:0];
    count2_index_q <= count1_index_q;
  end

  // Add the line to the page address
  assign out_line_index = {out_page_q, (PAGE_LSB - LINE_ADDR_LSB)'(0)} + LINE_INDEX_W'(out_line_q);

  lhj_fifo #(
      .data_t(logic [LINE_INDEX_W-1:0]),
      .DEPTH (RSP_DEPTH)
  ) u_responses (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (out_valid_q),
      .in_ready_o (rsp_ready),
      .in_data_i  (out_line_index),
      .out_valid_o(addr_rsp_valid_o),
      .out_ready_i(addr_rsp_ready_i),
      .out_data_o (addr_rsp_o[ADDR_W-1:LINE_ADDR_LSB]),
      .count_o    (rsp_count)
  );

  assign addr_rsp_o[LINE_ADDR_LSB-1:0] = '0;

  // Read chains for meta
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta1_valid_q <= 1'b0;
      meta2_valid_q <= 1'b0;
      meta3_valid_q <= 1'b0;
      meta_outstanding_q <= '0;
    end else if (clear_i) begin
      meta1_valid_q <= 1'b0;
      meta2_valid_q <= 1'b0;
      meta3_valid_q <= 1'b0;
      meta_outstanding_q <= '0;
    end else begin
      meta1_valid_q <= meta_accept;
      meta2_valid_q <= meta1_valid_q;
      meta3_valid_q <= meta2_valid_q;
      meta_outstanding_q <= meta_outstanding_q + STATE_COUNT_W'(meta_accept)
          - STATE_COUNT_W'(state_rsp_valid_o && state_rsp_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_accept) meta1_index_q <= state_req_part_i[INDEX_W-1:0];
    meta2_index_q <= meta1_index_q;
  end

  // Count the tuples of the full pages
  // Every page of a chain but the last holds exactly a full page of tuples.
  assign meta_pages_before = chain_rdata.pages - 1'b1;
  assign meta_full_lines = ((LEN_W'(meta_pages_before) << PAGE_LINES_MIN_W) << page_size_i)
      - LEN_W'(meta_pages_before);

  always_ff @(posedge clk_i) begin
    if (meta2_valid_q) begin
      meta3_has_page_q   <= has_page_q[meta2_index_q];
      meta3_line_q       <= ram_rdata;
      meta3_chain_q      <= chain_rdata;
      meta3_full_lines_q <= meta_full_lines;
    end
  end

  // Add the tuples of the last page
  assign meta_report.has_page = meta3_has_page_q;
  assign meta_report.state.page = meta3_line_q.page;
  assign meta_report.state.line = meta3_line_q.line;
  assign meta_report.state.first = meta3_chain_q.first;
  assign meta_report.state.pages = CHAIN_W'(meta3_chain_q.pages);
  assign meta_report.state.page_tuples = meta3_line_q.page_tuples;
  assign meta_report.state.tuples = (meta3_full_lines_q << line_tuples_log2)
      + LEN_W'(meta3_line_q.page_tuples);

  lhj_fifo #(
      .data_t(page_report_t),
      .DEPTH (STATE_DEPTH)
  ) u_reports (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (meta3_valid_q),
      .in_ready_o (),
      .in_data_i  (meta_report),
      .out_valid_o(state_rsp_valid_o),
      .out_ready_i(state_rsp_ready_i),
      .out_data_o (state_rsp_o),
      .count_o    (meta_rsp_count)
  );

  assign mismatch_o = mismatch_q;
  assign idle_o = (count_q == '0) && !write_valid_q && !out_valid_q && (rsp_count == '0)
      && chain_idle && !meta1_valid_q && !meta2_valid_q && !meta3_valid_q
      && (meta_outstanding_q == '0);

  // Handshakes
  `LHJ_ASSERT_HANDSHAKE(AddrRspStable_A, addr_rsp_valid_o, addr_rsp_ready_i, addr_rsp_o, clk_i,
                        (rst_ni && !clear_i))
  `LHJ_ASSERT_HANDSHAKE(StateRspStable_A, state_rsp_valid_o, state_rsp_ready_i, state_rsp_o, clk_i,
                        (rst_ni && !clear_i))

  // Window
  `LHJ_ASSERT(WindowInRange_A, count_q <= WINDOW_COUNT_W'(WINDOW))
  `LHJ_ASSERT(WindowMatches_A, 32'(count_q) == $countones(slot_valid_q))
  `LHJ_ASSERT(HeadValidWhenBusy_A, count_q != '0 |-> slot_valid_q[head_q])
  `LHJ_ASSERT(LandOnOpenSlot_A,
              read2_valid_q |-> slot_valid_q[read2_slot_q] && !slot_landed_q[read2_slot_q])
  `LHJ_ASSERT(ResponseRoom_A, out_valid_q |-> rsp_ready)
  `LHJ_ASSERT(MetaRoom_A, meta3_valid_q |-> 32'(meta_rsp_count) < STATE_DEPTH)
  `LHJ_ASSERT(OneReader_A, !(line_read && meta_read))
  `LHJ_ASSERT(MetaAfterLines_A, meta_accept |-> count_q == '0 && !write_valid_q)

  // Pages
  `LHJ_ASSERT(TakeFromRing_A, take_o |-> head_valid_i)
  `LHJ_ASSERT(TakeQueued_A, take_o |-> take_room)
  `LHJ_ASSERT(TakeSameSize_A, take_o |-> head_i.size == page_size_i)
  `LHJ_ASSERT(CloseAccepted_A, close_valid_o |-> close_ready_i)
  `LHJ_ASSERT(LineInPage_A,
              go && !need_page |-> head_state.line != '0 && head_state.line < page_lines)
  `LHJ_ASSERT(PageNotOverfilled_A, go |-> next_state.line <= page_lines)
  `LHJ_ASSERT(TuplesFitLine_A,
              accept |-> 32'(addr_req_i.tuples) <= SLOTS && addr_req_i.tuples != '0)
  `LHJ_ASSERT(PageSizeValid_A, addr_enable_i |-> page_size_i <= PAGE_64K)
  `LHJ_ASSERT(HasPageAgrees_A, head_ready |-> head_has_page == has_page_q[head_part[INDEX_W-1:0]])
  `LHJ_ASSERT(ClosedPageFull_A, close_valid_o |-> close_o.tuples == full_page_tuples)

  // Chain array
  `LHJ_ASSERT(
      CountNotInFlight_A,
      take_pop |-> !(count1_valid_q && count1_index_q == take_head.part[INDEX_W-1:0]) && !(count2_valid_q && count2_index_q == take_head.part[INDEX_W-1:0]))
  `LHJ_ASSERT(CountAfterFirst_A,
              count2_valid_q |-> chain_rdata.pages != '0 && chain_rdata.pages != '1)
  `LHJ_ASSERT(MetaAfterTakes_A, meta_accept |-> chain_idle && !chain_write)
  `LHJ_ASSERT(TakeOnlyForLines_A, take_valid |-> !meta1_valid_q && !meta2_valid_q)
  `LHJ_ASSERT_KNOWN(HeadStateKnown_A, go && head_has_page, head_state)
  `LHJ_ASSERT_KNOWN(ReportKnown_A, state_rsp_valid_o && state_rsp_o.has_page, state_rsp_o.state)
  `LHJ_COVER(SamePartitionBackToBack_C, accept && go && head_part == addr_req_i.part)
  `LHJ_COVER(ForwardFromWrite_C,
             accept && incoming_forward && !(go && head_part == addr_req_i.part))
  `LHJ_COVER(WaitOnMismatch_C, mismatch_q)
  `LHJ_COVER(WaitOnEmptyRing_C, head_ready && need_page && !head_valid_i)

endmodule
