// Closed-page queue and walk order properties

`include "lhj_assert.svh"

module lhj_meta_page_props
  import lhj_pkg::*;
#(
    parameter  int unsigned CLOSE_DEPTH   = 16,
    parameter  int unsigned CLOSE_BOUND   = 8,
    localparam int unsigned CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     abort_i,
    input logic                     done_o,
    input logic                     close_valid_i,
    input logic                     close_ready_o,
    input logic [CLOSE_COUNT_W-1:0] close_count,

    input logic         start,
    input logic         place,
    input page_report_t current_q,
    input logic         close_valid,
    input logic         load_directory,
    input logic         out_valid_q
);

  logic line_chain_q;
  logic met_q;

  // Mark a directory line that lists a chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_chain_q <= 1'b0;
    end else if (abort_i || start || load_directory) begin
      line_chain_q <= 1'b0;
    end else if (place && current_q.has_page) begin
      line_chain_q <= 1'b1;
    end
  end

  // Remember a walk that started with closed-page headers waiting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      met_q <= 1'b0;
    end else if (abort_i) begin
      met_q <= 1'b0;
    end else if (start) begin
      met_q <= close_valid;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef LHJ_META_PAGE_WALK
`ifdef LHJ_META_PAGE_REACH
      WalkChainAfterWait_C : cover (load_directory && line_chain_q && met_q);
