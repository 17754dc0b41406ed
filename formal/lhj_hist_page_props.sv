// Page count queue and directory count properties

`include "lhj_assert.svh"

module lhj_hist_page_props
  import lhj_pkg::*;
#(
    parameter  int unsigned PARTITION_BITS_MAX = PART_BITS_LIMIT,
    parameter  int unsigned TAKE_DEPTH         = 4,
    localparam int unsigned INDEX_W            = PARTITION_BITS_MAX,
    localparam int unsigned TAKE_COUNT_W       = $clog2(TAKE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic meta_enable_i,
    input logic state_req_valid_i,
    input logic [PART_W-1:0] state_req_part_i,
    input page_size_e page_size_i,
    input page_t head_i,

    input logic                            go,
    input logic                            take_o,
    input logic                            need_page,
    input logic         [      PART_W-1:0] head_part,
    input logic         [             3:0] head_tuples,
    input logic                            meta_accept,
    input logic                            meta_room,
    input logic                            meta3_valid_q,
    input page_report_t                    meta_report,
    input logic         [             1:0] line_tuples_log2,
    input logic                            chain_write,
    input logic         [     INDEX_W-1:0] chain_addr,
    input page_chain_t                     chain_wdata,
    input logic                            chain_idle,
    input logic                            count1_valid_q,
    input logic                            count2_valid_q,
    input logic         [TAKE_COUNT_W-1:0] take_count,
    input logic         [ PAGE_LINE_W-1:0] page_lines
);

  localparam int unsigned PAGE_LINES_MIN = (1 << PAGE_LSB) / LINE_BYTES;
  localparam int unsigned PARTS = 1 << PARTITION_BITS_MAX;
  localparam int unsigned TAKE_GAP = 6;
  localparam int unsigned GAP_W = $clog2(TAKE_GAP + 1);

  logic [INDEX_W-1:0] watched;
  logic watched_go;
  logic [CHAIN_PAGES_W-1:0] taken_q;
  logic [CHAIN_PAGES_W-1:0] written_q;
  logic [PAGE_ADDR_W-1:0] first_q;
  logic [PAGE_TUPLES_W-1:0] page_tuples_q;
  logic [INDEX_W-1:0] meta1_index_q;
  logic [INDEX_W-1:0] meta2_index_q;
  logic [INDEX_W-1:0] meta3_index_q;
  logic watched_report;
  logic [LEN_W-1:0] full_lines;
  logic [LEN_W-1:0] derived_tuples;
  logic [PARTS-1:0][GAP_W-1:0] since_take_q;
  logic take_spaced;

  // Pick the partition to shadow
  // The proof lets the solver choose one after each reset, and the simulation
  // shadows partition 0, which every job with tuples in it uses.
`ifdef FORMAL
  logic [INDEX_W-1:0] choice;
  logic [INDEX_W-1:0] watched_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) watched_q <= choice;
  end

  assign watched = watched_q;