`else
      MetaPageChainAfterCloses_A : assert (!(place && current_q.has_page) || !close_valid);
      MetaPageDirectoryAfterCloses_A : assert (!(load_directory && line_chain_q) || !close_valid);
      MetaPageDoneAfterCloses_A : assert (!done_o || (!close_valid && !out_valid_q));
`endif
`else
      CloseNeverRefused_A : assert (!close_valid_i || close_ready_o);
      CloseQueueBound_A : assert (32'(close_count) <= CLOSE_BOUND);
`ifdef LHJ_META_PAGE_REACH
      CloseQueueHalf_C : cover (32'(close_count) >= CLOSE_DEPTH / 2);
`endif
`endif
    end
  end
`else
  `LHJ_ASSERT(CloseNeverRefused_A, close_valid_i |-> close_ready_o)
  `LHJ_ASSERT(CloseQueueBound_A, 32'(close_count) <= CLOSE_BOUND)
  `LHJ_ASSERT(MetaPageChainAfterCloses_A, place && current_q.has_page |-> !close_valid)
  `LHJ_ASSERT(MetaPageDirectoryAfterCloses_A, load_directory && line_chain_q |-> !close_valid)
  `LHJ_ASSERT(MetaPageDoneAfterCloses_A, done_o |-> !close_valid && !out_valid_q)
  `LHJ_COVER(WalkChainAfterWait_C, load_directory && line_chain_q && met_q)
`endif

endmodule

bind lhj_meta_page lhj_meta_page_props #(.CLOSE_DEPTH(CLOSE_DEPTH)) u_meta_page_props (.*);

`ifdef FORMAL

// Flush and hist as the top level connects them
// Flush holds at most eight staged entries, lines and page writes together. A line enters only
// while the hold is low and flush has room. A page write enters only while flush has room and no
// line is presented. Hist closes at most one page for each staged line, at any time after the line
// entered, and flush may end any number of staged entries that have their address, in any order.
module lhj_meta_page_formal
  import lhj_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              fill_valid_i,
    input logic              go_i,
    input logic              closes_i,
    input logic        [3:0] retire_lines_i,
    input logic        [3:0] retire_page_writes_i,
    input page_close_t       close_i,
    input logic        [2:0] page_size_i
);

  localparam int unsigned STAGE_DEPTH = 8;
  localparam int unsigned STAGE_COUNT_W = 5;

  logic     [STAGE_COUNT_W-1:0] waiting_q;
  logic     [STAGE_COUNT_W-1:0] addressed_q;
  logic     [STAGE_COUNT_W-1:0] page_writes_q;
  logic     [STAGE_COUNT_W-1:0] staged;
  logic                         stalled_q;
  logic                         started_q = 1'b0;

  job_cfg_t                     cfg;
  logic                         hold;
  logic                         flush_ready;
  logic                         presented;
  logic                         line_fire;
  logic                         write_valid;
  logic                         write_ready;
  logic                         write_fire;
  logic                         go;
  logic                         close_valid;
  logic     [STAGE_COUNT_W-1:0] retire_lines;
  logic     [STAGE_COUNT_W-1:0] retire_page_writes;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  always_comb begin
    cfg = '0;
    cfg.page_size = page_size_e'(page_size_i);
  end

  assign staged = waiting_q + addressed_q + page_writes_q;
  assign flush_ready = staged < STAGE_COUNT_W'(STAGE_DEPTH);
  assign presented = fill_valid_i && !hold;
  assign line_fire = presented && flush_ready;
  assign write_ready = flush_ready && !presented;
  assign write_fire = write_valid && write_ready;
  assign go = go_i && (waiting_q != '0);
  assign close_valid = go && closes_i;
  assign retire_lines = (STAGE_COUNT_W'(retire_lines_i) > addressed_q) ? addressed_q
      : STAGE_COUNT_W'(retire_lines_i);
  assign retire_page_writes = (STAGE_COUNT_W'(retire_page_writes_i) > page_writes_q) ? page_writes_q
      : STAGE_COUNT_W'(retire_page_writes_i);

  // Count staged entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      addressed_q <= '0;
      page_writes_q <= '0;
      stalled_q <= 1'b0;
    end else begin
      waiting_q <= waiting_q + STAGE_COUNT_W'(line_fire) - STAGE_COUNT_W'(go);
      addressed_q <= addressed_q + STAGE_COUNT_W'(go) - retire_lines;
      page_writes_q <= page_writes_q + STAGE_COUNT_W'(write_fire) - retire_page_writes;
      stalled_q <= fill_valid_i && !(flush_ready && !hold);
    end
  end

  // Fill keeps a line valid until it is taken
  always_comb begin
    if (started_q && rst_ni && stalled_q) MetaPageEnvLineKept_M : assume (fill_valid_i);
  end

  lhj_meta_page u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .phase_i          (PHASE_SCATTER),
      .phase_start_i    (1'b0),
      .abort_i          (1'b0),
      .done_o           (),
      .idle_o           (),
      .state_req_valid_o(),
      .state_req_ready_i(1'b0),
      .state_req_part_o (),
      .state_rsp_valid_i(1'b0),
      .state_rsp_ready_o(),
      .state_rsp_i      ('0),
      .close_valid_i    (close_valid),
      .close_ready_o    (),
      .close_i          (close_i),
      .line_valid_i     (fill_valid_i),
      .line_ready_i     (flush_ready),
      .hold_lines_o     (hold),
      .meta_wr_valid_o  (write_valid),
      .meta_wr_ready_i  (write_ready),
      .meta_wr_o        (),
      .writes_idle_i    (staged == '0)
  );

  // Flush never holds more than its staging ring
  always_ff @(posedge clk_i) begin
    if (rst_ni) FlushStageBound_A : assert (staged <= STAGE_COUNT_W'(STAGE_DEPTH));
  end

endmodule

// Hist and the sequencer around the directory walk
// Hist closes pages in the pass phase only, while the queue has room, and answers each directory
// read once, in order, holding a response until meta takes it. The walk starts in the first cycle
// of the metadata phase. An abort may come at any time and moves to the abort phase. The close
// and chain data, the request and write backpressure and the write status of flush are free.
module lhj_meta_page_walk_formal
  import lhj_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      close_valid_i,
    input page_close_t               close_i,
    input logic                      meta_i,
    input logic                      abort_i,
    input logic                      state_req_ready_i,
    input logic                      state_rsp_valid_i,
    input page_report_t              state_rsp_i,
    input logic                      meta_wr_ready_i,
    input logic                      writes_idle_i,
    input logic         [       1:0] part_bits_i,
    input logic         [       2:0] page_size_i,
    input logic         [ADDR_W-1:0] meta_addr_i
);

  localparam int unsigned OUTSTANDING_W = PART_W + 2;

  logic                             started_q = 1'b0;
  phase_e                           phase_q;
  phase_e                           phase_d;
  logic                             phase_start_q;
  logic         [OUTSTANDING_W-1:0] outstanding_q;
  logic                             rsp_held_q;
  page_report_t                     rsp_q;

  job_cfg_t                         cfg;
  logic                             close_ready;
  logic                             req_valid;
  logic                             rsp_ready;
  logic                             done;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Hold one job's fields over the proof
  always_comb begin
    cfg = '0;
    cfg.part_bits = PART_BITS_W'(part_bits_i);
    cfg.page_size = page_size_e'(page_size_i);
    cfg.meta_addr = meta_addr_i;
  end

  always_comb begin
    if (rst_ni) begin
      MetaWalkEnvBits_M : assume (part_bits_i != '0);
      MetaWalkEnvPageSize_M : assume (page_size_i <= 3'(PAGE_64K));
      MetaWalkEnvAligned_M : assume (meta_addr_i[LINE_ADDR_LSB-1:0] == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (started_q && $past(rst_ni)) begin
      MetaWalkEnvBitsKept_M : assume (part_bits_i == $past(part_bits_i));
      MetaWalkEnvPageSizeKept_M : assume (page_size_i == $past(page_size_i));
      MetaWalkEnvAddressKept_M : assume (meta_addr_i == $past(meta_addr_i));
    end
  end

  // Step the phases from the pass to the metadata phase and on to the post
  always_comb begin
    phase_d = phase_q;
    if (abort_i) phase_d = PHASE_ABORT;
    else if (phase_q == PHASE_SETTLE && meta_i) phase_d = PHASE_META;
    else if (phase_q == PHASE_META && done) phase_d = PHASE_POST;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_SETTLE;
      phase_start_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      phase_start_q <= (phase_d != phase_q) && !abort_i;
    end
  end

  // Close pages only in the pass, and only while the queue has room
  always_comb begin
    if (rst_ni && close_valid_i) begin
      MetaWalkEnvCloseInPass_M : assume (phase_q == PHASE_SETTLE && close_ready);
    end
  end

  // Answer each accepted read once, and hold a response until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      rsp_held_q <= 1'b0;
    end else if (abort_i) begin
      outstanding_q <= '0;
      rsp_held_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(req_valid && state_req_ready_i)
          - OUTSTANDING_W'(state_rsp_valid_i && rsp_ready);
      rsp_held_q <= state_rsp_valid_i && !rsp_ready;
    end
  end

  always_ff @(posedge clk_i) rsp_q <= state_rsp_i;

  always_comb begin
    if (rst_ni && state_rsp_valid_i) begin
      MetaWalkEnvRspOwed_M : assume (outstanding_q != '0 && phase_q == PHASE_META);
    end
    if (rst_ni && rsp_held_q) begin
      MetaWalkEnvRspHeld_M : assume (state_rsp_valid_i && state_rsp_i == rsp_q);
    end
  end

  lhj_meta_page u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .phase_i          (phase_q),
      .phase_start_i    (phase_start_q),
      .abort_i          (abort_i),
      .done_o           (done),
      .idle_o           (),
      .state_req_valid_o(req_valid),
      .state_req_ready_i(state_req_ready_i),
      .state_req_part_o (),
      .state_rsp_valid_i(state_rsp_valid_i),
      .state_rsp_ready_o(rsp_ready),
      .state_rsp_i      (state_rsp_i),
      .close_valid_i    (close_valid_i),
      .close_ready_o    (close_ready),
      .close_i          (close_i),
      .line_valid_i     (1'b0),
      .line_ready_i     (1'b1),
      .hold_lines_o     (),
      .meta_wr_valid_o  (),
      .meta_wr_ready_i  (meta_wr_ready_i),
      .meta_wr_o        (),
      .writes_idle_i    (writes_idle_i)
  );

endmodule

`endif