`else
  assign watched = '0;
`endif

  // Shadow the takes and the lines of the watched partition
  assign watched_go = go && (head_part[INDEX_W-1:0] == watched);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      written_q <= '0;
      first_q <= '0;
      page_tuples_q <= '0;
    end else if (clear_i) begin
      taken_q <= '0;
      written_q <= '0;
      first_q <= '0;
      page_tuples_q <= '0;
    end else begin
      if (take_o && (head_part[INDEX_W-1:0] == watched)) begin
        taken_q <= taken_q + 1'b1;
        if (taken_q == '0) first_q <= head_i.addr;
      end
      if (chain_write && (chain_addr == watched)) written_q <= written_q + 1'b1;
      if (watched_go) begin
        page_tuples_q <= need_page ? PAGE_TUPLES_W'(head_tuples)
            : page_tuples_q + PAGE_TUPLES_W'(head_tuples);
      end
    end
  end

  // Follow each directory read to its report
  always_ff @(posedge clk_i) begin
    if (meta_accept) meta1_index_q <= state_req_part_i[INDEX_W-1:0];
    meta2_index_q <= meta1_index_q;
    meta3_index_q <= meta2_index_q;
  end

  assign watched_report = meta3_valid_q && (meta3_index_q == watched);

  // Derive the count with a multiply, apart from the shifts of the design
  assign full_lines = (LEN_W'(PAGE_LINES_MIN) << page_size_i) - 1'b1;
  assign derived_tuples = ((LEN_W'(meta_report.state.pages) - 1'b1) * full_lines
      << line_tuples_log2) + LEN_W'(meta_report.state.page_tuples);

  // Count cycles since each partition took a page
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned part = 0; part < PARTS; part++) since_take_q[part] <= '1;
    end else begin
      for (int unsigned part = 0; part < PARTS; part++) begin
        if (clear_i) since_take_q[part] <= '1;
        else if (since_take_q[part] != '1) since_take_q[part] <= since_take_q[part] + 1'b1;
      end
      if (take_o && !clear_i) since_take_q[head_part[INDEX_W-1:0]] <= '0;
    end
  end

  assign take_spaced = !take_o || (since_take_q[head_part[INDEX_W-1:0]] >= GAP_W'(TAKE_GAP));

`ifdef FORMAL
  // Keep the cut page length at 2 or 3 lines, and takes of a partition apart
  // A page of 64 lines or more keeps takes of one partition at least that many cycles apart,
  // because a partition places at most one line a cycle. The proof cuts the length so that
  // later pages come within its depth.
  always_comb begin
    if (rst_ni) begin
      HistPageEnvPageLines_M :
      assume (page_lines == PAGE_LINE_W'(2) || page_lines == PAGE_LINE_W'(3));
      HistPageEnvTakeGap_M : assume (take_spaced);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && $past(rst_ni))
      HistPageEnvPageLinesKept_M : assume (page_lines == $past(page_lines));
  end

  // Check the derived count alone, because its multiply slows the solver
  // The count is formed for every report, so a stale row of the arrays, free at the start of
  // the proof, gives the multiply any page count. A chain holds at least one page.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef LHJ_HIST_PAGE_DERIVED
      PageDerivedCount_A :
      assert (!(meta3_valid_q && meta_report.state.pages != '0)
          || meta_report.state.tuples == derived_tuples);
`elsif LHJ_HIST_PAGE_REACH
      DirectoryHeld_C : cover (state_req_valid_i && meta_enable_i && meta_room && !chain_idle);
      SecondCountWrite_C : cover (chain_write && chain_addr == watched && chain_wdata.pages == 2);
`else
      PageCountWrite_A :
      assert (!(chain_write && (chain_addr == watched)) || (chain_wdata.pages == written_q + 1'b1
          && chain_wdata.first == first_q));
      PageWritesBehind_A : assert (written_q <= taken_q);
      PageWritesDone_A : assert (!chain_idle || written_q == taken_q);
      PageReportHasPage_A : assert (!watched_report || meta_report.has_page == (taken_q != '0));
      PageReportChain_A :
      assert (!(watched_report && meta_report.has_page) || (meta_report.state.pages == CHAIN_W'(taken_q)
          && meta_report.state.first == first_q));
      PageReportTuples_A :
      assert (!(watched_report && meta_report.has_page)
          || meta_report.state.page_tuples == page_tuples_q);
`endif
    end
  end
`else
  `LHJ_ASSERT(HistPageEnvTakeGap_M, take_spaced)
  `LHJ_ASSERT(
      PageCountWrite_A,
      chain_write && chain_addr == watched |-> chain_wdata.pages == written_q + 1'b1 && chain_wdata.first == first_q)
  `LHJ_ASSERT(PageWritesBehind_A, written_q <= taken_q)
  `LHJ_ASSERT(PageWritesDone_A, chain_idle |-> written_q == taken_q)
  `LHJ_ASSERT(PageReportHasPage_A, watched_report |-> meta_report.has_page == (taken_q != '0))
  `LHJ_ASSERT(
      PageReportChain_A,
      watched_report && meta_report.has_page |-> meta_report.state.pages == CHAIN_W'(taken_q) && meta_report.state.first == first_q)
  `LHJ_ASSERT(
      PageReportTuples_A,
      watched_report && meta_report.has_page |-> meta_report.state.page_tuples == page_tuples_q)
  `LHJ_ASSERT(
      PageDerivedCount_A,
      meta3_valid_q && meta_report.state.pages != '0 |-> meta_report.state.tuples == derived_tuples)
  `LHJ_COVER(TakeQueueFull_C, take_count == TAKE_COUNT_W'(TAKE_DEPTH))
  `LHJ_COVER(ClearWithTakes_C, clear_i && (take_count != '0 || count1_valid_q || count2_valid_q))
  `LHJ_COVER(DirectoryHeld_C, state_req_valid_i && meta_enable_i && meta_room && !chain_idle)
`endif

endmodule

bind lhj_hist_page lhj_hist_page_props #(
    .PARTITION_BITS_MAX(PARTITION_BITS_MAX),
    .TAKE_DEPTH        (TAKE_DEPTH)
) u_hist_page_props (.*);

`ifdef FORMAL

// Flush, meta, the ring and the phase as the top level drives them
// Lines of one partition are full except its last line of the job, and the
// ring head, its size and the ready inputs are free.
module lhj_hist_page_formal
  import lhj_pkg::*;
#(
    parameter int unsigned PARTITION_BITS_MAX = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic                   drop_i,
    input logic                   addr_enable_i,
    input logic                   meta_enable_i,
    input logic      [       2:0] page_size_i,
    input logic      [       1:0] tuple_size_i,
    input logic                   addr_req_valid_i,
    input addr_req_t              addr_req_i,
    input logic                   addr_rsp_ready_i,
    input logic                   state_req_valid_i,
    input logic      [PART_W-1:0] state_req_part_i,
    input logic                   state_rsp_ready_i,
    input logic                   head_valid_i,
    input page_t                  head_i,
    input logic                   close_ready_i
);

  localparam int unsigned PARTS = 1 << PARTITION_BITS_MAX;

  logic started_q = 1'b0;
  logic addr_req_ready;
  logic [PARTS-1:0] ended_q;
  logic meta_seen_q;
  logic [3:0] lines_owed_q;
  logic addr_rsp_valid;
  logic [1:0] line_tuples_log2;
  logic full_line;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  assign line_tuples_log2 = 2'(SLOT_W) - tuple_log2_lanes(tuple_size_e'(tuple_size_i));
  assign full_line = (32'(addr_req_i.tuples) == (1 << line_tuples_log2));

  // Mark partitions that sent their last line, the lines owed an address and the directory walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= '0;
      meta_seen_q <= 1'b0;
      lines_owed_q <= '0;
    end else if (clear_i) begin
      ended_q <= '0;
      meta_seen_q <= 1'b0;
      lines_owed_q <= '0;
    end else begin
      lines_owed_q <= lines_owed_q + 4'(addr_req_valid_i && addr_enable_i && addr_req_ready)
          - 4'(addr_rsp_valid && addr_rsp_ready_i);
      if (addr_req_valid_i && addr_req_ready && !drop_i && !full_line) begin
        ended_q[addr_req_i.part[PARTITION_BITS_MAX-1:0]] <= 1'b1;
      end
      if (meta_enable_i) meta_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      HistPageEnvPhase_M :
      assume (!(addr_enable_i && (meta_enable_i || meta_seen_q)) && !(drop_i && (addr_enable_i
          || meta_enable_i)));
      HistPageEnvLinesDone_M : assume (!meta_enable_i || lines_owed_q == '0);
      HistPageEnvConfig_M : assume (page_size_i <= 3'(PAGE_64K) && tuple_size_i <= 2'd3);
      HistPageEnvPart_M : assume (32'(addr_req_i.part) < PARTS && 32'(state_req_part_i) < PARTS);
      HistPageEnvTuples_M :
      assume (addr_req_i.tuples != '0 && 32'(addr_req_i.tuples) <= (1 << line_tuples_log2));
      HistPageEnvLastLine_M :
      assume (!addr_req_valid_i || !ended_q[addr_req_i.part[PARTITION_BITS_MAX-1:0]]);
    end
  end

  // Keep the job settings over a run
  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni && $past(rst_ni)) begin
      HistPageEnvStable_M :
      assume (page_size_i == $past(page_size_i) && tuple_size_i == $past(tuple_size_i));
    end
  end

  lhj_hist_page #(
      .PARTITION_BITS_MAX(PARTITION_BITS_MAX),
      .RSP_DEPTH         (2),
      .STATE_DEPTH       (2)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .drop_i           (drop_i),
      .addr_enable_i    (addr_enable_i),
      .meta_enable_i    (meta_enable_i),
      .page_size_i      (page_size_e'(page_size_i)),
      .tuple_size_i     (tuple_size_e'(tuple_size_i)),
      .addr_req_valid_i (addr_req_valid_i),
      .addr_req_ready_o (addr_req_ready),
      .addr_req_i       (addr_req_i),
      .addr_rsp_valid_o (addr_rsp_valid),
      .addr_rsp_ready_i (addr_rsp_ready_i),
      .addr_rsp_o       (),
      .state_req_valid_i(state_req_valid_i),
      .state_req_ready_o(),
      .state_req_part_i (state_req_part_i),
      .state_rsp_valid_o(),
      .state_rsp_ready_i(state_rsp_ready_i),
      .state_rsp_o      (),
      .head_valid_i     (head_valid_i),
      .head_i           (head_i),
      .take_o           (),
      .close_valid_o    (),
      .close_ready_i    (close_ready_i),
      .close_o          (),
      .mismatch_o       (),
      .idle_o           ()
  );

endmodule

`endif
